// lhn128 tests of the atomic unit, the victim engine and quarantine, written from their
// specification before the units are in this tree
#include <algorithm>

#include "test_steps.h"

namespace lhn {

namespace {

using namespace steps;

constexpr int NONCOHERENT = COHERENT_AGENTS;
constexpr int LAST_ATTEMPT = 3;

uint64_t word_at(const LineData& data, int offset) {
    uint64_t value = 0;
    for (int i = 7; i >= 0; --i) value = (value << 8) | data.bytes[offset + i];
    return value;
}

// An atomic on a coarse entry invalidates every agent of every set group, the requester
// included, and executes on the memory value.
void test_atomic_coarse(Env& env) {
    Lines lines;
    for (int round = 0; round < 2; ++round) {
        const uint64_t line = lines.fresh();
        make_coarse(env, line, {2, 26, 50, 74, 98});
        const uint64_t old = word_at(env.golden.get(line), 8);
        const int requester = round ? 27 : NONCOHERENT + 1;
        IssueOptions options;
        options.amo_op = AMO_ADD;
        options.operand = 0x1234 + round;
        options.offset = 8;
        SnoopMarks marks(env);
        const int h = complete(env, requester, REQ_ATOMIC, line, options, 3000);
        const auto& request = env.agent(requester).request(h);
        check(env, request.last_rsp == RSP_AMO_RESULT && request.status == STATUS_OK,
              "atomic completed with %s status %d", rsp_op_name(request.last_rsp),
              request.status);
        check(env, request.result == old, "atomic returned 0x%llx, memory held 0x%llx",
              static_cast<unsigned long long>(request.result),
              static_cast<unsigned long long>(old));
        expect_targets(env, marks, line, SNP_INVALIDATE, groups_of({2, 26, 50, 74, 98}),
                       "atomic on a coarse entry");
        if (request.status != STATUS_OK) continue;

        LineData next = env.golden.get(line);
        const uint64_t sum = old + options.operand;
        for (int i = 0; i < 8; ++i) next.bytes[8 + i] = static_cast<uint8_t>(sum >> (8 * i));
        env.golden.set(line, next);
        const int read = complete(env, NONCOHERENT, REQ_READ_NOSNP, line);
        check(env, word_at(env.agent(NONCOHERENT).request(read).received, 8) == sum,
              "a read after the atomic did not see its sum");
    }
}

// Sixteen coarse lines fill a set, each with its own groups. A seventeenth line needs a
// victim, whose entry invalidates every agent of the victim's set groups under a victim
// home ID, and the new line is served without waiting for it.
void test_victim_coarse(Env& env) {
    const int set = 640;
    std::vector<uint64_t> lines;
    std::vector<AgentSet> groups;
    for (int way = 0; way < WAYS; ++way) {
        const uint64_t line = line_in_set(set, way);
        std::vector<int> sharers;
        for (int k = 0; k < 5; ++k)
            sharers.push_back(((way + 3 * k) % 15) * GROUP_AGENTS + way % GROUP_AGENTS);
        make_coarse(env, line, sharers);
        AgentSet set_groups = 0;
        for (int agent : sharers) set_groups |= agent_bit(agent);
        lines.push_back(line);
        groups.push_back(expand_groups(set_groups));
    }

    // the forwards that built the entries went out under tracker home IDs before this
    SnoopMarks marks(env);
    const uint64_t extra = line_in_set(set, WAYS);
    const int h = complete(env, 119, REQ_READ_SHARED, extra, {}, 3000);
    check(env, env.agent(119).request(h).grant == GRANT_E, "the new line was granted %s",
          grant_name(env.agent(119).request(h).grant));
    env.run(2000);

    int victims = 0;
    for (int way = 0; way < WAYS; ++way) {
        AgentSet snooped = 0;
        for (int agent = 0; agent < AGENTS; ++agent) {
            const auto& snoops = env.agent(agent).snoops_seen;
            for (size_t i = marks.seen[agent]; i < snoops.size(); ++i) {
                const Snp& snp = snoops[i];
                if (snp.line != lines[way]) continue;
                snooped |= agent_bit(agent);
                check(env, snp.op == SNP_INVALIDATE && snp.owner >= TRACKERS &&
                               snp.owner < OWNERS,
                      "line 0x%llx: %s to agent %d with home ID %d, expected an invalidation "
                      "from a victim entry", static_cast<unsigned long long>(lines[way]),
                      snp_op_name(snp.op), agent, snp.owner);
            }
        }
        if (!snooped) continue;
        ++victims;
        check(env, snooped == groups[way], "victim line 0x%llx: snoops to %s, expected %s",
              static_cast<unsigned long long>(lines[way]), agent_list(snooped).c_str(),
              agent_list(groups[way]).c_str());
    }
    check(env, victims == 1, "%d lines of the set were snooped as victims, expected one",
          victims);
}

// An agent in a coarse group that never answers is quarantined after three resends.
// The waiting ReadUnique gets poisoned data, and a later snoop of its group leaves it
// out.
void test_quarantine_in_group(Env& env) {
    Lines lines;
    const int silent = 10;
    const uint32_t timeout = 200;
    env.check_irq = false;
    reg_write(env, REG_SNOOP_TIMEOUT, timeout);
    const uint64_t a = lines.fresh();
    make_coarse(env, a, {1, 9, 17, 25, 33});

    // the agent holds no copy, but its group is set, so it is snooped and loses every
    // attempt
    env.agent(silent).faults.lose_snoops(a, 0, LAST_ATTEMPT);
    const int h = complete(env, 50, REQ_READ_UNIQUE, a, {}, 8 * timeout + 4000);
    const auto& request = env.agent(50).request(h);
    check(env, env.agent(silent).quarantined, "agent %d never lost its last attempt", silent);
    check(env, request.received.poison[0] && request.received.poison[1],
          "ReadUnique that waited on a quarantined agent got data without poison");
    check(env, request.done_cycle - request.accept_cycle >= 4 * timeout,
          "ReadUnique completed %llu cycles after acceptance, before four timeouts",
          static_cast<unsigned long long>(request.done_cycle - request.accept_cycle));

    env.run(40);
    check(env, (reg_read(env, REG_QUARANTINE0) >> silent) & 1u, "agent %d is not set in "
          "QUARANTINE0", silent);
    for (int offset : {REG_QUARANTINE0, counter_offset(CNT_QUARANTINE),
                       counter_offset(CNT_RESEND), counter_offset(CNT_SNOOP_TIMEOUT)})
        expect_reg(env, offset, "after the quarantine");

    const uint64_t b = lines.fresh();
    make_coarse(env, b, {2, 12, 18, 26, 34});
    SnoopMarks marks(env);
    complete(env, 60, REQ_READ_UNIQUE, b);
    expect_targets(env, marks, b, SNP_INVALIDATE,
                   groups_of({2, 12, 18, 26, 34}) & ~agent_bit(silent),
                   "ReadUnique on a coarse entry with a quarantined groupmate");

    steps::release_agent(env, silent);
    env.run(20);
    expect_reg(env, REG_QUARANTINE0, "after the release");
}

}  // namespace

std::vector<TestCase> lhn128_pending_tests() {
    return {
        {"lhn128_atomic_coarse", 1, 20000, test_atomic_coarse},
        {"lhn128_victim_coarse", 1, 30000, test_victim_coarse},
        {"lhn128_quarantine_in_group", 1, 20000, test_quarantine_in_group},
    };
}

}  // namespace lhn
