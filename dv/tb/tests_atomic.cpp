// Far atomics and the atomic line cache at the top level
#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstring>
#include <memory>

#include "amo_ref.h"
#include "env.h"
#include "test_steps.h"
#include "tests.h"

namespace lhn {

namespace {

using steps::amo;
using steps::check;
using steps::expect_error;
using steps::expect_ok;
using steps::flush_atomic_lines;
using steps::hex;
using steps::complete;
using steps::own;
using steps::start;
using steps::wait_done;

constexpr uint64_t WAIT = 8000;  // cycles a request may take in these tests
constexpr double HOT_INT_TARGET = 0.5;   // completions per cycle
constexpr double HOT_FP64_TARGET = 0.25;
constexpr int64_t HOME_TIME_TARGET = 14;  // cycles
constexpr int HOT_COMPLETIONS = 2000;
constexpr uint64_t OWN_BIT = 1ull << 63;

uint64_t set_line(int set, int index) {
    return (static_cast<uint64_t>(index + 1) << 15) | (static_cast<uint64_t>(set) << 4);
}

// fresh lines in sets the other directed tests leave alone
struct Lines {
    int next = 0;
    int base_set = 1500;
    uint64_t fresh() {
        const int n = next++;
        return set_line((base_set + n * 37) % SETS, 9 + n / SETS);
    }
};

// value-returning atomic, completed
const Agent::Request& atomic(Env& env, int agent, uint64_t line, const IssueOptions& options) {
    return env.agent(agent).request(complete(env, agent, REQ_ATOMIC, line, options, WAIT));
}

// reads the word through a fetch-or of zero
uint64_t peek(Env& env, int agent, uint64_t line, int offset, bool size64) {
    const auto& request = atomic(env, agent, line, amo(AMO_CODE_OR, size64, false, offset, 0));
    expect_ok(env, request, "fetch-or of zero");
    return request.result;
}

void store_word(Env& env, int agent, uint64_t line, int offset, uint64_t value, int size) {
    std::vector<uint8_t> bytes(static_cast<size_t>(size));
    for (int i = 0; i < size; ++i) bytes[i] = static_cast<uint8_t>(value >> (8 * i));
    env.agent(agent).store(line, offset, bytes);
}

void answer_delays(Env& env, int low, int high) {
    for (auto& agent : env.agents) {
        agent->snoop_delay_min = low;
        agent->snoop_delay_max = high;
        agent->forward_delay_max = high;
    }
}

void print_atomic_stats(Env& env) {
    int ok = 0, errors = 0, cached = 0, recalled = 0;
    for (const auto& record : env.model.atomics) {
        (record.status == STATUS_OK ? ok : errors)++;
        cached += record.from_cache;
        recalled += record.recalled;
    }
    int retries = 0;
    for (auto& agent : env.agents) retries += agent->retries;
    env.report.info("%zu atomics completed (%d OK, %d error), %d from the line cache, %d with "
                    "snoops, %d line cache writes, %d retries, memory reads %d writes %d",
                    env.model.atomics.size(), ok, errors, cached, recalled,
                    env.model.atomic_cache_writes, retries, env.ddr.reads_done,
                    env.ddr.writes_done);
}

// directed: every operation, width and flavor

struct Case {
    int op;
    uint64_t old;
    uint64_t operand;
    uint64_t compare;
};

std::vector<Case> integer_cases(bool size64) {
    const uint64_t mask = size64 ? ~0ull : 0xffffffffull;
    const uint64_t smax = mask >> 1, smin = smax + 1;
    // 32-bit operands carry junk above bit 31, which must be ignored
    const uint64_t junk = size64 ? 0 : 0xdeadbeef00000000ull;
    std::vector<Case> cases = {
        {AMO_CODE_ADD, mask, 1 | junk, 0},         // wraps to zero
        {AMO_CODE_ADD, smax, 1 | junk, 0},         // signed overflow
        {AMO_CODE_ADD, smin, mask | junk, 0},
        {AMO_CODE_ADD, 0x1234, 0, 0},
        {AMO_CODE_AND, 0xf0f0f0f0f0f0f0f0ull & mask, 0xff00ff00ff00ff00ull | junk, 0},
        {AMO_CODE_AND, mask, 0 | junk, 0},
        {AMO_CODE_OR, 0x0123456789abcdefull & mask, 0xf000000000000001ull | junk, 0},
        {AMO_CODE_OR, 0, 0 | junk, 0},
        {AMO_CODE_XOR, mask, mask | junk, 0},
        {AMO_CODE_XOR, 0x5555555555555555ull & mask, 0xaaaaaaaaaaaaaaaaull | junk, 0},
        {AMO_CODE_SWAP, 0x1111111111111111ull & mask, 0x2222222222222222ull | junk, 0},
        {AMO_CODE_SMIN, smin, smax | junk, 0},
        {AMO_CODE_SMIN, smax, smin | junk, 0},
        {AMO_CODE_SMIN, mask, 0 | junk, 0},  // -1 against 0
        {AMO_CODE_SMIN, 5, 5 | junk, 0},
        {AMO_CODE_SMAX, smin, smax | junk, 0},
        {AMO_CODE_SMAX, 0, mask | junk, 0},
        {AMO_CODE_SMAX, mask, smin | junk, 0},
        {AMO_CODE_UMIN, 0, mask | junk, 0},
        {AMO_CODE_UMIN, mask, 0 | junk, 0},
        {AMO_CODE_UMIN, smin, smax | junk, 0},
        {AMO_CODE_UMAX, smax, smin | junk, 0},
        {AMO_CODE_UMAX, 0, mask | junk, 0},
        {AMO_CODE_UMAX, 7, 7 | junk, 0},
        {AMO_CODE_CAS, 0x600dull, 0xbeefull | junk, 0x600dull | junk},  // hit
        {AMO_CODE_CAS, 0x600dull, 0xbeefull | junk, 0x600eull},                // miss
        {AMO_CODE_CAS, smin, 0, smin | (size64 ? 0 : 0x1ull << 40)},          // hit
        {AMO_CODE_CAS, mask, 1, smax},                                         // miss
    };
    return cases;
}

std::vector<Case> fp_cases(bool size64) {
    // patterns: +0, -0, smallest and largest subnormal, 1, 1.5, largest normal, inf,
    // quiet and signalling NaN
    struct Format {
        uint64_t zero_neg, sub_min, sub_max, one, one_half, max, inf, qnan, snan, neg_qnan;
        uint64_t tie_half_ulp, tie_odd, ulp_one_half;
    };
    const Format f = size64
                         ? Format{0x8000000000000000ull, 1, 0x000fffffffffffffull,
                                  0x3ff0000000000000ull, 0x3ff8000000000000ull,
                                  0x7fefffffffffffffull, 0x7ff0000000000000ull,
                                  0x7ff8000000000000ull, 0x7ff0000000000001ull,
                                  0xfff8000000000123ull, 0x3ca0000000000000ull,
                                  0x3ff0000000000001ull, 0x3cb8000000000000ull}
                         : Format{0x80000000ull, 1, 0x007fffffull, 0x3f800000ull, 0x3fc00000ull,
                                  0x7f7fffffull, 0x7f800000ull, 0x7fc00000ull, 0x7f800001ull,
                                  0xffc00123ull, 0x33800000ull, 0x3f800001ull, 0x34400000ull};
    const uint64_t sign = size64 ? 0x8000000000000000ull : 0x80000000ull;
    std::vector<Case> cases;
    for (int op : {AMO_CODE_FADD, AMO_CODE_FMIN, AMO_CODE_FMAX}) {
        const std::vector<std::pair<uint64_t, uint64_t>> pairs = {
            {0, 0},
            {0, f.zero_neg},
            {f.zero_neg, 0},
            {f.zero_neg, f.zero_neg},
            {f.sub_min, f.sub_min},
            {f.sub_max, f.sub_min},           // carries into the smallest normal
            {f.sub_min | sign, f.sub_min},    // exact zero
            {f.sub_max, f.sub_max | sign},
            {f.one, f.one | sign},            // cancellation to +0
            {f.one_half, f.one | sign},
            {f.inf, f.one},
            {f.inf, f.inf | sign},            // opposite infinities
            {f.inf | sign, f.inf | sign},
            {f.one, f.inf | sign},
            {f.qnan, f.one},
            {f.one, f.snan},
            {f.snan, f.neg_qnan},
            {f.neg_qnan, f.inf},
            {f.max, f.max},                   // overflow
            {f.max | sign, f.max | sign},
            {f.one, f.tie_half_ulp},          // tie, stays even
            {f.tie_odd, f.tie_half_ulp},      // tie, rounds up to even
            {f.one, f.ulp_one_half},          // above the tie
            {f.one | sign, f.tie_half_ulp},
            {f.sub_min, f.one},
        };
        for (auto [old, operand] : pairs) cases.push_back({op, old, operand, 0});
    }
    return cases;
}

// Each case sets the word with a swap, runs the operation and reads the word back, so
// the new value is seen at the ports even for posted and compare-and-swap operations.
void run_cases(Env& env, const std::vector<Case>& cases, bool size64, int first_agent) {
    Lines lines;
    lines.base_set = 1500 + first_agent;
    std::vector<uint64_t> targets;
    for (int i = 0; i < 6; ++i) targets.push_back(lines.fresh());
    const int size = size64 ? 8 : 4;
    int index = 0;
    for (int posted = 0; posted < 2; ++posted) {
        for (const Case& c : cases) {
            const int agent = (first_agent + index * 5) % AGENTS;
            const uint64_t line = targets[index % targets.size()];
            const int offset = size * ((index * 3) % (LINE_BYTES / size));
            const uint64_t mask = size64 ? ~0ull : 0xffffffffull;
            ++index;

            if (index % 4 == 0 && agent < COHERENT_AGENTS) {
                // the word comes from a dirty owner's recalled data
                own(env, agent, line, false, WAIT);
                store_word(env, agent, line, offset, c.old, size);
            } else {
                atomic(env, (agent + 7) % AGENTS, line, amo(AMO_CODE_SWAP, size64, false, offset,
                                                             c.old));
            }
            const auto& request =
                atomic(env, agent, line, amo(c.op, size64, posted, offset, c.operand, c.compare));
            char what[80];
            std::snprintf(what, sizeof what, "%s %d-bit %s", amo_op_name(c.op), size * 8,
                          posted ? "posted" : "value-returning");
            expect_ok(env, request, what);
            if (!posted)
                check(env, request.result == c.old, "%s returned 0x%llx, expected 0x%llx", what,
                      hex(request.result), hex(c.old));
            const AmoOutcome outcome = amo_execute(c.op, size64, c.old, c.operand, c.compare);
            const uint64_t expected = outcome.writes ? outcome.value : c.old & mask;
            const uint64_t seen = peek(env, (agent + 11) % AGENTS, line, offset, size64);
            check(env, seen == expected, "%s of 0x%llx and 0x%llx left 0x%llx, expected 0x%llx",
                  what, hex(c.old), hex(c.operand), hex(seen), hex(expected));
        }
    }
}

void test_atomic_int_ops(Env& env) {
    answer_delays(env, 0, 6);
    for (bool size64 : {false, true}) run_cases(env, integer_cases(size64), size64, size64 ? 3 : 0);
    flush_atomic_lines(env);
    print_atomic_stats(env);
}

void test_atomic_fp_ops(Env& env) {
    answer_delays(env, 0, 6);
    for (bool size64 : {false, true}) run_cases(env, fp_cases(size64), size64, size64 ? 9 : 6);

    // random operands, including chained adds on one word
    Lines lines;
    lines.base_set = 1700;
    const uint64_t line = lines.fresh();
    for (int i = 0; i < 60; ++i) {
        const bool size64 = i % 2;
        uint64_t operand = env.rng.next();
        if (i % 3 == 0) operand &= size64 ? 0x80ffffffffffffffull : 0x80ffffffull;
        const int op = i % 5 == 0 ? AMO_CODE_FMAX : i % 5 == 1 ? AMO_CODE_FMIN : AMO_CODE_FADD;
        const auto& request = atomic(env, i % AGENTS, line,
                                     amo(op, size64, i % 4 == 0, size64 ? 8 : 4 * (i % 2 + 4),
                                         operand));
        expect_ok(env, request, "random FP operation");
    }
    flush_atomic_lines(env);
    print_atomic_stats(env);
}

void test_atomic_bad_requests(Env& env) {
    Lines lines;
    lines.base_set = 1710;
    const uint64_t owned = lines.fresh();
    own(env, 3, owned, false, WAIT);
    store_word(env, 3, owned, 8, 0x0102030405060708ull, 8);
    const uint64_t cached = lines.fresh();
    const uint64_t cached_word = atomic(env, 4, cached, amo(AMO_CODE_ADD, true, false, 0, 1)).result;
    const int writes_before = env.model.atomic_cache_writes;

    struct Bad {
        int op;
        bool size64;
        int offset;
    };
    const std::vector<Bad> bad = {{13, true, 8},           {14, false, 4},
                                  {15, true, 0},           {AMO_CODE_ADD, true, 4},
                                  {AMO_CODE_CAS, true, 1}, {AMO_CODE_FADD, true, 7},
                                  {AMO_CODE_SWAP, false, 2}, {AMO_CODE_FMIN, false, 1},
                                  {AMO_CODE_UMAX, false, 63}};
    int index = 0;
    for (const Bad& b : bad) {
        for (int posted = 0; posted < 2; ++posted) {
            for (uint64_t line : {owned, cached}) {
                const int agent = index++ % 2 ? 20 : 33;
                const auto& request =
                    atomic(env, agent, line, amo(b.op, b.size64, posted, b.offset, 0x55, 0x55));
                expect_error(env, request, "reserved or misaligned atomic");
                check(env, request.last_rsp == (posted ? RSP_COMP : RSP_AMO_RESULT),
                      "a %s bad atomic completed with %s", posted ? "posted" : "value-returning",
                      rsp_op_name(request.last_rsp));
            }
        }
    }
    check(env, env.agent(3).state(owned) == Agent::M, "a bad atomic took the owner's line");
    check(env, env.model.atomic_cache_writes == writes_before, "a bad atomic flushed the line "
          "cache");
    check(env, env.model.rows.count("Atomic/bad") != 0, "no bad atomic reached the model");
    check(env, peek(env, 5, cached, 0, true) == cached_word + 1,
          "the cached word changed");
    flush_atomic_lines(env);
}

// directed: corner cases

void test_atomic_meets_writeback(Env& env) {
    Lines lines;
    lines.base_set = 1720;
    for (int round = 0; round < 8; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = round, requester = 10 + round % 4 + (round % 3 == 0 ? 22 : 0);
        const bool partial = round % 2;
        own(env, owner, line, false, WAIT);
        store_word(env, owner, line, 16, 0x1000 + round, 8);
        env.agent(owner).snoop_delay_for_line[line] = round % 4 < 2 ? 0 : 60;
        if (round < 4) {
            // the atomic is ahead: its recall takes the dirty data, the writeback is stale
            const int handle = start(env, requester, REQ_ATOMIC, line,
                                     amo(AMO_CODE_ADD, true, round % 3 == 1, 16, 5));
            env.run_until([&] { return env.agent(requester).accepted(handle); }, 2000,
                          "atomic accepted");
            const int writeback = start(env, owner,
                                        partial ? REQ_WRITEBACK_PARTIAL : REQ_WRITEBACK_FULL, line);
            wait_done(env, requester, handle, WAIT);
            wait_done(env, owner, writeback, WAIT);
            check(env, env.agent(owner).request(writeback).last_rsp == RSP_COMP,
                  "the writeback behind the atomic was not stale");
            if (!env.agent(requester).request(handle).options.posted)
                check(env, env.agent(requester).request(handle).result ==
                               static_cast<uint64_t>(0x1000 + round),
                      "the atomic missed the owner's dirty data");
        } else {
            // the writeback is ahead and lands first
            const int writeback = start(env, owner,
                                        partial ? REQ_WRITEBACK_PARTIAL : REQ_WRITEBACK_FULL, line);
            IssueOptions options = amo(AMO_CODE_ADD, true, false, 16, 5);
            options.not_before = env.now + 2;
            const int handle = start(env, requester, REQ_ATOMIC, line, options);
            wait_done(env, owner, writeback, WAIT);
            wait_done(env, requester, handle, WAIT);
            check(env, env.agent(requester).request(handle).result ==
                           static_cast<uint64_t>(0x1000 + round),
                  "the atomic missed the written-back data");
        }
        check(env, peek(env, 33, line, 16, true) == static_cast<uint64_t>(0x1005 + round),
              "the word does not hold the sum");
    }
    flush_atomic_lines(env);
}

void test_atomic_cas_poisoned(Env& env) {
    Lines lines;
    lines.base_set = 1730;
    for (int round = 0; round < 4; ++round) {
        const bool posted = round % 2;
        // poison in the owner's dirty copy
        const uint64_t line = lines.fresh();
        own(env, round, line, false, WAIT);
        store_word(env, round, line, 8, 0x77, 8);
        env.agent(round).poison_copy(line, 0);
        const auto& request =
            atomic(env, 20 + round, line, amo(AMO_CODE_CAS, true, posted, 8, 0x99, 0x77));
        expect_error(env, request, "compare-and-swap on a poisoned owner copy");

        // poison already in memory, compare hit and miss
        const uint64_t written = lines.fresh();
        own(env, 8 + round, written, false, WAIT);
        store_word(env, 8 + round, written, 40, 0x1234, 8);
        env.agent(8 + round).poison_copy(written, 1);
        complete(env, 8 + round, REQ_WRITEBACK_FULL, written, {}, WAIT);
        for (uint64_t compare : {0x1234ull, 0x1235ull}) {
            const auto& cas = atomic(env, 32 + round, written,
                                     amo(AMO_CODE_CAS, round >= 2, posted, 40, 0x42, compare));
            expect_error(env, cas, "compare-and-swap on poisoned memory");
        }
        // the other beat is clean, so an atomic there succeeds and the line stays out
        const auto& clean = atomic(env, 24, written, amo(AMO_CODE_CAS, true, posted, 0,
                                                         0x42, env.golden.get(written).bytes[0]));
        expect_ok(env, clean, "compare-and-swap on the clean beat");
        check(env, !env.model.line_cached(written), "a line with a poisoned beat was installed");
        const auto& read =
            env.agent(34).request(complete(env, 34, REQ_READ_NOSNP, written, {}, WAIT));
        check(env, read.received.poison[1] && !read.received.poison[0],
              "read after the atomics: poison %d/%d, expected beat 1 only",
              read.received.poison[0], read.received.poison[1]);
    }
    flush_atomic_lines(env);
}

void test_atomic_partial_recall(Env& env) {
    Lines lines;
    lines.base_set = 1740;
    for (int round = 0; round < 12; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = round % 8, requester = round % 3 == 0 ? owner : 16 + round;
        const bool size64 = round % 2;
        const int offset = round % 4 < 2 ? 0 : size64 ? 40 : 36;
        own(env, owner, line, false, WAIT);
        // dirty bytes cover part of the operand word and a byte of the other beat
        env.agent(owner).store(line, offset + 2, {0xa1, 0xb2});
        env.agent(owner).store(line, (offset + 40) % LINE_BYTES, {0xc3});
        env.agent(owner).snoop_delay_for_line[line] = round % 3 == 1 ? 90 : 0;
        const int op = round % 3 == 2 ? AMO_CODE_FADD : round % 3 == 1 ? AMO_CODE_UMAX
                                                                         : AMO_CODE_XOR;
        const auto& request =
            atomic(env, requester, line, amo(op, size64, round % 5 == 0, offset, 0x0f0f0f0f0f0f0f0full));
        expect_ok(env, request, "atomic on partial dirty bytes");
        check(env, env.agent(owner).state(line) == Agent::I, "the owner kept its copy");
        complete(env, 35, REQ_READ_NOSNP, line, {}, WAIT);
    }
    flush_atomic_lines(env);
}

void test_atomic_cache_flush_read(Env& env) {
    Lines lines;
    lines.base_set = 1750;
    for (int round = 0; round < 4; ++round) {
        const uint64_t line = lines.fresh();
        const int writes = env.model.atomic_cache_writes;
        atomic(env, 0 + round, line, amo(AMO_CODE_ADD, true, false, 0, 3));
        check(env, env.model.line_cached(line), "the line was not installed");

        // another agent's read writes the line back, then reads again
        const auto& shared = env.agent(10 + round).request(
            complete(env, 10 + round, REQ_READ_SHARED, line, {}, WAIT));
        check(env, shared.grant == GRANT_E, "ReadShared after the flush granted %s",
              grant_name(shared.grant));
        check(env, env.model.atomic_cache_writes == writes + 1, "no flush before the read");
        complete(env, 33, REQ_READ_NOSNP, line, {}, WAIT);
        complete(env, 20 + round, REQ_READ_SHARED, line, {}, WAIT);
        complete(env, 20 + round, REQ_EVICT, line, {}, WAIT);

        // every other request type flushes too
        const std::vector<int> others = {REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_READ_NOSNP,
                                         REQ_WRITE_NOSNP, REQ_EVICT, REQ_WRITEBACK_FULL};
        for (int op : others) {
            atomic(env, 32 + round % 4, line, amo(AMO_CODE_ADD, round % 2, true, 8, 1));
            const int before = env.model.atomic_cache_writes;
            IssueOptions options;
            if (op == REQ_WRITE_NOSNP) {
                options.given_data = true;
                for (auto& byte : options.data.bytes) byte = static_cast<uint8_t>(env.rng.next());
                options.mask = {0x0000ff0fu, 0x1u};
            }
            const int agent = op == REQ_WRITE_NOSNP || op == REQ_READ_NOSNP ? 34 : 24 + round;
            complete(env, agent, op, line, options, WAIT);
            env.run(100);
            check(env, env.model.atomic_cache_writes == before + 1, "%s did not flush the line",
                  req_op_name(op));
            if (env.agent(agent).state(line) != Agent::I)
                complete(env, agent, REQ_EVICT, line, {}, WAIT);
        }
        complete(env, 35, REQ_READ_NOSNP, line, {}, WAIT);
    }
    flush_atomic_lines(env);
}

// More hot lines than the cache holds, with operations queued on most of them, so
// installs evict and some lines cannot be installed at all.
void test_atomic_cache_eviction(Env& env) {
    static std::vector<uint64_t> hot;
    hot.clear();
    Lines lines;
    lines.base_set = 1760;
    for (int i = 0; i < 24; ++i) hot.push_back(lines.fresh());
    answer_delays(env, 0, 4);
    for (int index = 0; index < AGENTS; ++index) {
        Traffic& traffic = env.agent(index).traffic;
        traffic.enabled = true;
        traffic.lines = &hot;
        traffic.atomic_lines = &hot;
        traffic.atomic_share = 1.0;
        traffic.rate = 0.5;
        traffic.max_outstanding = 4;
    }
    env.run(6000);
    for (auto& agent : env.agents) agent->traffic.atomic_share = 0.9;  // some reads and writes
    env.run(3000);
    for (auto& agent : env.agents) agent->traffic.enabled = false;
    env.quiesce(100000);
    int cached = 0;
    for (uint64_t line : hot) cached += env.model.line_cached(line);
    check(env, cached <= 16, "%d lines in the line cache, it holds 16", cached);
    check(env, env.model.atomic_cache_writes >= 8, "only %d line cache writes with 24 hot lines",
          env.model.atomic_cache_writes);
    print_atomic_stats(env);
    flush_atomic_lines(env);
}

void test_atomic_shared_line(Env& env) {
    Lines lines;
    lines.base_set = 1770;
    for (int round = 0; round < 6; ++round) {
        const uint64_t line = lines.fresh();
        const std::vector<int> sharers = {round, round + 4, round + 8, round + 12, round + 16};
        for (int agent : sharers) complete(env, agent, REQ_READ_SHARED, line, {}, WAIT);
        for (int agent : sharers) env.agent(agent).snoop_delay_for_line[line] = 5 * agent;
        const int requester = round % 3 == 0 ? sharers[2] : round % 3 == 1 ? 30 : 32 + round % 4;
        const auto& request = atomic(env, requester, line,
                                     amo(round % 2 ? AMO_CODE_SMAX : AMO_CODE_FADD, round % 4 < 2,
                                         round % 2, 8 * (round % 8), 0x40490fdb40490fdbull));
        expect_ok(env, request, "atomic on a shared line");
        for (int agent : sharers)
            check(env, env.agent(agent).state(line) == Agent::I, "sharer %d kept its copy", agent);
        check(env, request.done_cycle >= request.accept_cycle + 5u * sharers.back(),
              "the atomic completed %llu cycles after acceptance, before the slowest ack",
              hex(request.done_cycle - request.accept_cycle));
        complete(env, sharers[0], REQ_READ_SHARED, line, {}, WAIT);
    }
    flush_atomic_lines(env);
}

// named review cases

void test_dr01_posted_after_acks(Env& env) {
    Lines lines;
    lines.base_set = 1780;
    for (int round = 0; round < 6; ++round) {
        const uint64_t flag = lines.fresh();
        for (int agent = 1; agent <= 6; ++agent) {
            complete(env, agent + round, REQ_READ_SHARED, flag, {}, WAIT);
            env.agent(agent + round).snoop_delay_for_line[flag] = agent == 3 ? 150 : 10;
        }
        const int producer = round % 2 ? 0 : 33;
        const auto& request = env.agent(producer).request(
            complete(env, producer, REQ_ATOMIC, flag,
                     amo(AMO_CODE_SWAP, round % 3 != 2, true, 0, round + 1), WAIT));
        expect_ok(env, request, "posted swap of a shared flag");
        check(env, request.done_cycle >= request.accept_cycle + 150,
              "the posted swap completed %llu cycles after acceptance, before the delayed ack",
              hex(request.done_cycle - request.accept_cycle));
        check(env, peek(env, 7 + round, flag, 0, false) == static_cast<uint64_t>(round + 1),
              "the flag does not hold the swapped value");
    }

    // a posted atomic on poisoned data reports the error
    for (int round = 0; round < 4; ++round) {
        const uint64_t line = lines.fresh();
        own(env, 20 + round, line, false, WAIT);
        store_word(env, 20 + round, line, 32, 9, 8);
        env.agent(20 + round).poison_copy(line, 1);
        const auto& request =
            atomic(env, 34, line, amo(round % 2 ? AMO_CODE_ADD : AMO_CODE_FMAX, round < 2, true,
                                      32, 1));
        expect_error(env, request, "posted atomic on poisoned data");
        check(env, request.last_rsp == RSP_COMP, "posted atomic completed with %s",
              rsp_op_name(request.last_rsp));
    }
    flush_atomic_lines(env);
}

void test_dr02_read_behind_install(Env& env) {
    Lines lines;
    lines.base_set = 1790;
    const std::vector<int> readers = {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE,
                                      REQ_READ_NOSNP,  REQ_WRITE_NOSNP, REQ_EVICT};
    int round = 0;
    for (int setup = 0; setup < 3; ++setup) {
        for (int op : readers) {
            const uint64_t line = lines.fresh();
            if (setup == 1) {
                own(env, 5, line, false, WAIT);
                store_word(env, 5, line, 0, 40, 8);
            } else if (setup == 2) {
                atomic(env, 6, line, amo(AMO_CODE_ADD, true, false, 0, 40));
            }
            const int reader = op == REQ_READ_NOSNP || op == REQ_WRITE_NOSNP ? 33 : 12 + round % 8;
            const int handle = start(env, 1 + round % 4, REQ_ATOMIC, line,
                                     amo(AMO_CODE_ADD, true, round % 2, 0, 1));
            IssueOptions options;
            options.not_before = env.now + 1;
            if (op == REQ_WRITE_NOSNP) {
                options.given_data = true;
                options.mask = {0xf0u, 0u};
            }
            const int read = start(env, reader, op, line, options);
            wait_done(env, 1 + round % 4, handle, WAIT);
            wait_done(env, reader, read, WAIT);
            const auto& request = env.agent(reader).request(read);
            check(env, request.accept_cycle > env.agent(1 + round % 4).request(handle).accept_cycle,
                  "the %s was accepted ahead of the atomic", req_op_name(op));
            if (op == REQ_READ_SHARED)
                check(env, request.grant == GRANT_E, "ReadShared behind the atomic granted %s",
                      grant_name(request.grant));
            check(env, !env.model.line_cached(line), "the line stayed in the line cache");
            if (env.agent(reader).state(line) != Agent::I)
                complete(env, reader, REQ_EVICT, line, {}, WAIT);
            complete(env, 34, REQ_READ_NOSNP, line, {}, WAIT);
            ++round;
        }
    }
    flush_atomic_lines(env);
}

void hot_burst(Env& env, uint64_t line, int op, bool size64, int round,
               uint64_t& first_done, uint64_t& last_done) {
    std::vector<int> handles(COHERENT_AGENTS);
    for (int agent = 0; agent < COHERENT_AGENTS; ++agent) {
        uint64_t operand = static_cast<uint64_t>(agent + 1);
        if (op == AMO_CODE_FADD) operand = size64 ? 0x3ff0000000000000ull : 0x3f800000ull;
        handles[agent] = start(env, agent, REQ_ATOMIC, line,
                               amo(op, size64, (agent + round) % 2, 0, operand));
    }
    first_done = ~0ull;
    last_done = 0;
    for (int agent = 0; agent < COHERENT_AGENTS; ++agent) {
        wait_done(env, agent, handles[agent], WAIT);
        const auto& request = env.agent(agent).request(handles[agent]);
        expect_ok(env, request, "hot-line atomic");
        first_done = std::min(first_done, request.done_cycle);
        last_done = std::max(last_done, request.done_cycle);
    }
}

void test_dr12_hot_line_chain(Env& env) {
    env.random_arbitration = false;
    Lines lines;
    lines.base_set = 1800;
    const uint64_t line = lines.fresh();
    atomic(env, 0, line, amo(AMO_CODE_ADD, true, false, 0, 1));
    uint64_t worst = 0;
    for (int round = 0; round < 4; ++round) {
        uint64_t first = 0, last = 0;
        hot_burst(env, line, AMO_CODE_ADD, round % 2, round, first, last);
        worst = std::max(worst, last - first);
        env.report.info("round %d: 32 completions within %llu cycles", round, hex(last - first));
    }
    const uint64_t limit = 2 * (COHERENT_AGENTS - 1);
    std::printf("dr12_hot_line_chain: 32 atomics on one line completed within %llu cycles "
                "(target %llu)\n", hex(worst), hex(limit));
    check(env, worst <= limit, "32 chained atomics took %llu cycles between the first and last "
          "completion, the target is %llu", hex(worst), hex(limit));
    flush_atomic_lines(env);
}

// Atomics queued back to back on a cached line, with a request of another type accepted
// in the next cycle. That request asks for its flush while the last atomic still waits
// to enter the operation queue, so the line written to memory must hold every result.
void test_alc_flush_behind_queued_ops(Env& env) {
    env.random_arbitration = false;
    Lines lines;
    lines.base_set = 1860;
    const std::vector<int> others = {REQ_READ_SHARED, REQ_READ_NOSNP, REQ_READ_UNIQUE,
                                     REQ_EVICT};
    int rounds = 0, back_to_back = 0;
    for (int op : others) {
        for (int burst : {1, 2, 5}) {
            const uint64_t line = lines.fresh();
            const uint64_t base = 0x1000ull * static_cast<uint64_t>(rounds + 1);
            atomic(env, 0, line, amo(AMO_CODE_SWAP, true, false, 0, base));
            check(env, env.model.line_cached(line), "the line was not installed");
            const int writes = env.model.atomic_cache_writes;
            env.run(20);

            uint64_t expected = base;
            const uint64_t first = env.now + 4;
            std::vector<int> handles;
            for (int index = 0; index < burst; ++index) {
                IssueOptions options = amo(AMO_CODE_ADD, true, index % 2, 0,
                                           static_cast<uint64_t>(index + 1));
                options.not_before = first + static_cast<uint64_t>(index);
                handles.push_back(start(env, 1 + index, REQ_ATOMIC, line, options));
                expected += static_cast<uint64_t>(index + 1);
            }
            const int agent = op == REQ_READ_NOSNP ? 33 : 20;
            IssueOptions options;
            options.not_before = first + static_cast<uint64_t>(burst);
            const int other = start(env, agent, op, line, options);

            uint64_t last_atomic = 0;
            for (int index = 0; index < burst; ++index) {
                wait_done(env, 1 + index, handles[index], WAIT);
                const auto& request = env.agent(1 + index).request(handles[index]);
                expect_ok(env, request, "queued atomic ahead of a flush");
                last_atomic = std::max(last_atomic, request.accept_cycle);
            }
            wait_done(env, agent, other, WAIT);
            const auto& request = env.agent(agent).request(other);
            check(env, request.accept_cycle > last_atomic, "the %s was accepted ahead of an atomic",
                  req_op_name(op));
            back_to_back += request.accept_cycle == last_atomic + 1;
            env.run(50);
            check(env, env.model.atomic_cache_writes == writes + 1,
                  "%s behind %d queued atomics wrote the line %d times", req_op_name(op), burst,
                  env.model.atomic_cache_writes - writes);
            check(env, !env.model.line_cached(line), "the line stayed in the line cache");
            if (env.agent(agent).state(line) != Agent::I)
                complete(env, agent, REQ_EVICT, line, {}, WAIT);
            const uint64_t seen = peek(env, 30, line, 0, true);
            check(env, seen == expected, "%s behind %d queued atomics: the word reads 0x%llx, "
                  "expected 0x%llx", req_op_name(op), burst, hex(seen), hex(expected));
            ++rounds;
        }
    }
    env.report.info("%d rounds, %d with the request accepted in the cycle after the last "
                    "atomic", rounds, back_to_back);
    check(env, back_to_back * 2 >= rounds, "only %d of %d requests came right behind the "
          "last atomic", back_to_back, rounds);
    flush_atomic_lines(env);
}

// A stream of atomics on a cached line while head atomics on lines outside the cache
// execute. Each head atomic takes the ALU in a cycle in which queue pushes go on.
void test_alc_queue_beside_head_atomic(Env& env) {
    Lines lines;
    lines.base_set = 1870;
    const uint64_t hot = lines.fresh();
    atomic(env, 0, hot, amo(AMO_CODE_SWAP, true, false, 0, 0));
    constexpr int STREAM = 8;
    constexpr int HEADS = 24;
    auto sum = std::make_shared<uint64_t>(0);
    auto stopped = std::make_shared<bool>(false);
    auto handles = std::make_shared<std::vector<int>>(STREAM, -1);
    auto operands = std::make_shared<std::vector<uint64_t>>(STREAM, 0);
    env.on_cycle = [&env, hot, sum, stopped, handles, operands]() {
        for (int agent = 0; agent < STREAM; ++agent) {
            Agent& requester = env.agent(agent);
            int& handle = (*handles)[agent];
            if (handle >= 0) {
                if (!requester.done(handle)) continue;
                expect_ok(env, requester.request(handle), "stream atomic");
                *sum += (*operands)[agent];
                handle = -1;
            }
            if (*stopped) continue;
            (*operands)[agent] = static_cast<uint64_t>(env.rng.range(1, 1000));
            handle = requester.issue(REQ_ATOMIC, hot,
                                     amo(AMO_CODE_ADD, true, env.rng.chance(0.5), 0,
                                         (*operands)[agent]));
        }
    };
    env.run(200);

    std::vector<uint64_t> fresh;
    std::vector<std::pair<int, int>> heads;
    for (int index = 0; index < HEADS; ++index) {
        fresh.push_back(lines.fresh());
        const int agent = 16 + index % 16;
        heads.push_back({agent, start(env, agent, REQ_ATOMIC, fresh.back(),
                                      amo(AMO_CODE_SWAP, true, false, 8,
                                          0x5000ull + static_cast<uint64_t>(index)))});
        env.run(3 + index % 5);
    }
    for (auto [agent, handle] : heads) {
        wait_done(env, agent, handle, WAIT);
        expect_ok(env, env.agent(agent).request(handle), "head atomic beside the stream");
    }
    *stopped = true;
    env.run_until([handles] {
        return std::all_of(handles->begin(), handles->end(), [](int handle) { return handle < 0; });
    }, WAIT, "the stream draining");
    env.on_cycle = nullptr;

    const uint64_t seen = peek(env, 30, hot, 0, true);
    check(env, seen == *sum, "the stream line reads 0x%llx, expected 0x%llx", hex(seen),
          hex(*sum));
    for (int index = 0; index < HEADS; ++index) {
        const uint64_t value = peek(env, 31, fresh[index], 8, true);
        check(env, value == 0x5000ull + static_cast<uint64_t>(index),
              "head atomic line %d reads 0x%llx", index, hex(value));
    }
    print_atomic_stats(env);
    flush_atomic_lines(env);
}

// home time of atomics on a line owned dirty elsewhere, recall answered before and
// after the memory data
int64_t measure_home_time(Env& env, Lines& lines, int op, bool size64, int rounds,
                          const char* label) {
    int64_t worst = -1;
    for (int round = 0; round < rounds; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = round % 16, requester = 16 + round % 16;
        own(env, owner, line, false, WAIT);
        const int offset = size64 ? 8 * (round % 8) : 4 * (round % 16);
        store_word(env, owner, line, offset, size64 ? 0x4000000000000000ull : 0x40000000ull,
                   size64 ? 8 : 4);
        env.agent(owner).snoop_delay_for_line[line] = round % 2 ? 70 : 0;
        env.run(20);
        const size_t before = env.model.atomics.size();
        const auto& request = atomic(env, requester, line,
                                     amo(op, size64, round % 3 == 0, offset,
                                         size64 ? 0x3ff8000000000000ull : 0x3fc00000ull, 0));
        expect_ok(env, request, label);
        check(env, env.model.atomics.size() == before + 1, "no record of the atomic");
        if (env.model.atomics.size() == before + 1) {
            const auto& record = env.model.atomics.back();
            check(env, record.recalled, "%s did not recall the owner", label);
            if (record.home_time > worst) {
                worst = record.home_time;
                auto at = [&](uint64_t cycle) {
                    return cycle ? static_cast<long long>(cycle - record.accept_cycle) : -1ll;
                };
                env.report.info("%s: accepted, recall out at +%lld, answered at +%lld, memory "
                                "read at +%lld to +%lld, response at +%lld, home time %lld",
                                label, at(record.snoop_cycle), at(record.answer_cycle),
                                at(record.read_cycle), at(record.read_done_cycle),
                                at(record.response_cycle),
                                static_cast<long long>(record.home_time));
            }
        }
    }
    return worst;
}

void test_dr13_home_time(Env& env) {
    Lines lines;
    lines.base_set = 1810;
    struct Kind {
        int op;
        bool size64;
        const char* label;
    };
    const std::vector<Kind> kinds = {{AMO_CODE_ADD, true, "integer add"},
                                     {AMO_CODE_SMIN, false, "signed min"},
                                     {AMO_CODE_CAS, true, "compare-and-swap"},
                                     {AMO_CODE_FADD, true, "FP64 add"},
                                     {AMO_CODE_FADD, false, "FP32 add"},
                                     {AMO_CODE_FMAX, true, "FP64 max"}};
    for (const Kind& kind : kinds) {
        const int64_t worst = measure_home_time(env, lines, kind.op, kind.size64, 8, kind.label);
        std::printf("dr13_home_time: %s, at most %lld cycles of home time (target %lld)\n",
                    kind.label, static_cast<long long>(worst),
                    static_cast<long long>(HOME_TIME_TARGET));
        check(env, worst <= HOME_TIME_TARGET, "%s: %lld cycles of home time, the target is %lld",
              kind.label, static_cast<long long>(worst), static_cast<long long>(HOME_TIME_TARGET));
    }
    flush_atomic_lines(env);
}

void test_atomic_home_time(Env& env) {
    Lines lines;
    lines.base_set = 1820;
    int64_t worst = 0;
    for (int op = 0; op < AMO_CODES; ++op)
        for (bool size64 : {false, true})
            worst = std::max(worst, measure_home_time(env, lines, op, size64, 4, amo_op_name(op)));
    std::printf("atomic_home_time: at most %lld cycles of home time over %zu atomics (target "
                "%lld)\n", static_cast<long long>(worst), env.model.atomics.size(),
                static_cast<long long>(HOME_TIME_TARGET));
    check(env, worst <= HOME_TIME_TARGET, "%lld cycles of home time, the target is %lld",
          static_cast<long long>(worst), static_cast<long long>(HOME_TIME_TARGET));
    flush_atomic_lines(env);
}

void test_r6_poisoned_line_not_installed(Env& env) {
    Lines lines;
    lines.base_set = 1830;
    for (int round = 0; round < 4; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = round, requester = 10 + round, reader = 20 + round;
        own(env, owner, line, false, WAIT);
        store_word(env, owner, line, 0, 0x1111, 8);
        store_word(env, owner, line, 48, 0xabcdef, 8);
        env.agent(owner).poison_copy(line, 0);
        const LineData owner_data = env.agent(owner).copy(line)->data;

        // compare-and-swap on the poisoned beat fails, the other beat succeeds
        const bool on_poison = round < 2;
        const auto& request = atomic(env, requester, line,
                                     amo(AMO_CODE_CAS, true, round % 2, on_poison ? 0 : 40, 0x77,
                                         on_poison ? 0x1111 : env.golden.get(line).bytes[40]));
        if (on_poison)
            expect_error(env, request, "compare-and-swap on the poisoned beat");
        else
            expect_ok(env, request, "atomic on the clean beat of a poisoned line");
        check(env, !env.model.line_cached(line), "the poisoned line was installed");

        const auto& read =
            env.agent(reader).request(complete(env, reader, REQ_READ_SHARED, line, {}, WAIT));
        check(env, read.received.poison[0], "beat 0 came back without its poison");
        check(env, !read.received.poison[1], "beat 1 came back poisoned");
        for (int i = 48; i < 56; ++i)
            check(env, read.received.bytes[i] == owner_data.bytes[i],
                  "byte %d is 0x%02x, the owner wrote 0x%02x", i, read.received.bytes[i],
                  owner_data.bytes[i]);
        const LineData memory = env.ddr.read_line(line);
        check(env, memory.poison[0] && !memory.poison[1], "memory poison %d/%d after the atomic",
              memory.poison[0], memory.poison[1]);
    }
    flush_atomic_lines(env);
}

// Producers hand ring entries to consumers. The payload is written through the L2 and
// the control word is swapped last with the ownership bit, after the next entry's
// ownership has been cleared. A consumer that sees ownership must find the payload.
void test_descriptor_handoff(Env& env) {
    constexpr int ENTRIES = 8;
    constexpr int PAYLOAD_LINES = 2;
    constexpr int SEQUENCES = 64;
    constexpr int PRODUCERS = 3;
    answer_delays(env, 0, 30);

    struct Ring {
        std::vector<uint64_t> control;  // two control words per line
        std::vector<std::array<uint64_t, PAYLOAD_LINES>> payload;
        std::vector<bool> consumed, cleared;
        int consumed_count = 0;
        int stale = 0;
    };
    auto ring = std::make_shared<Ring>();
    Lines lines;
    lines.base_set = 1840;
    for (int i = 0; i < ENTRIES / 2; ++i) ring->control.push_back(lines.fresh());
    for (int i = 0; i < ENTRIES; ++i) ring->payload.push_back({lines.fresh(), lines.fresh()});
    ring->consumed.assign(SEQUENCES, false);
    ring->cleared.assign(SEQUENCES + 1, false);
    // the producer of each sequence clears the next entry, so only the first starts clear
    ring->cleared[0] = true;
    auto control_line = [ring](int s) { return ring->control[(s % ENTRIES) / 2]; };
    auto control_offset = [](int s) { return 8 * ((s % ENTRIES) % 2); };
    auto pattern = [](int s, int line, int byte) {
        return static_cast<uint8_t>(s * 131 + line * 7 + byte * 13 + 1);
    };

    for (int s = 0; s < ENTRIES; ++s)
        atomic(env, 0, control_line(s), amo(AMO_CODE_SWAP, true, false, control_offset(s), 0));

    enum Stage { WAIT_FREE, PAYLOAD, PAYLOAD_WAIT, WAIT_NEXT, CLEAR_WAIT, WAIT_TURN, HANDOVER_WAIT,
                 POLL, POLL_WAIT, READ, READ_WAIT, DONE };
    struct Actor {
        int agent;
        int sequence;
        bool producer;
        int stage = WAIT_FREE;
        int handle = -1;
        int index = 0;
        uint64_t resume = 0;
    };
    auto actors = std::make_shared<std::vector<Actor>>();
    const std::vector<int> consumers = {8, 9, 10, 33};
    for (int p = 0; p < PRODUCERS; ++p) actors->push_back({p, p, true});
    for (int c = 0; c < static_cast<int>(consumers.size()); ++c)
        actors->push_back({consumers[c], c, false, POLL});

    env.on_cycle = [&env, ring, actors, control_line, control_offset, pattern, consumers]() {
        for (Actor& actor : *actors) {
            if (actor.stage == DONE || env.now < actor.resume) continue;
            Agent& agent = env.agent(actor.agent);
            const int s = actor.sequence;
            const int entry = s % ENTRIES;
            auto finished = [&] { return agent.done(actor.handle); };
            auto swap = [&](int sequence, uint64_t value) {
                IssueOptions options = amo(AMO_CODE_SWAP, true, env.rng.chance(0.5),
                                           control_offset(sequence), value);
                actor.handle = agent.issue(REQ_ATOMIC, control_line(sequence), options);
            };
            switch (actor.stage) {
                case WAIT_FREE:
                    if (s >= SEQUENCES) {
                        actor.stage = DONE;
                    } else if (s < ENTRIES || ring->consumed[s - ENTRIES]) {
                        actor.stage = PAYLOAD;
                        actor.index = 0;
                    }
                    break;
                case PAYLOAD: {
                    if (actor.index == PAYLOAD_LINES) {
                        actor.stage = WAIT_NEXT;
                        break;
                    }
                    const uint64_t line = ring->payload[entry][actor.index];
                    const Agent::State state = agent.state(line);
                    if (state == Agent::E || state == Agent::M) {
                        std::vector<uint8_t> bytes(LINE_BYTES);
                        for (int i = 0; i < LINE_BYTES; ++i) bytes[i] = pattern(s, actor.index, i);
                        agent.store(line, 0, bytes);
                        ++actor.index;
                    } else if (!agent.busy(line)) {
                        actor.handle = agent.issue(REQ_READ_UNIQUE, line);
                        actor.stage = PAYLOAD_WAIT;
                    }
                    break;
                }
                case PAYLOAD_WAIT:
                    if (finished()) actor.stage = PAYLOAD;
                    break;
                case WAIT_NEXT:
                    if (s + 1 >= SEQUENCES) {
                        actor.stage = WAIT_TURN;
                    } else if (s + 1 < ENTRIES || ring->consumed[s + 1 - ENTRIES]) {
                        if (agent.busy(control_line(s + 1))) break;
                        swap(s + 1, 0);
                        actor.stage = CLEAR_WAIT;
                    }
                    break;
                case CLEAR_WAIT:
                    if (finished()) {
                        ring->cleared[s + 1] = true;
                        actor.stage = WAIT_TURN;
                    }
                    break;
                case WAIT_TURN:
                    if (ring->cleared[s] && !agent.busy(control_line(s))) {
                        swap(s, OWN_BIT | static_cast<uint64_t>(s));
                        actor.stage = HANDOVER_WAIT;
                    }
                    break;
                case HANDOVER_WAIT:
                    if (finished()) {
                        actor.sequence += PRODUCERS;
                        actor.stage = WAIT_FREE;
                    }
                    break;
                case POLL: {
                    if (s >= SEQUENCES) {
                        actor.stage = DONE;
                        break;
                    }
                    const uint64_t line = control_line(s);
                    const Agent::CacheLine* copy = agent.copy(line);
                    if (agent.coherent && copy && copy->state != Agent::I) {
                        // a plain load hits the L2 copy
                        uint64_t word = 0;
                        for (int i = 7; i >= 0; --i)
                            word = (word << 8) | copy->data.bytes[control_offset(s) + i];
                        if (word == (OWN_BIT | static_cast<uint64_t>(s))) {
                            actor.stage = READ;
                            actor.index = 0;
                        } else {
                            actor.resume = env.now + static_cast<uint64_t>(env.rng.range(5, 30));
                        }
                        break;
                    }
                    if (agent.busy(line)) break;
                    if (agent.coherent && env.rng.chance(0.3)) {
                        actor.handle = agent.issue(REQ_READ_SHARED, line);
                    } else {
                        actor.handle = agent.issue(REQ_ATOMIC, line,
                                                   amo(AMO_CODE_OR, true, false, control_offset(s), 0));
                    }
                    actor.stage = POLL_WAIT;
                    break;
                }
                case POLL_WAIT: {
                    if (!finished()) break;
                    const auto& request = agent.request(actor.handle);
                    actor.stage = POLL;
                    if (request.op == REQ_ATOMIC) {
                        if (request.result == (OWN_BIT | static_cast<uint64_t>(s))) {
                            actor.stage = READ;
                            actor.index = 0;
                        } else {
                            actor.resume = env.now + static_cast<uint64_t>(env.rng.range(0, 20));
                        }
                    }
                    break;
                }
                case READ: {
                    if (actor.index == PAYLOAD_LINES) {
                        ring->consumed[s] = true;
                        ++ring->consumed_count;
                        actor.sequence += static_cast<int>(consumers.size());
                        actor.stage = POLL;
                        break;
                    }
                    const uint64_t line = ring->payload[entry][actor.index];
                    const Agent::CacheLine* copy = agent.copy(line);
                    const LineData* data = nullptr;
                    if (agent.coherent && copy && copy->state != Agent::I) {
                        data = &copy->data;
                    } else if (!agent.busy(line)) {
                        actor.handle = agent.issue(agent.coherent ? REQ_READ_SHARED : REQ_READ_NOSNP,
                                                   line);
                        actor.stage = READ_WAIT;
                    }
                    if (!data) break;
                    for (int i = 0; i < LINE_BYTES; ++i) {
                        if (data->bytes[i] != pattern(s, actor.index, i)) {
                            ++ring->stale;
                            env.report.error("consumer %d read stale payload for sequence %d "
                                             "(line 0x%llx byte %d)", actor.agent, s, hex(line), i);
                            break;
                        }
                    }
                    ++actor.index;
                    break;
                }
                case READ_WAIT: {
                    if (!finished()) break;
                    const auto& request = agent.request(actor.handle);
                    for (int i = 0; i < LINE_BYTES; ++i) {
                        if (request.received.bytes[i] != pattern(s, actor.index, i)) {
                            ++ring->stale;
                            env.report.error("consumer %d read stale payload for sequence %d "
                                             "(line 0x%llx byte %d)", actor.agent, s,
                                             hex(request.line), i);
                            break;
                        }
                    }
                    ++actor.index;
                    actor.stage = READ;
                    break;
                }
            }
        }
    };
    env.run_until([ring] { return ring->consumed_count == SEQUENCES; }, 300000,
                  "every ring entry consumed");
    env.on_cycle = nullptr;
    env.report.info("%d entries handed over, %d stale payload reads", ring->consumed_count,
                    ring->stale);
    check(env, ring->stale == 0, "%d stale payload reads", ring->stale);
    print_atomic_stats(env);
    flush_atomic_lines(env);
}

// 32 requesters on one line, each issuing again as soon as its last atomic completed
void hot_line(Env& env, const char* name, int op, double target) {
    Lines lines;
    lines.base_set = 1850;
    const uint64_t line = lines.fresh();
    atomic(env, 0, line, amo(AMO_CODE_SWAP, true, false, 0, 0));
    auto completions = std::make_shared<std::vector<uint64_t>>();
    auto handles = std::make_shared<std::vector<int>>(COHERENT_AGENTS, -1);
    env.on_cycle = [&env, line, op, completions, handles]() {
        for (int agent = 0; agent < COHERENT_AGENTS; ++agent) {
            Agent& requester = env.agent(agent);
            int& handle = (*handles)[agent];
            if (handle >= 0) {
                if (!requester.done(handle)) continue;
                const auto& request = requester.request(handle);
                if (request.status == STATUS_OK) completions->push_back(request.done_cycle);
            }
            uint64_t operand = static_cast<uint64_t>(env.rng.range(1, 100));
            if (op == AMO_CODE_FADD) operand = 0x3ff0000000000000ull + (operand << 44);
            handle = requester.issue(REQ_ATOMIC, line,
                                     amo(op, true, env.rng.chance(0.5), 8 * env.rng.range(0, 1),
                                         operand));
        }
    };
    env.run(600);
    const size_t warm = completions->size();
    const uint64_t start_cycle = env.now;
    env.run_until([&] { return completions->size() >= warm + HOT_COMPLETIONS; }, 40000,
                  "2,000 hot-line completions");
    const uint64_t cycles = env.now - start_cycle;
    env.on_cycle = nullptr;
    const double rate = static_cast<double>(completions->size() - warm) / static_cast<double>(cycles);
    std::printf("%s: %.3f atomics completed per cycle, %zu in %llu cycles after warm-up (target "
                "%.2f)\n", name, rate, completions->size() - warm, hex(cycles), target);
    check(env, rate >= target, "%.3f atomics per cycle on one line, the target is %.2f", rate,
          target);
    print_atomic_stats(env);
    flush_atomic_lines(env);
}

void test_atomic_hot_int(Env& env) { hot_line(env, "atomic_hot_int", AMO_CODE_ADD, HOT_INT_TARGET); }

void test_atomic_hot_fp64(Env& env) {
    hot_line(env, "atomic_hot_fp64", AMO_CODE_FADD, HOT_FP64_TARGET);
}

// random traffic with atomics on the shared lines

struct Mix {
    bool backpressure = false;
    bool errors = false;
    bool hot = false;
};

void random_atomic(Env& env, uint64_t cycles, const Mix& mix) {
    static std::vector<uint64_t> footprint, hot;
    footprint.clear();
    hot.clear();
    const int sets = mix.hot ? 4 : 64, per_set = mix.hot ? 4 : 8;
    for (int s = 0; s < sets; ++s)
        for (int k = 0; k < per_set; ++k)
            footprint.push_back(set_line((1100 + s * 29) % SETS, k));
    for (int k = 0; k < (mix.hot ? 8 : 16); ++k) hot.push_back(footprint[(k * 7919) % footprint.size()]);
    answer_delays(env, 0, mix.hot ? 20 : 10);
    if (mix.backpressure) {
        env.set_backpressure(0.004, 8);
        env.set_axi_stalls(0.3);
        env.ddr.config.jitter = 40;
    }
    if (mix.errors) {
        env.ddr.config.read_error = 0.02;
        env.ddr.config.write_error = 0.02;
        env.check_irq = false;
    }
    if (mix.hot) {
        env.set_axi_stalls(0.2);
        env.ddr.config.jitter = 60;
    }
    for (int index = 0; index < AGENTS; ++index) {
        Traffic& traffic = env.agent(index).traffic;
        const bool coherent = index < COHERENT_AGENTS;
        traffic.enabled = true;
        traffic.lines = &footprint;
        traffic.hot = &hot;
        traffic.atomic_lines = &hot;
        traffic.hot_share = mix.hot ? 0.7 : 0.2;
        traffic.rate = mix.hot ? 0.05 : coherent ? 0.1 : 0.05;
        traffic.max_outstanding = 4;
        traffic.capacity = 24;
        traffic.atomic_share = 0.25;
        traffic.bad_atomic_share = 0.02;
    }
    env.run(cycles);
    print_atomic_stats(env);
    flush_atomic_lines(env);
}

}  // namespace

void add_atomic_tests(std::vector<TestCase>& list) {
    const std::vector<TestCase> directed = {
        {"atomic_int_ops", 1, 200000, test_atomic_int_ops},
        {"atomic_fp_ops", 1, 200000, test_atomic_fp_ops, true},
        {"atomic_bad_requests", 1, 40000, test_atomic_bad_requests},
        {"atomic_meets_writeback", 1, 40000, test_atomic_meets_writeback},
        {"atomic_cas_poisoned", 1, 40000, test_atomic_cas_poisoned},
        {"atomic_partial_recall", 1, 40000, test_atomic_partial_recall, true},
        {"atomic_cache_flush_read", 1, 60000, test_atomic_cache_flush_read},
        {"atomic_cache_eviction", 1, 200000, test_atomic_cache_eviction, true},
        {"atomic_shared_line", 1, 40000, test_atomic_shared_line, true},
        {"dr01_posted_after_acks", 1, 40000, test_dr01_posted_after_acks},
        {"dr02_read_behind_install", 1, 60000, test_dr02_read_behind_install},
        {"dr12_hot_line_chain", 1, 40000, test_dr12_hot_line_chain},
        {"alc_flush_behind_queued_ops", 1, 60000, test_alc_flush_behind_queued_ops},
        {"alc_queue_beside_head_atomic", 1, 60000, test_alc_queue_beside_head_atomic},
        {"dr13_home_time", 1, 60000, test_dr13_home_time, true},
        {"r6_poisoned_line_not_installed", 1, 40000, test_r6_poisoned_line_not_installed},
        {"atomic_descriptor_handoff", 1, 400000, test_descriptor_handoff},
        {"atomic_hot_int", 1, 100000, test_atomic_hot_int},
        {"atomic_hot_fp64", 1, 100000, test_atomic_hot_fp64, true},
        {"atomic_home_time", 1, 100000, test_atomic_home_time, true},
    };
    list.insert(list.end(), directed.begin(), directed.end());
    for (uint64_t seed : {1, 2})
        list.push_back({"random_mix_atomic." + std::to_string(seed), seed, 400000,
                        [](Env& env) { random_atomic(env, 60000, {}); }, true});
    for (uint64_t seed : {1, 2})
        list.push_back({"random_backpressure_atomic." + std::to_string(seed), seed, 500000,
                        [](Env& env) { random_atomic(env, 60000, {true, false, false}); }, true});
    list.push_back({"random_errors_atomic.1", 1, 500000,
                    [](Env& env) { random_atomic(env, 50000, {true, true, false}); }, true});
    for (uint64_t seed : {1, 2})
        list.push_back({"random_hot_atomic." + std::to_string(seed), seed, 400000,
                        [](Env& env) { random_atomic(env, 50000, {false, false, true}); }, true});
}

}  // namespace lhn
