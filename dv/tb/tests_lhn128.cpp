// Top-level suite of the lhn128 build
#include <algorithm>

#include "reduce_load.h"
#include "sync_load.h"
#include "test_steps.h"

namespace lhn {

namespace {

using namespace steps;

// Agents of the row tests, spread over the coherent IDs so that every group and the
// top bit of the 7-bit ID are used. Non-coherent requesters are 120 to 127.
const int spread[] = {3,  100, 71,  18,  119, 64,  45, 92, 7,  33, 116,
                      58, 81,  26,  104, 12,  97,  40, 75, 111};
constexpr int NONCOHERENT = COHERENT_AGENTS;

int pick(int index) { return spread[index % (sizeof spread / sizeof spread[0])]; }

// directed: request table rows with high agent IDs

void test_rows_read_shared(Env& env) {
    Lines lines;
    const uint64_t a = lines.fresh();
    complete(env, pick(0), REQ_READ_SHARED, a);
    expect_state(env, pick(0), a, Agent::E);
    complete(env, pick(1), REQ_READ_SHARED, a);
    expect_state(env, pick(0), a, Agent::S);
    expect_state(env, pick(1), a, Agent::S);
    complete(env, pick(2), REQ_READ_SHARED, a);
    env.agent(pick(2)).forget(a);
    complete(env, pick(2), REQ_READ_SHARED, a);

    const uint64_t b = lines.fresh();
    own(env, pick(3), b, true);
    complete(env, pick(4), REQ_READ_SHARED, b);
    expect_state(env, pick(3), b, Agent::S);
    expect_state(env, pick(4), b, Agent::S);
    complete(env, NONCOHERENT + 1, REQ_READ_NOSNP, b);

    const uint64_t c = lines.fresh();
    own(env, pick(5), c, false);
    env.agent(pick(5)).forget(c);
    complete(env, pick(5), REQ_READ_SHARED, c);
    expect_state(env, pick(5), c, Agent::E);

    const uint64_t d = lines.fresh();
    own(env, pick(6), d, false);
    const int evict = start(env, pick(6), REQ_EVICT, d, after(env, 300));
    complete(env, pick(7), REQ_READ_SHARED, d);
    expect_state(env, pick(7), d, Agent::S);
    wait_done(env, pick(6), evict);

    check_superset(env, {a, b, c, d});
    expect_rows(env, {"ReadShared/I", "ReadShared/O/other", "ReadShared/S/R-not-in-P",
                      "ReadShared/S/R-in-P", "ReadShared/O/R"});
}

void test_rows_read_unique(Env& env) {
    Lines lines;
    const uint64_t a = lines.fresh();
    complete(env, pick(0), REQ_READ_UNIQUE, a);

    const uint64_t b = lines.fresh();
    share(env, {pick(1), pick(2), pick(3)}, b);
    SnoopMarks marks(env);
    complete(env, pick(4), REQ_READ_UNIQUE, b);
    expect_targets(env, marks, b, SNP_INVALIDATE,
                   agent_bit(pick(1)) | agent_bit(pick(2)) | agent_bit(pick(3)),
                   "ReadUnique on three pointers");
    expect_state(env, pick(4), b, Agent::E);

    const uint64_t c = lines.fresh();
    share(env, {pick(5), pick(6)}, c);
    complete(env, pick(5), REQ_READ_UNIQUE, c);

    const uint64_t d = lines.fresh();
    share(env, {pick(7), pick(8)}, d);
    complete(env, pick(8), REQ_EVICT, d);
    complete(env, pick(7), REQ_READ_UNIQUE, d);

    const uint64_t e = lines.fresh();
    own(env, pick(9), e, false);
    complete(env, pick(10), REQ_READ_UNIQUE, e);
    env.agent(pick(10)).store_random(e);
    complete(env, pick(11), REQ_READ_UNIQUE, e);
    expect_state(env, pick(11), e, Agent::E);

    const uint64_t f = lines.fresh();
    own(env, pick(12), f, false);
    env.agent(pick(12)).forget(f);
    complete(env, pick(12), REQ_READ_UNIQUE, f);

    check_superset(env, {a, b, c, d, e, f});
    expect_rows(env, {"ReadUnique/I", "ReadUnique/S/R-not-in-P/others",
                      "ReadUnique/S/R-in-P/others", "ReadUnique/S/R-in-P/alone",
                      "ReadUnique/O/other", "ReadUnique/O/R"});
}

void test_rows_clean_unique(Env& env) {
    Lines lines;
    const uint64_t a = lines.fresh();
    share(env, {pick(0), pick(1), pick(2)}, a);
    const int h = complete(env, pick(0), REQ_CLEAN_UNIQUE, a);
    check(env, env.agent(pick(0)).request(h).last_rsp == RSP_COMP &&
          !env.agent(pick(0)).request(h).got_data,
          "CleanUnique of a sharer on a pointer entry did not complete with a dataless Comp");
    expect_state(env, pick(1), a, Agent::I);

    const uint64_t b = lines.fresh();
    share(env, {pick(3), pick(4)}, b);
    complete(env, pick(4), REQ_EVICT, b);
    complete(env, pick(3), REQ_CLEAN_UNIQUE, b);

    const uint64_t c = lines.fresh();
    share(env, {pick(5), pick(6)}, c);
    complete(env, pick(7), REQ_CLEAN_UNIQUE, c);

    const uint64_t d = lines.fresh();
    complete(env, pick(8), REQ_CLEAN_UNIQUE, d);

    const uint64_t e = lines.fresh();
    own(env, pick(9), e, true);
    complete(env, pick(10), REQ_CLEAN_UNIQUE, e);

    const uint64_t f = lines.fresh();
    own(env, pick(11), f, false);
    complete(env, pick(11), REQ_CLEAN_UNIQUE, f);

    check_superset(env, {a, b, c, d, e, f});
    expect_rows(env, {"CleanUnique/S/R-in-P/others", "CleanUnique/S/R-in-P/alone",
                      "CleanUnique/S/R-not-in-P/others", "CleanUnique/I", "CleanUnique/O/other",
                      "CleanUnique/O/R"});
}

void test_rows_writeback(Env& env) {
    Lines lines;
    const uint64_t a = lines.fresh();
    own(env, pick(0), a, true);
    complete(env, pick(0), REQ_WRITEBACK_FULL, a);
    complete(env, NONCOHERENT, REQ_READ_NOSNP, a);

    const uint64_t b = lines.fresh();
    own(env, pick(1), b, false);
    env.agent(pick(1)).store(b, 9, {0x5a, 0xa5});
    complete(env, pick(1), REQ_WRITEBACK_PARTIAL, b);
    complete(env, NONCOHERENT, REQ_READ_NOSNP, b);

    const uint64_t c = lines.fresh();
    share(env, {pick(2), pick(3)}, c);
    complete(env, pick(2), REQ_WRITEBACK_FULL, c);

    const uint64_t d = lines.fresh();
    own(env, pick(4), d, true);
    const int read = start(env, pick(5), REQ_READ_UNIQUE, d);
    env.run_until([&] { return env.agent(pick(5)).accepted(read); }, 2000, "ReadUnique accepted");
    const int crossing = start(env, pick(4), REQ_WRITEBACK_PARTIAL, d);
    wait_done(env, pick(5), read);
    wait_done(env, pick(4), crossing);

    const uint64_t e = lines.fresh();
    share(env, {pick(6), pick(7)}, e);
    complete(env, pick(6), REQ_EVICT, e);
    complete(env, pick(13), REQ_EVICT, e);
    complete(env, pick(7), REQ_EVICT, e);
    const uint64_t f = lines.fresh();
    own(env, pick(8), f, false);
    complete(env, pick(8), REQ_EVICT, f);
    complete(env, pick(9), REQ_EVICT, lines.fresh());
    complete(env, NONCOHERENT + 2, REQ_READ_NOSNP, e);
    complete(env, NONCOHERENT + 2, REQ_READ_NOSNP, f);

    expect_rows(env, {"WriteBackFull/O", "WriteBackPartial/O", "WriteBackFull/S/stale",
                      "WriteBackPartial/O/stale", "Evict/S/R-in-P", "Evict/S/R-not-in-P",
                      "Evict/O/R-in-P", "Evict/I/R-not-in-P"});
}

void test_rows_noncoherent(Env& env) {
    Lines lines;
    const int reader = NONCOHERENT + 3, writer = NONCOHERENT + 7;
    const uint64_t a = lines.fresh();
    complete(env, reader, REQ_READ_NOSNP, a);

    const uint64_t b = lines.fresh();
    share(env, {pick(0), pick(1)}, b);
    complete(env, reader, REQ_READ_NOSNP, b);

    const uint64_t c = lines.fresh();
    own(env, pick(2), c, true);
    complete(env, reader, REQ_READ_NOSNP, c);

    const uint64_t d = lines.fresh();
    own(env, pick(3), d, true);
    complete(env, pick(3), REQ_READ_NOSNP, d);

    const uint64_t e = lines.fresh();
    complete(env, writer, REQ_WRITE_NOSNP, e, partial_write(env, 0x00ff00ffu, 0x1u));
    complete(env, reader, REQ_READ_NOSNP, e);

    const uint64_t f = lines.fresh();
    share(env, {pick(4), pick(5)}, f);
    complete(env, writer, REQ_WRITE_NOSNP, f, partial_write(env, 0xffffffffu, 0x0u));
    expect_state(env, pick(4), f, Agent::I);

    const uint64_t g = lines.fresh();
    own(env, pick(6), g, false);
    env.agent(pick(6)).store(g, 2, {7, 8, 9});
    complete(env, writer, REQ_WRITE_NOSNP, g, partial_write(env, 0xf0u, 0x0u));
    complete(env, pick(7), REQ_READ_SHARED, g);

    expect_rows(env, {"ReadNoSnp/I", "ReadNoSnp/S", "ReadNoSnp/O/other", "ReadNoSnp/O/R",
                      "WriteNoSnp/I", "WriteNoSnp/S", "WriteNoSnp/O"});
}

// directed: presence format

// Four sharers stay pointers and a fifth makes the entry coarse. The entry leaves the
// coarse format only when a request rewrites it to O or I, here a ReadUnique and a
// WriteNoSnp, and later sharers are pointers again.
void test_coarse_overflow(Env& env) {
    Lines lines;
    const uint64_t a = lines.fresh();
    const std::vector<int> four = {5, 47, 90, 118};
    share(env, four, a);
    check(env, !env.model.dir_coarse(a), "four sharers made the entry coarse");
    SnoopMarks pointers(env);
    complete(env, 61, REQ_READ_SHARED, a);
    check(env, env.model.dir_coarse(a), "a fifth sharer left the entry in pointers");
    check(env, pointers.targets(env, a, SNP_INVALIDATE) == 0, "the overflow sent snoops");

    // a non-sharer in a set group is in P
    complete(env, 6, REQ_READ_SHARED, a);
    expect_state(env, 6, a, Agent::S);

    SnoopMarks marks(env);
    complete(env, 100, REQ_READ_UNIQUE, a);
    expect_targets(env, marks, a, SNP_INVALIDATE, groups_of({5, 47, 90, 118, 61}),
                   "ReadUnique on a coarse entry");
    check(env, !env.model.dir_coarse(a), "ReadUnique left the entry coarse");

    // back in pointers: the owner and two readers, and only they are invalidated
    complete(env, 17, REQ_READ_SHARED, a);
    complete(env, 33, REQ_READ_SHARED, a);
    SnoopMarks back(env);
    complete(env, 77, REQ_READ_UNIQUE, a);
    expect_targets(env, back, a, SNP_INVALIDATE, agent_bit(100) | agent_bit(17) | agent_bit(33),
                   "ReadUnique after the entry went back to pointers");

    // WriteNoSnp clears a coarse entry, and the next reader is alone
    const uint64_t b = lines.fresh();
    make_coarse(env, b, {1, 20, 44, 70, 95});
    SnoopMarks write(env);
    complete(env, NONCOHERENT + 4, REQ_WRITE_NOSNP, b, partial_write(env, 0xfu, 0xf0u));
    expect_targets(env, write, b, SNP_INVALIDATE, groups_of({1, 20, 44, 70, 95}),
                   "WriteNoSnp on a coarse entry");
    complete(env, 9, REQ_READ_SHARED, b);
    expect_state(env, 9, b, Agent::E);

    check_superset(env, {a, b});
    expect_rows(env, {"ReadShared/S/R-not-in-P/overflow", "ReadShared/S/coarse/R-in-P",
                      "ReadUnique/S/coarse/R-not-in-P/others", "WriteNoSnp/S/coarse"});
}

// Snoops of a coarse entry reach every agent of every set group, the requester's
// groupmates included and the requester left out.
void test_coarse_snoop_groups(Env& env) {
    Lines lines;
    for (int round = 0; round < 4; ++round) {
        const uint64_t line = lines.fresh();
        std::vector<int> sharers;
        for (int k = 0; k < 5 + round; ++k) sharers.push_back((round * 13 + k * 17) % 120);
        make_coarse(env, line, sharers);
        const AgentSet expected = env.model.dir_presence(line);
        check(env, expected == expand_groups(expected), "the model's coarse entry is not whole "
              "groups");
        // a sharer in odd rounds, an agent of a group that is not set in even rounds
        int requester = sharers[2];
        for (int agent = round; round % 2 == 0 && agent < COHERENT_AGENTS; agent += GROUP_AGENTS)
            if (!(expected & agent_bit(agent))) {
                requester = agent;
                break;
            }
        SnoopMarks marks(env);
        const int h = complete(env, requester, REQ_READ_UNIQUE, line);
        expect_targets(env, marks, line, SNP_INVALIDATE, expected & ~agent_bit(requester),
                       "ReadUnique on a coarse entry");
        check(env, env.agent(requester).request(h).got_data, "ReadUnique completed without data");

        // the owner is recalled alone
        SnoopMarks recall(env);
        complete(env, NONCOHERENT + round, REQ_READ_NOSNP, line);
        expect_targets(env, recall, line, SNP_RECALL, agent_bit(requester), "ReadNoSnp recall");
    }
    // ReadNoSnp leaves a coarse entry alone, and WriteNoSnp invalidates the requester too
    const uint64_t shared = lines.fresh();
    make_coarse(env, shared, {10, 30, 50, 70, 90});
    SnoopMarks none(env);
    complete(env, NONCOHERENT + 5, REQ_READ_NOSNP, shared);
    check(env, none.targets(env, shared, SNP_INVALIDATE) == 0, "ReadNoSnp of a coarse entry "
          "sent invalidations");
    SnoopMarks write(env);
    complete(env, 30, REQ_WRITE_NOSNP, shared, partial_write(env, 0xff0000u, 0x3u));
    expect_targets(env, write, shared, SNP_INVALIDATE, groups_of({10, 30, 50, 70, 90}),
                   "WriteNoSnp of a sharer on a coarse entry");
    complete(env, NONCOHERENT + 6, REQ_READ_NOSNP, shared);

    // every group at once
    const uint64_t wide = lines.fresh();
    std::vector<int> every;
    for (int group = 0; group < COHERENT_AGENTS / GROUP_AGENTS; ++group)
        every.push_back(group * GROUP_AGENTS + group % GROUP_AGENTS);
    make_coarse(env, wide, every);
    SnoopMarks marks(env);
    complete(env, 9, REQ_READ_UNIQUE, wide);
    expect_targets(env, marks, wide, SNP_INVALIDATE,
                   groups_of({0, 8, 16, 24, 32, 40, 48, 56, 64, 72, 80, 88, 96, 104, 112}) &
                       ~agent_bit(9),
                   "ReadUnique on fifteen groups");
    expect_rows(env, {"ReadUnique/S/coarse/R-in-P/others",
                      "ReadUnique/S/coarse/R-not-in-P/others", "ReadNoSnp/S/coarse",
                      "WriteNoSnp/S/coarse"});
}

// Review case R-3: agent 0 shares a line and its CleanUnique is retried. Agent 40
// invalidates it, agents 1, 9, 17 and 25 read the line so the entry goes coarse, and
// agent 0 then resends CleanUnique with its credit. It must receive data.
void test_r3_clean_unique_coarse(Env& env) {
    Lines lines;
    const uint64_t line = lines.fresh();
    share(env, {0, 2}, line);

    // slow memory keeps 56 reads in their trackers, so the CleanUnique is retried
    env.ddr.config.latency = 600;
    std::vector<std::pair<int, int>> fillers;
    for (int k = 0; k < TRACKERS - WB_RESERVE; ++k) {
        const int agent = 48 + k;
        fillers.push_back({agent, start(env, agent, REQ_READ_SHARED, lines.fresh())});
    }
    env.run(120);
    env.agent(0).hold_resends(true);
    const int clean = start(env, 0, REQ_CLEAN_UNIQUE, line);
    env.run_until([&] { return env.agent(0).request(clean).retries > 0; }, 600,
                  "a Retry for the CleanUnique");
    env.ddr.config.latency = 40;
    for (auto [agent, handle] : fillers) wait_done(env, agent, handle, 4000);

    complete(env, 40, REQ_READ_UNIQUE, line);
    expect_state(env, 0, line, Agent::I);
    for (int agent : {1, 9, 17, 25}) complete(env, agent, REQ_READ_SHARED, line);
    check(env, env.model.dir_coarse(line), "the entry is not coarse");

    SnoopMarks marks(env);
    env.agent(0).hold_resends(false);
    wait_done(env, 0, clean);
    const auto& request = env.agent(0).request(clean);
    check(env, request.got_data, "CleanUnique on a coarse entry completed with %s and no data",
          rsp_op_name(request.last_rsp));
    check(env, request.grant == GRANT_E, "CleanUnique data granted %s", grant_name(request.grant));
    expect_targets(env, marks, line, SNP_INVALIDATE, groups_of({40, 1, 9, 17, 25}) & ~agent_bit(0),
                   "CleanUnique served as ReadUnique");
    expect_state(env, 0, line, Agent::E);

    // a sharer that still holds its copy gets data too
    const uint64_t other = lines.fresh();
    make_coarse(env, other, {3, 11, 19, 27, 35});
    const int h = complete(env, 11, REQ_CLEAN_UNIQUE, other);
    check(env, env.agent(11).request(h).got_data, "CleanUnique of a coarse sharer got no data");
    check_superset(env, {line, other});
    expect_rows(env, {"CleanUnique/S/coarse/R-in-P/others"});
}

// An Evict leaves the group bit set: the evicted agent is still snooped, and an entry
// whose sharers have all gone stays S, so the next reader gets S, not E.
void test_coarse_evict(Env& env) {
    Lines lines;
    const uint64_t line = lines.fresh();
    const std::vector<int> sharers = {4, 28, 52, 76, 99};
    make_coarse(env, line, sharers);
    const int h = complete(env, 28, REQ_EVICT, line);
    check(env, env.agent(28).request(h).last_rsp == RSP_COMP, "Evict got no Comp");
    check(env, env.model.dir_presence(line) == groups_of({4, 28, 52, 76, 99}),
          "the model dropped a group bit on an Evict");
    for (int agent : {4, 52, 76, 99}) complete(env, agent, REQ_EVICT, line);
    complete(env, 30, REQ_EVICT, line);  // groupmate that never held it

    const int read = complete(env, 110, REQ_READ_SHARED, line);
    check(env, env.agent(110).request(read).grant == GRANT_S,
          "reader of a coarse entry whose sharers evicted was granted %s, not S",
          grant_name(env.agent(110).request(read).grant));
    SnoopMarks marks(env);
    complete(env, 60, REQ_READ_UNIQUE, line);
    expect_targets(env, marks, line, SNP_INVALIDATE,
                   groups_of({4, 28, 52, 76, 99, 110}) & ~agent_bit(60),
                   "ReadUnique after Evicts on a coarse entry");
    expect_rows(env, {"Evict/S/coarse/R-in-P", "ReadShared/S/coarse/R-not-in-P"});
}

// Forwards and recalls name 7-bit agents, and a shared line goes coarse between them.
void test_coarse_forwards(Env& env) {
    Lines lines;
    for (int round = 0; round < 4; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = 64 + round * 13, reader = 127 - 8 - round * 9;
        own(env, owner, line, true);
        SnoopMarks forward(env);
        complete(env, reader, REQ_READ_SHARED, line);
        expect_targets(env, forward, line, SNP_FWD_SHARED, agent_bit(owner), "forward-shared");
        expect_state(env, reader, line, Agent::S);
        for (int k = 0; k < 4; ++k)
            complete(env, ((round * 7 + k * 31) % COHERENT_AGENTS) | 1, REQ_READ_SHARED, line);
        const bool coarse = env.model.dir_coarse(line);
        complete(env, NONCOHERENT + round, REQ_READ_NOSNP, line);  // no snoop on S
        const int taker = 100 + round;
        own(env, taker, line, true);
        SnoopMarks unique(env);
        complete(env, 8 + round, REQ_CLEAN_UNIQUE, line);
        expect_targets(env, unique, line, SNP_FWD_UNIQUE, agent_bit(taker), "forward-unique");
        env.agent(8 + round).store_random(line);
        SnoopMarks recall(env);
        complete(env, NONCOHERENT + 4 + round, REQ_READ_NOSNP, line);
        expect_targets(env, recall, line, SNP_RECALL, agent_bit(8 + round), "recall");
        env.report.info("round %d: the shared line was %s", round,
                        coarse ? "coarse" : "in pointers");
    }
    expect_rows(env, {"ReadShared/O/other", "CleanUnique/O/other", "ReadNoSnp/O/other"});
}

// directed: atomics, victims and quarantine on coarse entries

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

// A head reduction on a coarse entry invalidates every agent of the set groups, its own
// group included, and the line then holds the memory value plus the operand.
void test_reduce_coarse(Env& env) {
    Lines lines;
    for (int round = 0; round < 2; ++round) {
        const uint64_t line = lines.fresh();
        make_coarse(env, line, {2, 26, 50, 74, 98});
        const int requester = round ? 27 : NONCOHERENT + 1;
        const bool size64 = round == 1;
        const LineData data = reduce::random_operand(env.rng, AMO_CODE_ADD, size64);
        LineData expected = env.golden.get(line);
        reduce::apply(AMO_CODE_ADD, size64, expected, data, full_mask());
        SnoopMarks marks(env);
        const int h = complete(env, requester, REQ_REDUCE, line,
                               steps::reduce(AMO_CODE_ADD, size64, data), 3000);
        const auto& request = env.agent(requester).request(h);
        check(env, request.last_rsp == RSP_COMP && request.status == STATUS_OK,
              "reduction completed with %s status %d", rsp_op_name(request.last_rsp),
              request.status);
        expect_targets(env, marks, line, SNP_INVALIDATE, groups_of({2, 26, 50, 74, 98}),
                       "reduction on a coarse entry");
        const LineData seen = read_line(env, line, NONCOHERENT);
        check(env, seen.bytes == expected.bytes, "the line reads %s after the reduction, "
              "expected %s", hex_line(seen).c_str(), hex_line(expected).c_str());
    }
}

// random

struct Shape {
    double coherent_rate;
    double noncoherent_rate;
    double hot_share;
    int sets;
    int per_set;
    int hot;
};

void random_run(Env& env, uint64_t cycles, const Shape& shape) {
    static std::vector<uint64_t> lines, hot;
    lines.clear();
    hot.clear();
    for (int s = 0; s < shape.sets; ++s)
        for (int k = 0; k < shape.per_set; ++k)
            lines.push_back(line_in_set((70 + s * 29) % SETS, k));
    for (int k = 0; k < shape.hot; ++k) hot.push_back(lines[(k * 7919) % lines.size()]);
    for (auto& agent : env.agents) {
        agent->snoop_delay_max = 10;
        agent->forward_delay_max = 8;
        agent->ack_delay_max = 4;
        Traffic& traffic = agent->traffic;
        traffic.enabled = true;
        traffic.lines = &lines;
        traffic.hot = &hot;
        traffic.hot_share = shape.hot_share;
        traffic.rate = agent->coherent ? shape.coherent_rate : shape.noncoherent_rate;
        traffic.max_outstanding = 3;
        traffic.capacity = 16;
    }
    env.run(cycles);
    env.quiesce(100000);
    check_superset(env, lines);
    int coarse_rows = 0;
    for (auto& [row, count] : env.model.rows)
        if (row.find("coarse") != std::string::npos || row.find("overflow") != std::string::npos)
            coarse_rows += count;
    for (auto& [row, count] : env.model.rows)
        if (row.find("coarse") != std::string::npos)
            env.report.info("row %s: %d", row.c_str(), count);
    env.report.info("%d lookups on coarse entries or overflowing to them", coarse_rows);
    check(env, coarse_rows > 0, "the random run never made an entry coarse");
    print_stats(env);
}

}  // namespace

std::vector<TestCase> lhn128_tests() {
    std::vector<TestCase> list = {
        {"lhn128_rows_read_shared", 1, 20000, test_rows_read_shared},
        {"lhn128_rows_read_unique", 1, 20000, test_rows_read_unique},
        {"lhn128_rows_clean_unique", 1, 20000, test_rows_clean_unique},
        {"lhn128_rows_writeback", 1, 20000, test_rows_writeback},
        {"lhn128_rows_noncoherent", 1, 20000, test_rows_noncoherent},
        {"coarse_overflow", 1, 30000, test_coarse_overflow},
        {"coarse_snoop_groups", 1, 40000, test_coarse_snoop_groups},
        {"r3_clean_unique_coarse", 1, 30000, test_r3_clean_unique_coarse},
        {"coarse_evict", 1, 20000, test_coarse_evict},
        {"coarse_forwards", 1, 40000, test_coarse_forwards},
        {"lhn128_atomic_coarse", 1, 20000, test_atomic_coarse},
        {"lhn128_victim_coarse", 1, 30000, test_victim_coarse},
        {"lhn128_quarantine_in_group", 1, 20000, test_quarantine_in_group},
        {"lhn128_reduce_coarse", 1, 20000, test_reduce_coarse},
        {"lhn128_reduce_all_agents", 1, 100000,
         [](Env& env) { reduce::many_requesters(env, 0, AGENTS - 1, 3, 300); }},
        {"lhn128_reduce_upper_agents", 1, 100000,
         [](Env& env) { reduce::many_requesters(env, 36, COHERENT_AGENTS - 1, 4, 340); }},
        {"lhn128_sync_table_full", 1, 100000, syncload::table_full},
        {"lhn128_sync_barrier_128", 1, 60000,
         [](Env& env) {
             syncload::barrier_together(env, AGENTS, 2, "lhn128_sync_barrier_128", 0);
         }},
    };
    const Shape mix{0.005, 0.005, 0.3, 32, 6, 8};
    const Shape hot{0.01, 0.005, 0.8, 4, 4, 4};
    for (uint64_t seed : {1, 2, 3})
        list.push_back({"lhn128_random_mix." + std::to_string(seed), seed, 300000,
                        [mix](Env& env) { random_run(env, 40000, mix); }});
    for (uint64_t seed : {1, 2})
        list.push_back({"lhn128_random_hot." + std::to_string(seed), seed, 300000,
                        [hot](Env& env) { random_run(env, 30000, hot); }});
    for (const TestCase& test : directed_tests("lhn128_")) list.push_back(test);
    for (TestCase test : snoop_recovery_tests()) {
        test.name = "lhn128_" + test.name;
        list.push_back(test);
    }
    return list;
}

}  // namespace lhn
