// Line reductions at the top level: the outcome rows, the operations and the meetings
#include <cstdio>
#include <functional>
#include <vector>

#include "amo_ref.h"
#include "env.h"
#include "test_steps.h"
#include "tests.h"

namespace lhn {

namespace {

using steps::amo;
using steps::check;
using steps::complete;
using steps::element_mask;
using steps::expect_reduce;
using steps::expect_registers;
using steps::expect_sync;
using steps::flush_atomic_lines;
using steps::hex;
using steps::operand_of;
using steps::own;
using steps::read_line;
using steps::reduce;
using steps::reg_write;
using steps::release_agent;
using steps::share;
using steps::start;
using steps::sync_op;
using steps::wait_done;

constexpr uint64_t WAIT = 8000;
constexpr uint32_t TIMEOUT = 100;
constexpr int LAST_ATTEMPT = 3;
constexpr int READER = 33;

const int INTEGER_OPS[] = {AMO_CODE_ADD,  AMO_CODE_AND,  AMO_CODE_OR,   AMO_CODE_XOR,
                           AMO_CODE_SMIN, AMO_CODE_SMAX, AMO_CODE_UMIN, AMO_CODE_UMAX};
const int FP_OPS[] = {AMO_CODE_FADD, AMO_CODE_FMIN, AMO_CODE_FMAX};

struct Lines {
    int next = 0;
    int base_set;
    explicit Lines(int base) : base_set(base) {}
    uint64_t fresh() {
        const int n = next++;
        return steps::line_in_set((base_set + n * 13) % SETS, 5 + n / SETS);
    }
};

const Agent::Request& reduce_now(Env& env, int agent, uint64_t line,
                                 const IssueOptions& options) {
    return env.agent(agent).request(complete(env, agent, REQ_REDUCE, line, options, WAIT));
}

bool same_bytes(const LineData& a, const LineData& b) { return a.bytes == b.bytes; }

// the line read back with a plain load, against the test's own expectation
void expect_line(Env& env, uint64_t line, const LineData& expected, const char* what) {
    const LineData seen = read_line(env, line, READER, WAIT);
    check(env, same_bytes(seen, expected), "%s: line 0x%llx reads %s, expected %s", what,
          hex(line), hex_line(seen).c_str(), hex_line(expected).c_str());
    check(env, !seen.poison[0] && !seen.poison[1], "%s: line 0x%llx reads back poisoned", what,
          hex(line));
}

// a line whose elements the test knows, owned clean by `agent` and then stored
void fill_line(Env& env, int agent, uint64_t line, bool size64,
               const std::vector<uint64_t>& elements) {
    own(env, agent, line, false, WAIT);
    const int size = size64 ? 8 : 4;
    for (size_t i = 0; i < elements.size(); ++i) {
        std::vector<uint8_t> bytes(static_cast<size_t>(size));
        for (int b = 0; b < size; ++b) bytes[b] = static_cast<uint8_t>(elements[i] >> (8 * b));
        env.agent(agent).store(line, static_cast<int>(i) * size, bytes);
    }
}

LineData random_operand(Env& env, bool size64, int op) {
    static const uint64_t edges64[] = {0, 1, ~0ull, 0x7fffffffffffffffull, 0x8000000000000000ull,
                                       0x3ff0000000000000ull, 0xbff0000000000000ull,
                                       0x7ff0000000000000ull};
    static const uint64_t edges32[] = {0, 1, 0xffffffffull, 0x7fffffffull, 0x80000000ull,
                                       0x3f800000ull, 0xbf800000ull, 0x7f800000ull};
    LineData operand;
    for (int element = 0; element < reduce_elements(size64); ++element) {
        uint64_t value = env.rng.next();
        if (env.rng.chance(0.3)) value = size64 ? edges64[env.rng.range(0, 7)] : edges32[env.rng.range(0, 7)];
        // FP adds of small magnitudes keep most results finite
        if (op == AMO_CODE_FADD && env.rng.chance(0.5))
            value = size64 ? 0x3ff0000000000000ull + (value & 0xfffffffffffffull)
                           : 0x3f800000ull + (value & 0x7fffffull);
        write_element(operand, size64, element, value);
    }
    return operand;
}

// The quarantine of `silent`: it shares a line with agent 6 and never answers the
// invalidation of agent 7's ReadUnique.
void quarantine_agent(Env& env, Lines& lines, int silent) {
    const uint64_t trigger = lines.fresh();
    share(env, {silent, 6}, trigger, WAIT);
    env.agent(silent).faults.lose_snoops(trigger, 0, LAST_ATTEMPT);
    complete(env, 7, REQ_READ_UNIQUE, trigger, {}, WAIT);
    env.run(200);
    check(env, env.agent(silent).quarantined, "agent %d never lost its last attempt", silent);
}

void ras_setup(Env& env) {
    env.check_irq = false;
    reg_write(env, REG_SNOOP_TIMEOUT, TIMEOUT);
}

// every code and size, first as the head reduction that brings the line in and then in
// the line cache

void ops_of_size(Env& env, Lines& lines, bool size64, const int* ops, size_t count) {
    for (size_t i = 0; i < count; ++i) {
        const int op = ops[i];
        const uint64_t line = lines.fresh();
        LineData expected = env.model.expected_line(line);
        for (int round = 0; round < 2; ++round) {
            const LineData operand = random_operand(env, size64, op);
            expected = reduce_line(op, size64, expected, operand, full_mask());
            char what[80];
            std::snprintf(what, sizeof what, "%s%d reduction %d", amo_op_name(op),
                          size64 ? 64 : 32, round);
            expect_reduce(env, reduce_now(env, 1 + round, line, reduce(op, size64, operand)),
                          STATUS_OK, true, what);
        }
        char what[80];
        std::snprintf(what, sizeof what, "two %s%d reductions", amo_op_name(op), size64 ? 64 : 32);
        expect_line(env, line, expected, what);
    }
}

void test_reduce_integer_ops(Env& env) {
    Lines lines(100);
    for (bool size64 : {true, false})
        ops_of_size(env, lines, size64, INTEGER_OPS, sizeof INTEGER_OPS / sizeof INTEGER_OPS[0]);
    check(env, env.regs.counter(CNT_REDUCE) == 32, "REDUCE_COUNT model at %u",
          env.regs.counter(CNT_REDUCE));
    expect_registers(env, "after the integer reductions");
    flush_atomic_lines(env);
}

void test_reduce_fp_ops(Env& env) {
    Lines lines(140);
    for (bool size64 : {true, false}) ops_of_size(env, lines, size64, FP_OPS, 3);
    expect_registers(env, "after the FP reductions");
    flush_atomic_lines(env);
}

// FP corners element by element: signed zeros, infinities, NaNs of both kinds,
// subnormals, overflow and exact cancellation
void test_reduce_fp_corners(Env& env) {
    Lines lines(180);
    const std::vector<std::pair<uint64_t, uint64_t>> corners64 = {
        {0x0000000000000000ull, 0x8000000000000000ull},  // +0 + -0
        {0x8000000000000000ull, 0x8000000000000000ull},  // -0 + -0
        {0x7ff0000000000000ull, 0xfff0000000000000ull},  // inf + -inf
        {0x7ff4000000000000ull, 0x3ff0000000000000ull},  // signaling NaN
        {0x3ff0000000000000ull, 0x7ff8000000000001ull},  // quiet NaN with payload
        {0x7fefffffffffffffull, 0x7fefffffffffffffull},  // overflow
        {0x0000000000000001ull, 0x800fffffffffffffull},  // subnormals
        {0x4000000000000000ull, 0xc000000000000000ull},  // exact cancellation
    };
    const std::vector<std::pair<uint64_t, uint64_t>> corners32 = {
        {0x00000000u, 0x80000000u}, {0x80000000u, 0x80000000u}, {0x7f800000u, 0xff800000u},
        {0x7fa00000u, 0x3f800000u}, {0x3f800000u, 0x7fc00001u}, {0x7f7fffffu, 0x7f7fffffu},
        {0x00000001u, 0x807fffffu}, {0x40000000u, 0xc0000000u}, {0xff800000u, 0x00000000u},
        {0x80000000u, 0x00000000u}, {0x7fc00000u, 0xffc00000u}, {0x00800000u, 0x80000001u},
        {0x3f800001u, 0x33800000u}, {0xbf800000u, 0x7f800000u}, {0x00000000u, 0x00000000u},
        {0x7f800000u, 0x7f800000u},
    };
    for (bool size64 : {true, false}) {
        const auto& corners = size64 ? corners64 : corners32;
        for (int op : FP_OPS) {
            for (bool swapped : {false, true}) {
                std::vector<uint64_t> old_elements, operand_elements;
                for (auto [a, b] : corners) {
                    old_elements.push_back(swapped ? b : a);
                    operand_elements.push_back(swapped ? a : b);
                }
                const uint64_t line = lines.fresh();
                fill_line(env, 3, line, size64, old_elements);
                const LineData before = env.model.expected_line(line);
                const LineData operand = operand_of(size64, operand_elements);
                const LineData expected = reduce_line(op, size64, before, operand, full_mask());
                char what[80];
                std::snprintf(what, sizeof what, "%s%d corners%s", amo_op_name(op),
                              size64 ? 64 : 32, swapped ? " swapped" : "");
                expect_reduce(env, reduce_now(env, 4, line, reduce(op, size64, operand)),
                              STATUS_OK, true, what);
                expect_line(env, line, expected, what);
            }
        }
    }
    expect_registers(env, "after the FP corners");
    flush_atomic_lines(env);
}

// a head reduction from every directory state: I, S with and without the requester, and
// O by another agent (dirty or clean) or by the requester
void test_reduce_head_states(Env& env) {
    Lines lines(220);
    struct Case {
        const char* name;
        std::vector<int> sharers;
        int owner;
        bool dirty;
    };
    const int requester = 8;
    const std::vector<Case> cases = {
        {"I", {}, -1, false},
        {"S without R", {2, 3}, -1, false},
        {"S with R", {requester, 3}, -1, false},
        {"O dirty", {}, 4, true},
        {"O clean", {}, 4, false},
        {"O by R dirty", {}, requester, true},
    };
    for (const Case& c : cases) {
        const uint64_t line = lines.fresh();
        if (!c.sharers.empty()) share(env, c.sharers, line, WAIT);
        if (c.owner >= 0) own(env, c.owner, line, c.dirty, WAIT);
        const LineData operand = random_operand(env, true, AMO_CODE_ADD);
        const LineData expected =
            reduce_line(AMO_CODE_ADD, true, env.model.expected_line(line), operand, full_mask());
        expect_reduce(env, reduce_now(env, requester, line, reduce(AMO_CODE_ADD, true, operand)),
                      STATUS_OK, true, c.name);
        for (int agent = 0; agent < COHERENT_AGENTS; ++agent)
            check(env, env.agent(agent).state(line) == Agent::I, "%s: agent %d still holds the "
                  "line after the reduction", c.name, agent);
        expect_line(env, line, expected, c.name);
    }
    expect_registers(env, "after the head reductions");
    flush_atomic_lines(env);
}

// elements left out by the mask keep their value, and a zero mask changes nothing
void test_reduce_masked_elements(Env& env) {
    Lines lines(260);
    for (bool size64 : {true, false}) {
        const uint64_t line = lines.fresh();
        LineData expected = env.model.expected_line(line);
        const std::vector<LineMask> masks = {
            element_mask(size64, {0}),
            element_mask(size64, {1, 3}),
            element_mask(size64, size64 ? std::initializer_list<int>{4, 7}
                                        : std::initializer_list<int>{7, 8, 15}),
            LineMask{0, 0},
            LineMask{0, 0xffffffffu},
        };
        int index = 0;
        for (const LineMask& mask : masks) {
            const LineData operand = random_operand(env, size64, AMO_CODE_XOR);
            expected = reduce_line(AMO_CODE_XOR, size64, expected, operand, mask);
            char what[80];
            std::snprintf(what, sizeof what, "xor%d under mask %d (%08x/%08x)", size64 ? 64 : 32,
                          index++, mask[0], mask[1]);
            expect_reduce(env, reduce_now(env, 2, line, reduce(AMO_CODE_XOR, size64, operand, mask)),
                          STATUS_OK, true, what);
        }
        expect_line(env, line, expected, size64 ? "masked 64-bit reductions"
                                                : "masked 32-bit reductions");
    }
    // a zero mask on a line that no reduction has brought in yet
    const uint64_t line = lines.fresh();
    const LineData before = env.model.expected_line(line);
    expect_reduce(env, reduce_now(env, 3, line, reduce(AMO_CODE_ADD, true,
                                                       random_operand(env, true, AMO_CODE_ADD),
                                                       LineMask{0, 0})),
                  STATUS_OK, true, "head reduction with a zero mask");
    expect_line(env, line, before, "head reduction with a zero mask");
    expect_registers(env, "after the masked reductions");
    flush_atomic_lines(env);
}

// outcome rows

// swap, compare-and-swap, the reserved codes, posted clear and misaligned addresses
void test_reduce_malformed(Env& env) {
    Lines lines(300);
    env.check_irq = false;
    struct Case {
        const char* name;
        int op;
        bool posted;
        int offset;
    };
    const std::vector<Case> cases = {
        {"swap", AMO_CODE_SWAP, true, 0},   {"cas", AMO_CODE_CAS, true, 0},
        {"code 13", 13, true, 0},           {"code 14", 14, true, 0},
        {"code 15", 15, true, 0},           {"posted clear", AMO_CODE_ADD, false, 0},
        {"offset 8", AMO_CODE_ADD, true, 8}, {"offset 33", AMO_CODE_OR, true, 33},
    };
    // once on a line that is not cached, then on one in the line cache
    const uint64_t cold = lines.fresh(), cached = lines.fresh();
    for (uint64_t line : {cold, cached}) {
        if (line == cached)
            expect_reduce(env, reduce_now(env, 1, cached, reduce(AMO_CODE_ADD, true,
                                                                 operand_of(true, {1, 2, 3}))),
                          STATUS_OK, true, "reduction that brings the line in");
        const LineData before = env.model.expected_line(line);
        for (const Case& c : cases) {
            IssueOptions options = reduce(c.op, true, operand_of(true, {5, 6, 7, 8}));
            options.posted = c.posted;
            options.offset = c.offset;
            expect_reduce(env, reduce_now(env, 2, line, options), STATUS_ERROR, false, c.name);
        }
        expect_line(env, line, before, "malformed reductions");
        if (line == cold) expect_registers(env, "after the malformed reductions");
    }

    // a malformed reduction behind one that still waits for its operand
    const uint64_t line = lines.fresh();
    IssueOptions slow = reduce(AMO_CODE_ADD, true, operand_of(true, {9}));
    slow.operand_delay = 300;
    const int ahead = start(env, 3, REQ_REDUCE, line, slow);
    env.run_until([&] { return env.agent(3).request(ahead).dbids == 1; }, WAIT, "the DBID");
    IssueOptions bad = reduce(AMO_CODE_SWAP, true, operand_of(true, {1}));
    const int behind = start(env, 4, REQ_REDUCE, line, bad);
    wait_done(env, 4, behind, WAIT);
    expect_reduce(env, env.agent(4).request(behind), STATUS_ERROR, false, "malformed behind");
    wait_done(env, 3, ahead, WAIT);
    expect_reduce(env, env.agent(3).request(ahead), STATUS_OK, true, "reduction ahead");
    expect_registers(env, "after the malformed reductions on a cached line");
    flush_atomic_lines(env);
}

// an element with some but not all of its bytes selected, for both sizes
void test_reduce_partial_mask(Env& env) {
    Lines lines(340);
    env.check_irq = false;
    struct Case {
        const char* name;
        bool size64;
        LineMask mask;
    };
    LineMask half64 = element_mask(true, {0, 1});
    half64[1] = 0x0000000fu;  // element 4 keeps four of its eight bytes
    LineMask one32 = element_mask(false, {2});
    one32[1] |= 1u << 4;  // one byte of element 9
    LineMask upper64 = element_mask(true, {7});
    upper64[1] &= ~(1u << 31);  // element 7 without its top byte
    const std::vector<Case> cases = {
        {"64-bit element half masked", true, half64},
        {"32-bit element with one byte", false, one32},
        {"64-bit element without its top byte", true, upper64},
    };
    const LineData operand = operand_of(false, {1, 2, 3, 4, 5, 6, 7, 8, 9, 10});
    for (const Case& c : cases) {
        const uint64_t line = lines.fresh();
        // once as the head reduction, once in the line cache
        for (bool cached : {false, true}) {
            if (cached)
                expect_reduce(env, reduce_now(env, 4, line, reduce(AMO_CODE_OR, true,
                                                                   operand_of(true, {1}))),
                              STATUS_OK, true, "reduction that brings the line in");
            const LineData before = env.model.expected_line(line);
            expect_reduce(env, reduce_now(env, 5, line, reduce(AMO_CODE_ADD, c.size64, operand,
                                                               c.mask)),
                          STATUS_ERROR, true, c.name);
            expect_line(env, line, before, c.name);
        }
        expect_registers(env, c.name);
    }
    flush_atomic_lines(env);
}

// a poisoned operand beat, each beat, by the poison bit and by a payload parity error
void test_reduce_operand_poison(Env& env) {
    Lines lines(380);
    env.check_irq = false;
    for (int beat = 0; beat < BEATS; ++beat) {
        for (bool parity : {false, true}) {
            const uint64_t line = lines.fresh();
            expect_reduce(env, reduce_now(env, 6, line, reduce(AMO_CODE_OR, true,
                                                               operand_of(true, {1}))),
                          STATUS_OK, true, "reduction that brings the line in");
            const LineData before = env.model.expected_line(line);
            IssueOptions options = reduce(AMO_CODE_ADD, beat == 0, operand_of(beat == 0, {3, 4}));
            if (parity)
                options.write_bad_payload[beat] = true;
            else
                options.operand_line.poison[beat] = true;
            char what[80];
            std::snprintf(what, sizeof what, "operand beat %d poisoned%s", beat,
                          parity ? " by a payload parity error" : "");
            expect_reduce(env, reduce_now(env, 7, line, options), STATUS_ERROR, true, what);
            expect_line(env, line, before, what);
            expect_registers(env, what);
        }
    }
    flush_atomic_lines(env);
}

// a head reduction whose memory read fails finds its merged line poisoned before the
// install, so it gets no DBID
void test_reduce_memory_error(Env& env) {
    Lines lines(420);
    env.check_irq = false;
    for (int beats : {1, 2, 3}) {
        const uint64_t line = lines.fresh();
        env.ddr.force_read_error(line, 2, beats);
        expect_reduce(env, reduce_now(env, 9, line, reduce(AMO_CODE_ADD, true,
                                                           operand_of(true, {1, 1, 1}))),
                      STATUS_POISON, false, "head reduction on a failed read");
        const LineData seen = read_line(env, line, READER, WAIT);
        check(env, seen.poison[0] && seen.poison[1], "line 0x%llx read back without poison "
              "after the failed read of a reduction", hex(line));
        expect_registers(env, "after a reduction on a failed read");
    }

    // a dirty owner whose recall covers beat 0 in full leaves only beat 1 poisoned
    const uint64_t line = lines.fresh();
    own(env, 10, line, false, WAIT);
    env.agent(10).store(line, 0, std::vector<uint8_t>(BEAT_BYTES, 0x5a));
    env.ddr.force_read_error(line, 2, 3);
    expect_reduce(env, reduce_now(env, 9, line, reduce(AMO_CODE_ADD, true, operand_of(true, {1}))),
                  STATUS_POISON, false, "head reduction on a partial recall and a failed read");
    const LineData seen = read_line(env, line, READER, WAIT);
    check(env, !seen.poison[0] && seen.poison[1], "partial recall over a failed read reads "
          "back with poison %d/%d, expected beat 1 alone", seen.poison[0], seen.poison[1]);
    expect_registers(env, "after a reduction on a partial recall and a failed read");
    flush_atomic_lines(env);
}

// the home line of a quarantined owner is lost: a reduction on it gets status poisoned
// without a DBID and writes the line with poison
void test_reduce_lost_line(Env& env) {
    ras_setup(env);
    Lines lines(460);
    const int silent = 5;
    const uint64_t dirty = lines.fresh(), clean = lines.fresh();
    own(env, silent, dirty, true, WAIT);
    own(env, silent, clean, false, WAIT);
    quarantine_agent(env, lines, silent);
    expect_registers(env, "after the quarantine");
    env.regs.set_dont_care(REG_RECOVERY_LOG, 0x007f0000u);
    for (uint64_t line : {dirty, clean}) {
        expect_reduce(env, reduce_now(env, 9, line, reduce(AMO_CODE_ADD, true,
                                                           operand_of(true, {1}))),
                      STATUS_POISON, false, "reduction on a lost line");
        const LineData seen = read_line(env, line, READER, WAIT);
        check(env, seen.poison[0] && seen.poison[1], "lost line 0x%llx read back without poison",
              hex(line));
    }
    expect_registers(env, "after the reductions on lost lines");
    release_agent(env, silent);
    flush_atomic_lines(env);
}

// the recall of a head reduction is lost with its owner
void test_reduce_recall_lost(Env& env) {
    ras_setup(env);
    Lines lines(480);
    const int silent = 12;
    const uint64_t line = lines.fresh();
    own(env, silent, line, true, WAIT);
    env.agent(silent).faults.lose_snoops(line, 0, LAST_ATTEMPT);
    expect_reduce(env, reduce_now(env, 13, line, reduce(AMO_CODE_ADD, true, operand_of(true, {1}))),
                  STATUS_POISON, false, "reduction whose recall was lost");
    const LineData seen = read_line(env, line, READER, WAIT);
    check(env, seen.poison[0] && seen.poison[1], "line of a lost recall read back without "
          "poison");
    env.run(200);
    env.regs.set_dont_care(REG_REQ_ERR_LOG, 0x00ff0000u);
    expect_registers(env, "after the lost recall");
    release_agent(env, silent);
    flush_atomic_lines(env);
}

// the requester is quarantined while its operand is awaited
void test_reduce_quarantine_operand(Env& env) {
    ras_setup(env);
    Lines lines(500);
    const int silent = 14;
    const uint64_t line = lines.fresh();
    expect_reduce(env, reduce_now(env, 1, line, reduce(AMO_CODE_ADD, true, operand_of(true, {2}))),
                  STATUS_OK, true, "reduction that brings the line in");
    const LineData before = env.model.expected_line(line);
    IssueOptions options = reduce(AMO_CODE_ADD, true, operand_of(true, {5, 5}));
    options.operand_beats = 0;
    const int handle = start(env, silent, REQ_REDUCE, line, options);
    env.run_until([&] { return env.agent(silent).request(handle).dbids == 1; }, WAIT, "the DBID");

    // a reduction of another agent waits behind it in line order
    const LineData operand = operand_of(true, {1, 2, 3});
    const int behind = start(env, 2, REQ_REDUCE, line, reduce(AMO_CODE_ADD, true, operand));
    quarantine_agent(env, lines, silent);
    wait_done(env, silent, handle, WAIT);
    expect_reduce(env, env.agent(silent).request(handle), STATUS_ERROR, true,
                  "reduction of a quarantined requester");
    wait_done(env, 2, behind, WAIT);
    expect_reduce(env, env.agent(2).request(behind), STATUS_OK, true, "reduction behind it");
    expect_line(env, line, reduce_line(AMO_CODE_ADD, true, before, operand, full_mask()),
                "after a quarantined reduction and the one behind it");
    env.regs.set_dont_care(REG_REQ_ERR_LOG, 0x00ff0000u);
    expect_registers(env, "after the quarantine of a reduction's requester");
    release_agent(env, silent);
    flush_atomic_lines(env);
}

// a quarantined agent's reduction is answered at once, with no DBID
void test_reduce_quarantined_requester(Env& env) {
    ras_setup(env);
    Lines lines(520);
    const int silent = 15;
    quarantine_agent(env, lines, silent);
    const uint64_t line = lines.fresh();
    const LineData before = env.model.expected_line(line);
    expect_reduce(env, reduce_now(env, silent, line, reduce(AMO_CODE_ADD, true,
                                                            operand_of(true, {1}))),
                  STATUS_ERROR, false, "reduction of a quarantined agent");
    expect_line(env, line, before, "reduction of a quarantined agent");
    env.regs.set_dont_care(REG_REQ_ERR_LOG, 0x00ff0000u);
    expect_registers(env, "after a reduction of a quarantined agent");
    release_agent(env, silent);
    flush_atomic_lines(env);
}

// the watchdog ends an operand that never comes, that comes in part, and that comes too
// late
void test_reduce_watchdog_operand(Env& env) {
    env.check_irq = false;
    const uint32_t period = 1500;
    reg_write(env, REG_WATCHDOG, period);
    Lines lines(540);
    const uint64_t line = lines.fresh();
    expect_reduce(env, reduce_now(env, 1, line, reduce(AMO_CODE_ADD, false,
                                                       operand_of(false, {7}))),
                  STATUS_OK, true, "reduction that brings the line in");

    struct Case {
        const char* name;
        int beats;
        uint64_t delay;
    };
    const std::vector<Case> cases = {
        {"operand never sent", 0, 0},
        {"beat 1 never sent", 1, 0},
        {"operand sent after the watchdog", BEATS, 2 * period + 600},
    };
    int agent = 16;
    for (const Case& c : cases) {
        const LineData before = env.model.expected_line(line);
        IssueOptions options = reduce(AMO_CODE_ADD, false, operand_of(false, {1, 2}));
        options.operand_beats = c.beats;
        options.operand_delay = c.delay;
        const int handle = start(env, agent, REQ_REDUCE, line, options);
        wait_done(env, agent, handle, 3 * period);
        const auto& request = env.agent(agent).request(handle);
        expect_reduce(env, request, STATUS_ERROR, true, c.name);
        check(env, request.done_cycle >= request.dbid_cycle + period - 64 &&
                       request.done_cycle <= request.dbid_cycle + 2 * period + 16 + 64,
              "%s: Comp %llu cycles after the DBID, outside the watchdog bound of %u to %u",
              c.name, hex(request.done_cycle - request.dbid_cycle), period, 2 * period + 16);
        env.run(c.delay + 200);
        expect_line(env, line, before, c.name);
        expect_registers(env, c.name);
        ++agent;
    }
    flush_atomic_lines(env);
}

// meetings on one line

// A chain of requests on one line, started in consecutive cycles from different agents:
// reductions, a plain read, a scalar atomic and a sync request. The model places each one
// in line order and checks every answer and the data.
void test_reduce_meets_requests(Env& env) {
    Lines lines(580);
    const uint64_t line = lines.fresh();
    fill_line(env, 20, line, true, {5, 0, 100, 0});
    struct Step {
        int agent;
        int op;
        IssueOptions options;
    };
    IssueOptions scalar = amo(AMO_CODE_ADD, true, false, 0, 1);
    // word 3 is a lock word, which the reductions leave alone
    IssueOptions slow = reduce(AMO_CODE_ADD, true, operand_of(true, {1, 1, 1, 1, 1, 1, 1, 1}),
                               element_mask(true, {0, 1, 2, 4, 5, 6, 7}));
    slow.operand_delay = 40;
    const std::vector<Step> chain = {
        {1, REQ_REDUCE, reduce(AMO_CODE_ADD, true, operand_of(true, {1, 1, 1, 0}))},
        {2, REQ_ATOMIC, scalar},
        {3, REQ_REDUCE, slow},
        {4, REQ_ATOMIC, amo(AMO_CODE_FADD, true, true, 8, 0x3ff0000000000000ull)},
        {5, REQ_REDUCE, reduce(AMO_CODE_UMAX, true, operand_of(true, {0, 0, 50, 0}))},
        {6, REQ_READ_SHARED, {}},
        {7, REQ_REDUCE, reduce(AMO_CODE_ADD, true, operand_of(true, {0, 0, 0, 0, 3}))},
        {32, REQ_WRITE_NOSNP, steps::partial_write(env, 0x000000ffu, 0)},
        {8, REQ_REDUCE, reduce(AMO_CODE_XOR, false, operand_of(false, {0xff, 0xff}))},
        {9, REQ_SYNC, sync_op(SYNC_LOCK_ACQUIRE, 24)},
        {10, REQ_REDUCE, reduce(AMO_CODE_OR, true, operand_of(true, {0, 0, 0, 0, 0x100}))},
        {11, REQ_ATOMIC, amo(AMO_CODE_SMIN, true, false, 16, 3)},
    };
    std::vector<std::pair<int, int>> handles;
    for (size_t i = 0; i < chain.size(); ++i) {
        IssueOptions options = chain[i].options;
        options.not_before = env.now + i;
        handles.push_back({chain[i].agent, start(env, chain[i].agent, chain[i].op, line, options)});
    }
    for (auto [agent, handle] : handles) wait_done(env, agent, handle, WAIT);
    for (auto [agent, handle] : handles) {
        const auto& request = env.agent(agent).request(handle);
        check(env, request.status == STATUS_OK, "%s of agent %d in the chain: status %d",
              req_op_name(request.op), agent, request.status);
        if (request.op == REQ_REDUCE)
            expect_reduce(env, request, STATUS_OK, true, "reduction in the chain");
    }
    // the lock word went to agent 9, which the read-back must show
    complete(env, 9, REQ_SYNC, line, sync_op(SYNC_LOCK_RELEASE, 24), WAIT);
    const LineData seen = read_line(env, line, READER, WAIT);
    check(env, same_bytes(seen, env.model.expected_line(line)), "chain: line reads %s",
          hex_line(seen).c_str());
    expect_registers(env, "after the chain");
    flush_atomic_lines(env);
}

// a reduction and a writeback of the owner cross: either order is line order, and the
// writeback is stale when the reduction's recall took the data first
void test_reduce_meets_writeback(Env& env) {
    Lines lines(620);
    for (int gap = 0; gap < 6; ++gap) {
        const uint64_t line = lines.fresh();
        own(env, 12, line, true, WAIT);
        const LineData operand = operand_of(true, {1, 2, 3, 4, 5, 6, 7, 8});
        IssueOptions delayed = reduce(AMO_CODE_ADD, true, operand);
        delayed.not_before = env.now + static_cast<uint64_t>(gap);
        const int reduction = start(env, 13, REQ_REDUCE, line, delayed);
        const int writeback = start(env, 12, REQ_WRITEBACK_FULL, line);
        const LineData expected =
            reduce_line(AMO_CODE_ADD, true, env.model.expected_line(line), operand, full_mask());
        wait_done(env, 13, reduction, WAIT);
        wait_done(env, 12, writeback, WAIT);
        expect_reduce(env, env.agent(13).request(reduction), STATUS_OK, true,
                      "reduction crossing a writeback");
        expect_line(env, line, expected, "reduction crossing a writeback");
    }
    expect_registers(env, "after the writebacks");
    flush_atomic_lines(env);
}

// reductions on a sync word act as plain stores: a lock word cleared under its holder,
// and a barrier word whose count a reduction moves
void test_reduce_sync_word(Env& env) {
    Lines lines(660);
    const uint64_t line = lines.fresh();
    fill_line(env, 20, line, true, {0, 0});

    expect_sync(env, env.agent(1).request(complete(env, 1, REQ_SYNC, line,
                                                   sync_op(SYNC_LOCK_ACQUIRE, 0), WAIT)),
                STATUS_OK, true, 0, "LockAcquire of a free lock");
    const int waiter = start(env, 2, REQ_SYNC, line, sync_op(SYNC_LOCK_ACQUIRE, 0));
    env.run(200);
    check(env, !env.agent(2).done(waiter), "the second LockAcquire did not park");

    // the reduction frees the lock word, and the waiter stays parked
    expect_reduce(env, reduce_now(env, 3, line, reduce(AMO_CODE_AND, true, operand_of(true, {0}),
                                                       element_mask(true, {0}))),
                  STATUS_OK, true, "reduction that clears a held lock word");
    env.run(100);
    check(env, !env.agent(2).done(waiter), "the waiter was woken by a reduction");
    // the next LockAcquire hands the lock to the head waiter and parks behind it
    const int next = start(env, 4, REQ_SYNC, line, sync_op(SYNC_LOCK_ACQUIRE, 0));
    wait_done(env, 2, waiter, WAIT);
    expect_sync(env, env.agent(2).request(waiter), STATUS_OK, true, 1 + 1, "handover after the "
                "reduction");
    complete(env, 2, REQ_SYNC, line, sync_op(SYNC_LOCK_RELEASE, 0), WAIT);
    wait_done(env, 4, next, WAIT);

    // a barrier of three: one arrival parks, a reduction adds one to the count, and the
    // next arrival completes the barrier
    const int arrival = start(env, 5, REQ_SYNC, line, sync_op(SYNC_BARRIER_ARRIVE, 8, 3));
    env.run(200);
    check(env, !env.agent(5).done(arrival), "the first arrival did not park");
    expect_reduce(env, reduce_now(env, 6, line, reduce(AMO_CODE_ADD, true, operand_of(true, {0, 1}),
                                                       element_mask(true, {1}))),
                  STATUS_OK, true, "reduction on a barrier word");
    complete(env, 7, REQ_SYNC, line, sync_op(SYNC_BARRIER_ARRIVE, 8, 3), WAIT);
    wait_done(env, 5, arrival, WAIT);
    expect_sync(env, env.agent(5).request(arrival), STATUS_OK, true, 0, "barrier waiter");
    // The handover's answer and the new park can hold two entries for a cycle, which the
    // model does not see, so the high-water mark is restarted before the comparison.
    reg_write(env, REG_SYNC_OCCUPANCY, 0);
    expect_registers(env, "after the sync words");
    flush_atomic_lines(env);
}

// many reductions of different agents on one line, the operands in random order
void test_reduce_chain(Env& env) {
    Lines lines(700);
    for (bool size64 : {true, false}) {
        for (int op : {AMO_CODE_ADD, AMO_CODE_FADD, AMO_CODE_SMAX}) {
            const uint64_t line = lines.fresh();
            std::vector<std::pair<int, int>> handles;
            for (int agent = 0; agent < 12; ++agent) {
                IssueOptions options = reduce(op, size64, random_operand(env, size64, op));
                options.operand_delay = static_cast<uint64_t>(env.rng.range(0, 30));
                options.not_before = env.now + static_cast<uint64_t>(env.rng.range(0, 8));
                handles.push_back({agent, start(env, agent, REQ_REDUCE, line, options)});
            }
            for (auto [agent, handle] : handles) wait_done(env, agent, handle, WAIT);
            for (auto [agent, handle] : handles)
                expect_reduce(env, env.agent(agent).request(handle), STATUS_OK, true,
                              "reduction in a chain");
            const LineData seen = read_line(env, line, READER, WAIT);
            check(env, same_bytes(seen, env.model.expected_line(line)), "chain of %s%d reads %s",
                  amo_op_name(op), size64 ? 64 : 32, hex_line(seen).c_str());
        }
    }
    expect_registers(env, "after the chains");
    flush_atomic_lines(env);
}

// Reset drops reductions in flight, DBIDs and operand waits included. A reduction that
// arrives in the first cycle after the initialization finds the line cache empty.
void test_reduce_reset(Env& env) {
    Lines lines(740);
    const uint64_t line = lines.fresh(), other = lines.fresh();
    expect_reduce(env, reduce_now(env, 1, line, reduce(AMO_CODE_ADD, true, operand_of(true, {1}))),
                  STATUS_OK, true, "reduction before reset");
    for (int agent = 2; agent < 6; ++agent) {
        IssueOptions options = reduce(AMO_CODE_ADD, true, operand_of(true, {3}));
        options.operand_delay = 500;
        start(env, agent, REQ_REDUCE, agent % 2 ? line : other, options);
    }
    env.run(60);
    env.reset_dut(8, false);

    const uint64_t fresh = lines.fresh();
    const LineData operand = operand_of(false, {4, 4, 4});
    const LineData expected =
        reduce_line(AMO_CODE_ADD, false, env.model.expected_line(fresh), operand, full_mask());
    const int first = start(env, 7, REQ_REDUCE, fresh, reduce(AMO_CODE_ADD, false, operand));
    env.wait_init();
    wait_done(env, 7, first, WAIT);
    const auto& request = env.agent(7).request(first);
    expect_reduce(env, request, STATUS_OK, true, "reduction in the first cycle after reset");
    check(env, request.accept_cycle <= env.init_done_cycle + 4, "the first reduction was accepted "
          "%llu cycles after the initialization", hex(request.accept_cycle - env.init_done_cycle));
    check(env, !env.model.reductions.empty() && !env.model.reductions.back().from_cache,
          "the first reduction after reset was served from the line cache");
    expect_line(env, fresh, expected, "reduction in the first cycle after reset");
    expect_registers(env, "after reset");
    flush_atomic_lines(env);
}

// model self-check: hand-made port sequences of reductions, legal and illegal

class Bench {
public:
    explicit Bench(bool verbose) {
        report.printed_limit = verbose ? 40 : 0;
        report.verbose = verbose;
        model.regs = &regs;
        regs.write(REG_WATCHDOG, 1000);
    }

