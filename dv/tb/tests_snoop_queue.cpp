// Snoop job queue: resends that wait for a snoop credit when a quarantine settles their job
#include <algorithm>
#include <cstdio>
#include <set>
#include <vector>

#include "test_steps.h"

namespace lhn {

namespace {

using namespace steps;

constexpr uint32_t TIMEOUT = 600;
constexpr int LAST_ATTEMPT = 3;
constexpr uint64_t WAIT = 20000;
constexpr int FILL_LATENCY = 3000;  // memory latency that keeps the fillers' trackers
constexpr int WRITE_DELAY = 2800;   // write data of the writeback fillers
constexpr int ANSWER_DELAY = 60;    // snoop answers on the reused home IDs' lines
constexpr uint64_t HOLD_LIMIT = 20000;
constexpr int SILENT = 4;
constexpr int TRIGGER_REQUESTER = 20;

// A job that snoops only the silent agent. Its resend waits for a credit when the
// trigger's quarantine settles it.
struct Settled {
    uint64_t line = 0;
    int requester = 0;
    int op = 0;
    int handle = -1;
    int home_id = -1;
    int last_attempt = -1;
    uint64_t last_sent = 0;
};

// A request retried on the full table, which takes a tracker that the quarantine frees.
struct Reuser {
    uint64_t line = 0;
    int requester = 0;
    int op = 0;
    std::vector<int> targets;
    int handle = -1;
    int home_id = -1;
};

struct Filler {
    int agent = 0;
    int op = 0;
    uint64_t line = 0;
    int handle = -1;
};

enum Kind { SINGLE, MANY, FORWARD };

struct Plan {
    Kind kind = SINGLE;
    int settled = 1;
    int reusers = 2;
    bool snooping_fillers = false;
    int sink_sharers = 15;  // the requester and the agents it invalidates
};

bool poisoned(const LineData& data) { return data.poison[0] && data.poison[1]; }

// agents 25 to 31 and 0 to 3 hold the reused lines, 5 to 19 the fillers and the sink
int reuse_agent(int index) {
    static const int pool[] = {25, 26, 27, 28, 29, 30, 31, 0, 1, 2, 3};
    return pool[index % 11];
}

int fill_agent(int index) { return 5 + index % 15; }

// snoops of one line as they left the home, per agent, since a cycle
void expect_one_per_attempt(Env& env, uint64_t line, int owner, uint64_t since,
                            const char* what) {
    for (int agent = 0; agent < AGENTS; ++agent)
        for (int attempt = 0; attempt <= LAST_ATTEMPT; ++attempt) {
            const int count =
                env.agent(agent).snoops_received_since(since, line, owner, attempt);
            check(env, count <= 1, "%s line 0x%llx: agent %d got %d snoops of home ID %d "
                  "attempt %d", what, hex(line), agent, count, owner, attempt);
        }
}

// the home ID and attempt of the last snoop an agent got for a line
void last_snoop(Env& env, int agent, uint64_t line, int& owner, int& attempt, uint64_t& cycle) {
    for (const auto& arrival : env.agent(agent).snoops_received)
        if (arrival.snp.line == line) {
            owner = arrival.snp.owner;
            attempt = arrival.snp.attempt;
            cycle = arrival.cycle;
        }
}

void run_plan(Env& env, const Plan& plan) {
    env.check_irq = false;
    reg_write(env, REG_SNOOP_TIMEOUT, TIMEOUT);
    Lines lines;
    lines.base_set = plan.kind == SINGLE ? 1500 : plan.kind == MANY ? 1600 : 1700;
    lines.base_set += plan.sink_sharers;

    // the silent agent shares the trigger line and holds every settled line
    const uint64_t trigger = lines.fresh();
    share(env, {SILENT, TRIGGER_REQUESTER}, trigger, WAIT);
    std::vector<Settled> settled(plan.settled);
    for (int i = 0; i < plan.settled; ++i) {
        Settled& job = settled[i];
        job.line = lines.fresh();
        job.requester = 21 + i;
        if (plan.kind == FORWARD) {
            own(env, SILENT, job.line, true, WAIT);
            job.op = REQ_READ_SHARED;
        } else {
            share(env, {SILENT, job.requester}, job.line, WAIT);
            job.op = REQ_CLEAN_UNIQUE;
        }
    }

    // invalidations of five sharers, or forwards to a dirty owner
    std::vector<Reuser> reusers(plan.reusers);
    for (int j = 0; j < plan.reusers; ++j) {
        Reuser& reuser = reusers[j];
        reuser.line = lines.fresh();
        if (plan.kind == FORWARD) {
            const int owner = reuse_agent(2 * j), requester = reuse_agent(2 * j + 1);
            own(env, owner, reuser.line, true, WAIT);
            reuser.requester = requester;
            reuser.op = REQ_READ_SHARED;
            reuser.targets = {owner};
        } else {
            std::vector<int> sharers;
            for (int s = 0; s < 6; ++s) sharers.push_back(reuse_agent(3 * j + s));
            share(env, sharers, reuser.line, WAIT);
            reuser.requester = sharers[0];
            reuser.op = REQ_CLEAN_UNIQUE;
            reuser.targets.assign(sharers.begin() + 1, sharers.end());
        }
        for (auto& agent : env.agents) {
            agent->snoop_delay_for_line[reuser.line] = ANSWER_DELAY;
            agent->forward_delay_for_line[reuser.line] = ANSWER_DELAY;
        }
    }

    // With the snoop credits held, the sink's invalidations take every credit, and those
    // left over wait ahead of the settled jobs' resends. Fillers that snoop are then held
    // by the credit hold itself, the others by a slow memory.
    const int read_slots = TRACKERS - WB_RESERVE - 2 - plan.settled;
    std::vector<Filler> fillers;
    const uint64_t sink_line = lines.fresh();
    std::vector<int> sink_sharers;
    for (int s = 0; s < plan.sink_sharers; ++s) sink_sharers.push_back(fill_agent(s));
    share(env, sink_sharers, sink_line, WAIT);
    std::vector<std::pair<int, int>> shares;
    for (int k = 0; k < read_slots; ++k) {
        Filler filler;
        filler.line = lines.fresh();
        if (plan.snooping_fillers) {
            const int sharer = fill_agent(k);
            filler.agent = fill_agent(k + 1 + k / 15);
            filler.op = REQ_READ_UNIQUE;
            shares.push_back({sharer, start(env, sharer, REQ_READ_SHARED, filler.line)});
        } else {
            filler.agent = COHERENT_AGENTS + k % (AGENTS - COHERENT_AGENTS);
            filler.op = REQ_READ_NOSNP;
        }
        fillers.push_back(filler);
    }
    for (auto [agent, handle] : shares) wait_done(env, agent, handle, WAIT);
    std::vector<Filler> writebacks;
    for (int k = 0; k < WB_RESERVE; ++k) {
        Filler writeback;
        writeback.agent = fill_agent(k);
        writeback.op = REQ_WRITEBACK_FULL;
        writeback.line = lines.fresh();
        own(env, writeback.agent, writeback.line, true, WAIT);
        env.agent(writeback.agent).faults.write[writeback.line].delay = WRITE_DELAY;
        writebacks.push_back(writeback);
    }
    env.quiesce();

    // the trigger loses every attempt, and so do the settled jobs
    env.agent(SILENT).faults.lose_snoops(trigger, 0, LAST_ATTEMPT);
    for (const Settled& job : settled)
        env.agent(SILENT).faults.lose_snoops(job.line, 0, LAST_ATTEMPT);
    const int trigger_handle = start(env, TRIGGER_REQUESTER, REQ_CLEAN_UNIQUE, trigger);
    env.run_until([&] { return !env.agent(SILENT).snoops_received.empty() &&
                               env.agent(SILENT).snoops_received.back().snp.line == trigger; },
                  400, "the trigger's first snoop");
    const uint64_t first_snoop = env.now;

    // The settled jobs start so that their attempt 2 expires about 140 cycles before the
    // trigger's last timeout. The credits are held from 200 cycles before that timeout,
    // which keeps the hold shorter than a timeout, so that no snoop waits for a credit
    // past its own job's timeout.
    env.run(2 * TIMEOUT - 150);
    for (Settled& job : settled) job.handle = start(env, job.requester, job.op, job.line);
    env.run_until([&] { return env.agent(SILENT).quarantined; }, 3 * TIMEOUT + 200,
                  "the trigger's attempt 3");
    check(env, env.now >= first_snoop + 3 * TIMEOUT, "the trigger's attempt 3 came %llu cycles "
          "after its first snoop", static_cast<unsigned long long>(env.now - first_snoop));
    env.run_until([&] { return env.now >= first_snoop + 4 * TIMEOUT - 200; }, TIMEOUT,
                  "the start of the credit hold");
    for (Settled& job : settled) {
        last_snoop(env, SILENT, job.line, job.home_id, job.last_attempt, job.last_sent);
        check(env, job.last_attempt == 1, "settled job on line 0x%llx had sent attempt %d when "
              "the credits were held, expected 1", hex(job.line), job.last_attempt);
    }

    // hold the snoop credits and fill the tracker table
    const uint64_t hold_start = env.now;
    env.snp_fabric.withheld_until = env.now + HOLD_LIMIT;
    if (!plan.snooping_fillers) env.ddr.config.latency = FILL_LATENCY;
    const int sink_handle = start(env, sink_sharers[0], REQ_CLEAN_UNIQUE, sink_line);
    env.run_until([&env] { return env.snp_fabric.available == 0; }, 200,
                  "the sink to take every snoop credit");
    for (Filler& filler : fillers) filler.handle = start(env, filler.agent, filler.op, filler.line);
    for (Filler& writeback : writebacks)
        writeback.handle = start(env, writeback.agent, writeback.op, writeback.line);
    auto all_in = [&env](const std::vector<Filler>& list) {
        for (const Filler& filler : list)
            if (!env.agent(filler.agent).accepted(filler.handle)) return false;
        return true;
    };
    env.run_until([&] { return all_in(fillers) && all_in(writebacks); }, 600, "the fillers");
    env.run(20);
    check(env, env.snp_fabric.available == 0, "the home still holds %d snoop credits after the "
          "fill", env.snp_fabric.available);
    for (const auto* list : {&fillers, &writebacks})
        for (const Filler& filler : *list)
            check(env, env.agent(filler.agent).request(filler.handle).retries == 0,
                  "%s of agent %d on line 0x%llx was retried while the table filled",
                  req_op_name(filler.op), filler.agent, hex(filler.line));

    // the reusers find the table full and wait for grants
    for (Reuser& reuser : reusers)
        reuser.handle = start(env, reuser.requester, reuser.op, reuser.line);
    env.run_until([&] {
        for (const Reuser& reuser : reusers)
            if (env.agent(reuser.requester).request(reuser.handle).retries == 0) return false;
        return true;
    }, 400, "a Retry for every reuser");

    // The quarantine settles the trigger and the settled jobs. Their trackers go to the
    // reusers, whose snoops queue behind the settled jobs' resends.
    auto granted = [&env](const Reuser& reuser) {
        const auto& request = env.agent(reuser.requester).request(reuser.handle);
        return request.stage != Agent::RETRIED && request.stage != Agent::QUEUED;
    };
    env.run_until([&] {
        for (const Reuser& reuser : reusers)
            if (!granted(reuser)) return false;
        return true;
    }, 2 * TIMEOUT, "the reusers' grants");
    const auto& trigger_request = env.agent(TRIGGER_REQUESTER).request(trigger_handle);
    check(env, env.agent(TRIGGER_REQUESTER).done(trigger_handle), "the trigger has not completed "
          "when its tracker was granted");
    const uint64_t settle = trigger_request.done_cycle;
    for (const Settled& job : settled)
        check(env, job.last_sent + TIMEOUT + 16 < settle && job.last_sent < hold_start,
              "the resend of home ID %d (attempt 1 at cycle %llu) was not due before the "
              "quarantine at cycle %llu", job.home_id,
              static_cast<unsigned long long>(job.last_sent),
              static_cast<unsigned long long>(settle));
    env.run(100);

    // release the credits and let everything finish
    const uint64_t release = env.now;
    env.snp_fabric.withheld_until = env.now;
    for (Reuser& reuser : reusers) {
        char what[80];
        std::snprintf(what, sizeof what, "reuser on line 0x%llx", hex(reuser.line));
        env.run_until([&] { return env.agent(reuser.requester).done(reuser.handle); }, 2000, what);
    }
    env.ddr.config.latency = 40;
    for (const Settled& job : settled) wait_done(env, job.requester, job.handle, WAIT);
    wait_done(env, sink_sharers[0], sink_handle, WAIT);
    for (const auto* list : {&fillers, &writebacks})
        for (const Filler& filler : *list) wait_done(env, filler.agent, filler.handle, WAIT);
    env.quiesce();
    check(env, env.agent(SILENT).quarantined, "agent %d was not quarantined", SILENT);
    check(env, hold_start < settle && settle < release, "the quarantine at cycle %llu fell "
          "outside the credit hold", static_cast<unsigned long long>(settle));
    check(env, release - hold_start < TIMEOUT, "the credits were held for %llu cycles",
          static_cast<unsigned long long>(release - hold_start));

    // every reuser: one snoop per agent and attempt, answers as the specification gives
    std::set<int> settled_ids, reused_ids;
    for (const Settled& job : settled) settled_ids.insert(job.home_id);
    for (Reuser& reuser : reusers) {
        const auto& request = env.agent(reuser.requester).request(reuser.handle);
        uint64_t at = 0;
        int attempt = -1;
        last_snoop(env, reuser.targets[0], reuser.line, reuser.home_id, attempt, at);
        reused_ids.insert(reuser.home_id);
        expect_one_per_attempt(env, reuser.line, reuser.home_id, hold_start, "reuser");
        for (int target : reuser.targets) {
            const int count = env.agent(target).snoops_received_since(hold_start, reuser.line,
                                                                      reuser.home_id, 0);
            check(env, count == 1, "reuser line 0x%llx: agent %d got %d snoops of attempt 0",
                  hex(reuser.line), target, count);
        }
        check(env, request.status == STATUS_OK && request.grant ==
                   (reuser.op == REQ_CLEAN_UNIQUE ? GRANT_E : GRANT_S),
              "%s of line 0x%llx ended with status %d grant %s", req_op_name(reuser.op),
              hex(reuser.line), request.status, grant_name(request.grant));
        if (reuser.op == REQ_READ_SHARED)
            check(env, request.got_data && !poisoned(request.received), "forwarded line 0x%llx "
                  "came %s", hex(reuser.line), request.got_data ? "poisoned" : "without data");
        check(env, request.done_cycle <= release + 1000, "%s of line 0x%llx completed %llu "
              "cycles after the credits came back", req_op_name(reuser.op), hex(reuser.line),
              static_cast<unsigned long long>(request.done_cycle - release));
    }
    int reused = 0;
    for (int id : settled_ids) reused += reused_ids.count(id) != 0;
    check(env, reused == plan.settled, "%d of %d settled home IDs were taken by a reuser", reused,
          plan.settled);

    // the settled jobs end as lost waiters
    for (const Settled& job : settled) {
        const auto& request = env.agent(job.requester).request(job.handle);
        if (job.op == REQ_CLEAN_UNIQUE)
            check(env, request.status == STATUS_POISON && !request.got_data, "CleanUnique on "
                  "line 0x%llx behind the quarantined sharer ended with status %d",
                  hex(job.line), request.status);
        else
            check(env, request.got_data && poisoned(request.received), "ReadShared of line "
                  "0x%llx whose owner was quarantined got %s", hex(job.line),
                  request.got_data ? "data without poison" : "no data");
        check(env, request.done_cycle >= settle, "settled job on line 0x%llx completed before "
              "the quarantine", hex(job.line));
    }
    if (plan.kind == FORWARD)
        for (const Settled& job : settled)
            check(env, poisoned(env.ddr.read_line(job.line)), "memory holds the lost line "
                  "0x%llx without poison", hex(job.line));
    check(env, env.regs.counter(CNT_DUPLICATE_ANSWER) == 0 &&
               env.regs.counter(CNT_UNEXPECTED_ANSWER) == 0,
          "the register model expects %u duplicate and %u unexpected answers",
          static_cast<unsigned>(env.regs.counter(CNT_DUPLICATE_ANSWER)),
          static_cast<unsigned>(env.regs.counter(CNT_UNEXPECTED_ANSWER)));
    expect_registers(env, "after the queued resends");

    release_agent(env, SILENT);
    for (const Settled& job : settled) complete(env, 33, REQ_READ_NOSNP, job.line, {}, WAIT);
    expect_registers(env, "after the release");
}

}  // namespace

std::vector<TestCase> snoop_queue_tests() {
    return {
        {"snoop_queue_settled_resend", 1, 60000,
         [](Env& env) { run_plan(env, {SINGLE, 1, 2, false, 15}); }},
        {"snoop_queue_settled_many", 1, 80000,
         [](Env& env) { run_plan(env, {MANY, 4, 5, true, 15}); }},
        {"snoop_queue_forward_quarantined", 1, 60000,
         [](Env& env) { run_plan(env, {FORWARD, 1, 2, true, 15}); }},
        // one snoop waits ahead of the resend, which may then wait for a credit itself
        {"snoop_queue_resend_at_output", 1, 60000,
         [](Env& env) { run_plan(env, {SINGLE, 1, 2, false, 10}); }},
    };
}

}  // namespace lhn
