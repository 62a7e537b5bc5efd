// lhn128 tests of the atomic unit, the victim engine and quarantine, written from their
// specification before the units are in this tree
#include <algorithm>

#include "test_steps.h"

namespace lhn {

namespace {

using namespace steps;

constexpr int NONCOHERENT = COHERENT_AGENTS;
constexpr int REG_SNOOP_TIMEOUT = 0x014;
constexpr int REG_QUARANTINE0 = 0x080;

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
    SnoopMarks marks(env);
    const uint64_t extra = line_in_set(set, WAYS);
    const int h = complete(env, 119, REQ_READ_SHARED, extra, {}, 3000);
    check(env, env.agent(119).request(h).grant == GRANT_E, "the new line was granted %s",
          grant_name(env.agent(119).request(h).grant));
    env.run(2000);

    int victims = 0;
    for (int way = 0; way < WAYS; ++way) {
        const AgentSet seen = marks.targets(env, lines[way], SNP_INVALIDATE);
        if (!seen) continue;
        ++victims;
        check(env, seen == groups[way], "victim line 0x%llx: invalidations to %s, expected %s",
              static_cast<unsigned long long>(lines[way]), agent_list(seen).c_str(),
              agent_list(groups[way]).c_str());
        for (int agent = 0; agent < AGENTS; ++agent)
            for (const Snp& snp : env.agent(agent).snoops_seen)
                if (snp.line == lines[way] && (snp.owner < TRACKERS || snp.owner >= OWNERS))
                    check(env, false, "victim snoop to agent %d carries home ID %d", agent,
                          snp.owner);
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
    env.check_irq = false;
    env.apb_write(REG_SNOOP_TIMEOUT, 200);
    const uint64_t a = lines.fresh();
    make_coarse(env, a, {1, 9, 17, 25, 33});
    env.golden.taint(a);
    env.on_cycle = [&env, a] {
        auto& out = env.agent(silent).srsp_out;
        out.erase(std::remove_if(out.begin(), out.end(),
                                 [a](const OutSrsp& answer) { return answer.line == a; }),
                  out.end());
    };
    const int h = complete(env, 50, REQ_READ_UNIQUE, a, {}, 4000);
    env.on_cycle = nullptr;
    const LineData& data = env.agent(50).request(h).received;
    check(env, data.poison[0] && data.poison[1],
          "ReadUnique that waited on a quarantined agent got data without poison");

    env.apb_read(REG_QUARANTINE0);
    const size_t reads = env.apb.read_data.size();
    env.run_until([&] { return env.apb.read_data.size() > reads; }, 100, "the QUARANTINE0 read");
    check(env, (env.apb.read_data.back() >> silent) & 1u, "QUARANTINE0 reads 0x%08x, agent %d "
          "is not quarantined", env.apb.read_data.back(), silent);

    const uint64_t b = lines.fresh();
    make_coarse(env, b, {2, 12, 18, 26, 34});
    SnoopMarks marks(env);
    complete(env, 60, REQ_READ_UNIQUE, b);
    expect_targets(env, marks, b, SNP_INVALIDATE,
                   groups_of({2, 12, 18, 26, 34}) & ~agent_bit(silent),
                   "ReadUnique on a coarse entry with a quarantined groupmate");
    env.apb_write(REG_QUARANTINE0, 1u << silent);
    env.run(20);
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