    Report report;
    uint64_t now = 1;
    Golden golden{report};
    HomeModel model{report, golden, now};
    RasRegs regs;
    uint64_t serial = 0;

    void at(uint64_t cycle) {
        while (now < cycle) {
            ++now;
            model.tick();
        }
    }
    void step(uint64_t cycles = 2) { at(now + cycles); }
    void reduce(int src, int txn, uint64_t line, int op, bool size64 = true, int offset = 0,
                bool posted = true) {
        Req req;
        req.op = REQ_REDUCE;
        req.src = src;
        req.txn = txn;
        req.addr = addr_of(line) + static_cast<uint64_t>(offset);
        req.amo_op = op;
        req.amo_size64 = size64;
        req.amo_posted = posted;
        model.on_req(req, {});
        step();
    }
    void plain(int op, int src, int txn, uint64_t line) {
        Req req;
        req.op = op;
        req.src = src;
        req.txn = txn;
        req.addr = addr_of(line);
        model.on_req(req, {});
        step();
    }
    void memory_read(uint64_t line, bool error = false) {
        model.on_mem_read(line, ++serial);
        step(4);
        if (error) model.on_mem_read_error(line, serial);
        model.on_mem_read_done(line, serial);
        step();
    }
    void rsp(int op, int dest, int txn, int home_id, int status = STATUS_OK) {
        Rsp rsp;
        rsp.op = op;
        rsp.dest = dest;
        rsp.txn = txn;
        rsp.home_id = home_id;
        rsp.status = status;
        model.on_rsp(rsp);
        step();
    }
    void operand(int src, int home_id, uint64_t line, const LineData& data,
                 const LineMask& mask = full_mask()) {
        DinLine din;
        din.kind = DIN_WRITE;
        din.src = src;
        din.owner = home_id;
        din.data = data;
        din.mask = mask;
        model.on_din(din, line, true);
        step();
    }
    void mem_write(uint64_t line, const LineData& data, const LineMask& strb = full_mask()) {
        MemWrite write;
        write.line = line;
        write.data = data;
        write.strb = strb;
        write.cycle = now;
        model.on_mem_write(write);
        step();
    }
    // a ReadNoSnp that flushes the line from the line cache, with the flush of `value`
    void flush(uint64_t line, const LineData& value) {
        plain(REQ_READ_NOSNP, 33, 9, line);
        mem_write(line, value);
        memory_read(line);
        DeliveryLine delivery{33, 9, 5, GRANT_I, golden.get(line)};
        model.on_dout(delivery);
        step();
    }
    // a head reduction of agent 1 on a line in I that executes normally
    LineData head(uint64_t line, int op, const LineData& data, int txn = 1, int home_id = 3) {
        const LineData expected =
            reduce_line(op, true, golden.get(line), data, full_mask());
        reduce(1, txn, line, op);
        memory_read(line);
        rsp(RSP_DBID, 1, txn, home_id);
        operand(1, home_id, line, data);
        rsp(RSP_COMP, 1, txn, home_id);
        return expected;
    }
};

void test_reduce_model_selfcheck(Env& env) {
    const uint64_t line = steps::line_in_set(9, 4);
    const LineData one = operand_of(true, {1, 2, 3, 4, 5, 6, 7, 8});
    const LineData other = operand_of(true, {10, 0, 30, 0, 50, 0, 70, 0});
    LineMask partial = full_mask();
    partial[1] = 0x0fffffffu;  // element 7 keeps half of its bytes
    struct Case {
        const char* name;
        bool legal;
        std::function<void(Bench&)> steps;
        std::function<bool(Bench&)> outcome;
    };
    const std::vector<Case> cases = {
        {"head reduction, cached reduction and flush", true,
         [&](Bench& b) {
             LineData value = b.head(line, AMO_CODE_ADD, one);
             value = reduce_line(AMO_CODE_XOR, true, value, other, full_mask());
             b.reduce(2, 1, line, AMO_CODE_XOR);
             b.rsp(RSP_DBID, 2, 1, 4);
             b.operand(2, 4, line, other);
             b.rsp(RSP_COMP, 2, 1, 4);
             b.flush(line, value);
         },
         [&](Bench& b) {
             const LineData first =
                 reduce_line(AMO_CODE_ADD, true, pattern_line(line), one, full_mask());
             const LineData value = reduce_line(AMO_CODE_XOR, true, first, other, full_mask());
             return b.golden.get(line).bytes == value.bytes && b.regs.counter(CNT_REDUCE) == 2 &&
                    b.regs.counter(CNT_REDUCE_ERROR) == 0 && b.model.reductions.size() == 2;
         }},
        {"malformed reduction", true,
         [&](Bench& b) {
             b.reduce(1, 1, line, AMO_CODE_SWAP);
             b.rsp(RSP_COMP, 1, 1, 3, STATUS_ERROR);
             b.reduce(2, 1, line, AMO_CODE_ADD, true, 8);
             b.rsp(RSP_COMP, 2, 1, 3, STATUS_ERROR);
         },
         [&](Bench& b) {
             const uint32_t log = b.regs.read(REG_REDUCE_ERR_LOG);
             return b.regs.counter(CNT_REDUCE_ERROR) == 2 &&
                    log == (LOG_VALID | LOG_OVERFLOW | (1u << 8) | (1u << 16)) &&
                    b.regs.read(REG_REDUCE_ERR_ADDR_LO) ==
                        (static_cast<uint32_t>(addr_of(line)) & 0xffffffc0u) &&
                    b.golden.get(line).bytes == pattern_line(line).bytes;
         }},
        {"partly masked element", true,
         [&](Bench& b) {
             b.reduce(1, 1, line, AMO_CODE_ADD);
             b.memory_read(line);
             b.rsp(RSP_DBID, 1, 1, 3);
             b.operand(1, 3, line, one, partial);
             b.rsp(RSP_COMP, 1, 1, 3, STATUS_ERROR);
             b.flush(line, pattern_line(line));
         },
         [&](Bench& b) {
             return b.regs.counter(CNT_REDUCE_ERROR) == 1 &&
                    ((b.regs.read(REG_REDUCE_ERR_LOG) >> 1) & 7u) == REDUCE_ERR_PARTIAL_MASK;
         }},
        {"operand overdue at the watchdog", true,
         [&](Bench& b) {
             b.reduce(1, 1, line, AMO_CODE_ADD);
             b.memory_read(line);
             b.rsp(RSP_DBID, 1, 1, 3);
             b.at(b.now + 1500);
             b.rsp(RSP_COMP, 1, 1, 3, STATUS_ERROR);
             b.flush(line, pattern_line(line));
         },
         [&](Bench& b) {
             return b.regs.counter(CNT_WATCHDOG) == 1 && b.regs.counter(CNT_REDUCE_ERROR) == 1 &&
                    b.regs.read(REG_RECOVERY_LOG) ==
                        RasRegs::recovery_log(RECOVERY_WRITE_DATA, 1, 3) &&
                    ((b.regs.read(REG_REDUCE_ERR_LOG) >> 1) & 7u) == REDUCE_ERR_ABANDONED;
         }},
        {"failed read of a head reduction, no DBID", true,
         [&](Bench& b) {
             b.reduce(1, 1, line, AMO_CODE_ADD);
             b.memory_read(line, true);
             b.rsp(RSP_COMP, 1, 1, 3, STATUS_POISON);
             LineData poisoned;
             poisoned.poison = {true, true};
             b.mem_write(line, poisoned);
         },
         [&](Bench& b) {
             return b.regs.counter(CNT_REDUCE_ERROR) == 1 && b.golden.get(line).poison[0] &&
                    ((b.regs.read(REG_REDUCE_ERR_LOG) >> 1) & 7u) == REDUCE_ERR_LINE_POISON;
         }},
        {"malformed reduction answered ahead of one that waits for its operand", true,
         [&](Bench& b) {
             b.reduce(1, 1, line, AMO_CODE_ADD);
             b.memory_read(line);
             b.rsp(RSP_DBID, 1, 1, 3);
             b.reduce(2, 1, line, AMO_CODE_CAS);
             b.rsp(RSP_COMP, 2, 1, 4, STATUS_ERROR);
             b.operand(1, 3, line, one);
             b.rsp(RSP_COMP, 1, 1, 3);
             b.flush(line, reduce_line(AMO_CODE_ADD, true, pattern_line(line), one, full_mask()));
         },
         [&](Bench& b) {
             return b.regs.counter(CNT_REDUCE) == 1 && b.regs.counter(CNT_REDUCE_ERROR) == 1;
         }},
        {"DBIDs and operands in reverse chain order", true,
         [&](Bench& b) {
             b.reduce(1, 1, line, AMO_CODE_ADD);
             b.reduce(2, 1, line, AMO_CODE_ADD);
             b.memory_read(line);
             b.rsp(RSP_DBID, 2, 1, 4);
             b.rsp(RSP_DBID, 1, 1, 3);
             b.operand(2, 4, line, other);
             b.operand(1, 3, line, one);
             b.rsp(RSP_COMP, 1, 1, 3);
             b.rsp(RSP_COMP, 2, 1, 4);
             const LineData first =
                 reduce_line(AMO_CODE_ADD, true, pattern_line(line), one, full_mask());
             b.flush(line, reduce_line(AMO_CODE_ADD, true, first, other, full_mask()));
         },
         nullptr},
        {"Comp with status OK before the operand", false,
         [&](Bench& b) {
             b.reduce(1, 1, line, AMO_CODE_ADD);
             b.memory_read(line);
             b.rsp(RSP_DBID, 1, 1, 3);
             b.rsp(RSP_COMP, 1, 1, 3);
         },
         nullptr},
        {"DBID for a malformed reduction", false,
         [&](Bench& b) {
             b.reduce(1, 1, line, 13);
             b.rsp(RSP_DBID, 1, 1, 3);
             b.rsp(RSP_COMP, 1, 1, 3, STATUS_ERROR);
         },
         nullptr},
        {"second DBID", false,
         [&](Bench& b) {
             b.reduce(1, 1, line, AMO_CODE_ADD);
             b.memory_read(line);
             b.rsp(RSP_DBID, 1, 1, 3);
             b.rsp(RSP_DBID, 1, 1, 3);
             b.operand(1, 3, line, one);
             b.rsp(RSP_COMP, 1, 1, 3);
         },
         nullptr},
        {"status OK for a partly masked element", false,
         [&](Bench& b) {
             b.reduce(1, 1, line, AMO_CODE_ADD);
             b.memory_read(line);
             b.rsp(RSP_DBID, 1, 1, 3);
             b.operand(1, 3, line, one, partial);
             b.rsp(RSP_COMP, 1, 1, 3);
         },
         nullptr},
        {"DBID behind a head reduction that ends poisoned without one", false,
         [&](Bench& b) {
             b.reduce(1, 1, line, AMO_CODE_ADD);
             b.reduce(2, 1, line, AMO_CODE_ADD);
             b.memory_read(line, true);
             b.rsp(RSP_DBID, 2, 1, 4);
             b.rsp(RSP_COMP, 1, 1, 3, STATUS_POISON);
         },
         nullptr},
        {"DBID with a plain request ahead", false,
         [&](Bench& b) {
             b.plain(REQ_READ_SHARED, 5, 1, line);
             b.reduce(1, 1, line, AMO_CODE_ADD);
             b.model.on_dout({5, 1, 6, GRANT_E, b.golden.get(line)});
             b.rsp(RSP_DBID, 1, 1, 3);
         },
         nullptr},
        {"flush of a wrong value", false,
         [&](Bench& b) {
             b.head(line, AMO_CODE_ADD, one);
             b.flush(line, pattern_line(line));
         },
         nullptr},
        {"DBID for a head reduction on a failed read", false,
         [&](Bench& b) {
             b.reduce(1, 1, line, AMO_CODE_ADD);
             b.memory_read(line, true);
             b.rsp(RSP_DBID, 1, 1, 3);
             b.operand(1, 3, line, one);
             b.rsp(RSP_COMP, 1, 1, 3, STATUS_POISON);
         },
         nullptr},
        {"Comp with another home ID than the DBID", false,
         [&](Bench& b) {
             b.reduce(1, 1, line, AMO_CODE_ADD);
             b.memory_read(line);
             b.rsp(RSP_DBID, 1, 1, 3);
             b.operand(1, 3, line, one);
             b.rsp(RSP_COMP, 1, 1, 5);
         },
         nullptr},
    };
    for (const Case& test : cases) {
        Bench bench(env.report.verbose);
        test.steps(bench);
        bench.model.final_check();
        if (test.legal) {
            check(env, bench.report.errors == 0, "model self-check '%s': %d errors on a legal "
                  "sequence", test.name, bench.report.errors);
            check(env, bench.model.idle(), "model self-check '%s': the model is not idle",
                  test.name);
            if (test.outcome)
                check(env, test.outcome(bench), "model self-check '%s': outcome differs",
                      test.name);
        } else {
            check(env, bench.report.errors > 0, "model self-check '%s': an illegal sequence "
                  "passed", test.name);
        }
    }
}

}  // namespace

void add_reduce_tests(std::vector<TestCase>& list) {
    const std::vector<TestCase> tests = {
        {"reduce_integer_ops", 1, 80000, test_reduce_integer_ops},
        {"reduce_fp_ops", 1, 60000, test_reduce_fp_ops, true},
        {"reduce_fp_corners", 1, 80000, test_reduce_fp_corners, true},
        {"reduce_head_states", 1, 60000, test_reduce_head_states},
        {"reduce_masked_elements", 1, 60000, test_reduce_masked_elements},
        {"reduce_malformed", 1, 60000, test_reduce_malformed},
        {"reduce_partial_mask", 1, 60000, test_reduce_partial_mask},
        {"reduce_operand_poison", 1, 60000, test_reduce_operand_poison},
        {"reduce_memory_error", 1, 60000, test_reduce_memory_error},
        {"reduce_lost_line", 1, 60000, test_reduce_lost_line},
        {"reduce_recall_lost", 1, 60000, test_reduce_recall_lost},
        {"reduce_quarantine_operand", 1, 60000, test_reduce_quarantine_operand},
        {"reduce_quarantined_requester", 1, 60000, test_reduce_quarantined_requester},
        {"reduce_watchdog_operand", 1, 80000, test_reduce_watchdog_operand},
        {"reduce_meets_requests", 1, 60000, test_reduce_meets_requests, true},
        {"reduce_meets_writeback", 1, 60000, test_reduce_meets_writeback},
        {"reduce_sync_word", 1, 60000, test_reduce_sync_word},
        {"reduce_chain", 1, 80000, test_reduce_chain, true},
        {"reduce_reset", 1, 60000, test_reduce_reset},
        {"reduce_model_selfcheck", 1, 2000, test_reduce_model_selfcheck},
    };
    list.insert(list.end(), tests.begin(), tests.end());
}

}  // namespace lhn
