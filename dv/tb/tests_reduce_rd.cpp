// Line reductions against the design review cases, evictions, pins, quarantine and RAM errors
#include <algorithm>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>

#include "amo_ref.h"
#include "flip_plan.h"
#include "ram_flip.h"
#include "reduce_load.h"
#include "test_steps.h"
#include "tests.h"

namespace lhn::reduce {

using namespace steps;

namespace {

constexpr int WRITER = AGENTS - 2;
constexpr int READER = AGENTS - 1;
constexpr int WORD_BYTES = 8;
constexpr int LINE_WORDS = LINE_BYTES / WORD_BYTES;
constexpr int LAST_ATTEMPT = 3;
// sources of the response channel's round robin: ingress, trackers, line cache, sync unit
constexpr int RESPONSE_SOURCES = 4;

// RAM instance IDs of the flip hook for the line cache's word RAMs
constexpr int RAM_ALC_WORD0 = 8;

// reduction registers
// reduction registers, at the offsets of the specification
constexpr int REDUCE_ERR_LOG = 0x0ec;
constexpr int REDUCE_ERR_ADDR_LO = 0x0f0;
constexpr int REDUCE_ERR_ADDR_HI = 0x0f4;
constexpr int REDUCE_COUNT = 0x100 + 4 * 35;
constexpr int REDUCE_ERROR_COUNT = 0x100 + 4 * 36;
enum ReduceCause { CAUSE_LINE_POISON = 3, CAUSE_ABANDONED = 4 };

uint64_t word_of(const LineData& data, int word) { return element(data, word, true); }

// a line of random words, or of FP values for FP adds, written to memory
LineData fresh_value(Env& env, uint64_t line, int op, bool size64) {
    LineData value = random_operand(env.rng, op, size64);
    if (op != AMO_CODE_FADD)
        for (auto& byte : value.bytes) byte = static_cast<uint8_t>(env.rng.next());
    write_line(env, WRITER, line, value);
    return value;
}

// An OR of zero over the whole line installs it in the line cache and changes nothing.
void install(Env& env, Ledger& ledger, uint64_t line, int agent = READER) {
    const int call = ledger.issue(agent, line, AMO_CODE_OR, true, LineData{}, full_mask());
    env.run_until([&] { return ledger.done(call); }, WAIT, "the reduction that installs a line");
    check(env, ledger.request(call).status == STATUS_OK, "the installing reduction of line "
          "0x%llx completed with status %d", hex(line), ledger.request(call).status);
}

// a reduction whose operand the agent sends `delay` cycles after the DBID
int pinned(Env& env, Ledger& ledger, int agent, uint64_t line, uint64_t delay) {
    return ledger.issue(agent, line, AMO_CODE_ADD, true,
                        random_operand(env.rng, AMO_CODE_ADD, true), full_mask(), 0, delay);
}

// the cycle the last operand beat of a reduction was taken, as the model saw it
uint64_t operand_in(const Env& env, const Ledger& ledger, int call) {
    const HomeModel::ReduceRecord* record =
        record_of(env, ledger.entry(call).agent, ledger.request(call));
    return record ? record->operand_cycle : 0;
}

bool has_dbid(const Ledger& ledger, int call) { return ledger.request(call).dbid_cycle != 0; }

void wait_dbid(Env& env, const Ledger& ledger, int call, const char* what) {
    env.run_until([&] { return has_dbid(ledger, call) || ledger.done(call); }, WAIT, what);
    check(env, has_dbid(ledger, call), "%s: Comp without DBID", what);
}

void expect_comp(Env& env, const Agent::Request& request, int status, const char* what) {
    check(env, request.stage == Agent::DONE, "%s has no Comp", what);
    check(env, request.last_rsp == RSP_COMP, "%s ended with %s, not Comp", what,
          rsp_op_name(request.last_rsp));
    check(env, request.status == status, "%s completed with status %d, expected %d", what,
          request.status, status);
    check(env, request.result == 0, "%s returned 0x%llx", what, hex(request.result));
}

// Memory writes as the memory port takes them, both beats in
class Writes {
public:
    explicit Writes(Env& env) : env_(env) {
        previous_ = env.ddr.on_write;
        env.ddr.on_write = [this](const MemWrite& write) {
            seen.push_back(write);
            if (previous_) previous_(write);
        };
    }
    ~Writes() { env_.ddr.on_write = previous_; }

    std::vector<const MemWrite*> of(uint64_t line, uint64_t from = 0) const {
        std::vector<const MemWrite*> found;
        for (const MemWrite& write : seen)
            if (write.line == line && write.cycle >= from) found.push_back(&write);
        return found;
    }

    std::vector<MemWrite> seen;

private:
    Env& env_;
    std::function<void(const MemWrite&)> previous_;
};

// Memory reads as the memory port issues them, line and cycle
class Reads {
public:
    explicit Reads(Env& env) : env_(env) {
        previous_ = env.ddr.on_read;
        env.ddr.on_read = [this](uint64_t line) {
            seen.push_back({line, env_.now});
            if (previous_) previous_(line);
        };
    }
    ~Reads() { env_.ddr.on_read = previous_; }

    // the first read of the line issued after `after`, or 0
    uint64_t first(uint64_t line, uint64_t after) const {
        for (const auto& [address, cycle] : seen)
            if (address == line && cycle > after) return cycle;
        return 0;
    }

    std::vector<std::pair<uint64_t, uint64_t>> seen;

private:
    Env& env_;
    std::function<void(uint64_t)> previous_;
};

// The ledger of a test is polled every cycle, beside anything else the test does then.
struct Polling {
    Polling(Env& env, Ledger& ledger) : env_(env) {
        env.on_cycle = [&ledger, this] {
            ledger.poll();
            if (also) also();
        };
    }
    ~Polling() { env_.on_cycle = nullptr; }
    std::function<void()> also;

private:
    Env& env_;
};

uint32_t reduce_log(int cause, int agent, int txn) {
    return LOG_VALID | (static_cast<uint32_t>(cause) << 1) |
           ((static_cast<uint32_t>(agent) & 0x7fu) << 8) | ((static_cast<uint32_t>(txn) & 0xffu) << 16);
}

// The reduction error log after the errors since it was cleared, the first with its
// line address, and the log cleared again
void expect_reduce_log(Env& env, int cause, int agent, int txn, uint64_t line,
                       const char* when, bool overflow = false) {
    const uint32_t log = reg_read(env, REDUCE_ERR_LOG);
    const uint32_t expected = reduce_log(cause, agent, txn) | (overflow ? LOG_OVERFLOW : 0u);
    check(env, log == expected, "%s: REDUCE_ERR_LOG reads 0x%08x, expected 0x%08x (cause %d, "
          "agent %d, txn %d)", when, log, expected, cause, agent, txn);
    const uint64_t address = addr_of(line);
    const uint32_t low = reg_read(env, REDUCE_ERR_ADDR_LO);
    const uint32_t high = reg_read(env, REDUCE_ERR_ADDR_HI);
    check(env, low == (static_cast<uint32_t>(address) & ~0x3fu) &&
                   high == (static_cast<uint32_t>(address >> 32) & 0xffffu),
          "%s: REDUCE_ERR_ADDR reads 0x%04x_%08x, expected the line at 0x%012llx", when, high,
          low, hex(address));
    reg_write(env, REDUCE_ERR_LOG, LOG_VALID | LOG_OVERFLOW);
}

struct Counts {
    uint32_t executed = 0, failed = 0;
};

// RC counters, cleared by a write, so that a test reads what it caused
Counts clear_counts(Env& env) {
    reg_write(env, REDUCE_COUNT, 0);
    reg_write(env, REDUCE_ERROR_COUNT, 0);
    reg_write(env, REDUCE_ERR_LOG, LOG_VALID | LOG_OVERFLOW);
    return {};
}

void expect_counts(Env& env, uint32_t executed, uint32_t failed, const char* when) {
    env.run(20);
    const uint32_t ok = reg_read(env, REDUCE_COUNT);
    const uint32_t errors = reg_read(env, REDUCE_ERROR_COUNT);
    check(env, ok == executed, "%s: REDUCE_COUNT reads %u, expected %u", when, ok, executed);
    check(env, errors == failed, "%s: REDUCE_ERROR_COUNT reads %u, expected %u", when, errors,
          failed);
}

// reads back every line and compares it with the ledger
void read_back(Env& env, const Ledger& ledger, const std::map<uint64_t, LineData>& starts,
               const char* what) {
    for (const auto& [line, initial] : starts)
        expect_line(env, ledger, line, initial, read_line(env, line, READER, WAIT), what);
}

// RD-1

// AXI W as the home shows it. A beat that waits for WREADY must stay as it is, data,
// strobes, poison and WLAST, and WVALID must stay up, until memory takes it.
class WriteChannel {
public:
    explicit WriteChannel(Env& env) : env_(env) {
        env.ddr.on_sample = [this](const AxiFromHome& in, const AxiToHome& out) {
            sample(in, out);
        };
    }
    ~WriteChannel() { env_.ddr.on_sample = nullptr; }

    uint64_t held_cycles = 0;
    int faults = 0;

private:
    void sample(const AxiFromHome& in, const AxiToHome& out) {
        if (waiting_) {
            const bool same = in.wvalid && in.wdata == shown_.wdata && in.wstrb == shown_.wstrb &&
                              in.wuser == shown_.wuser && in.wlast == shown_.wlast;
            if (!same && faults++ < 4)
                env_.report.error("AXI W changed while it waited for WREADY: valid %d strobes "
                                  "%08x poison %d last %d, shown as strobes %08x poison %d "
                                  "last %d", in.wvalid, in.wstrb, in.wuser, in.wlast,
                                  shown_.wstrb, shown_.wuser, shown_.wlast);
        }
        waiting_ = in.wvalid && !out.wready;
        if (waiting_) {
            shown_ = in;
            ++held_cycles;
        }
    }

    Env& env_;
    bool waiting_ = false;
    AxiFromHome shown_;
};

// the operand of a reduction has left its agent, both beats
bool operand_sent(Env& env, const Ledger& ledger, int call) {
    if (!has_dbid(ledger, call)) return false;
    const Agent& agent = env.agent(ledger.entry(call).agent);
    return std::none_of(agent.din_out.begin(), agent.din_out.end(), [&](const OutDin& out) {
        return out.handle == ledger.entry(call).handle;
    });
}

// The line cache is full of lines that reductions left in it, so the install of a head
// reduction on a line owned dirty elsewhere evicts one of them through its own line
// buffer, and AXI W is held meanwhile. The memory port has taken the victim's write once
// both beats are in its W buffer, so the DBID may leave while W is still held. The
// operand then goes at once and lands in the same line buffer before memory has taken
// the victim from W. The victim must still reach memory whole and as it was, once, and
// W must not change while it waits. The operand selects only some elements, so masks
// left over from the merge would show in the line read back.
void test_rd1_victim_w_held(Env& env) {
    Lines lines;
    lines.base_set = 400;
    const int holds[] = {0, 12, 60, 250, 40, 0};
    const uint32_t selects[] = {0x0f, 0x81, 0x3c, 0x55, 0xf0, 0x01};
    int under_hold = 0;
    for (int round = 0; round < 6; ++round) {
        Ledger ledger(env);
        Polling polling(env, ledger);
        std::map<uint64_t, LineData> starts;
        std::vector<uint64_t> fills;
        for (int k = 0; k < ALC_LINES; ++k) {
            fills.push_back(lines.fresh());
            starts[fills.back()] = fresh_value(env, fills.back(), AMO_CODE_ADD, true);
        }
        std::vector<int> calls;
        for (int k = 0; k < ALC_LINES; ++k)
            calls.push_back(ledger.issue(k, fills[k], AMO_CODE_ADD, true,
                                         random_operand(env.rng, AMO_CODE_ADD, true),
                                         full_mask()));
        env.run_until([&] { return ledger.all_done(); }, WAIT, "the reductions that fill the "
                      "line cache");

        const uint64_t target = lines.fresh();
        const int owner = 20 + round % 8, requester = 28 + round % 4;
        own(env, owner, target, true, WAIT);
        env.quiesce();
        starts[target] = env.golden.get(target);

        Writes writes(env);
        WriteChannel channel(env);
        const uint64_t from = env.now;
        const int hold = holds[round];
        if (hold) env.ddr.config.w_stall = 1.0;
        const int call = ledger.issue(requester, target, AMO_CODE_ADD, true,
                                      random_operand(env.rng, AMO_CODE_ADD, true),
                                      select(true, selects[round]));
        uint64_t operand_cycle = 0;
        polling.also = [&] {
            if (!operand_cycle && operand_sent(env, ledger, call)) operand_cycle = env.now;
        };
        if (hold) {
            // W stays held until the operand is in and `hold` cycles more
            env.run_until([&] { return ledger.request(call).stage != Agent::QUEUED; }, WAIT,
                          "the head reduction at the request port");
            const uint64_t limit = 120 + static_cast<uint64_t>(hold);
            const uint64_t taken = env.now;
            while (env.now < taken + limit && !operand_cycle && !ledger.done(call)) env.run(1);
            if (operand_cycle) {
                env.run(static_cast<uint64_t>(hold));
                ++under_hold;
            }
            env.ddr.config.w_stall = 0.0;
        }
        env.run_until([&] { return ledger.done(call); }, WAIT, "the head reduction");
        const Agent::Request& request = ledger.request(call);
        expect_comp(env, request, STATUS_OK, "head reduction that evicts a line");
        auto victim_written = [&] {
            for (uint64_t fill : fills)
                if (!writes.of(fill, from).empty()) return true;
            return false;
        };
        env.run_until(victim_written, WAIT, "the victim's write");
        env.quiesce();
        polling.also = nullptr;

        // exactly one filled line went to memory, once, whole and as it was
        int victims = 0;
        for (uint64_t fill : fills) {
            const auto written = writes.of(fill, from);
            if (written.empty()) continue;
            ++victims;
            check(env, written.size() == 1, "round %d: the victim line 0x%llx was written %zu "
                  "times", round, hex(fill), written.size());
            const MemWrite& write = *written.front();
            const LineData expected = ledger.expected(fill, starts[fill]);
            check(env, write.strb == full_mask() && !write.data.poison[0] &&
                           !write.data.poison[1],
                  "round %d: the victim line 0x%llx was written with strobes %08x/%08x and "
                  "poison %d/%d, expected every strobe and no poison", round, hex(fill),
                  write.strb[1], write.strb[0], write.data.poison[1], write.data.poison[0]);
            check(env, write.data.bytes == expected.bytes, "round %d: the victim line 0x%llx "
                  "went to memory as %s, expected %s", round, hex(fill),
                  hex_line(write.data).c_str(), hex_line(expected).c_str());
        }
        check(env, victims == 1, "round %d: %d of the filled lines were written while the head "
              "reduction ran, expected one victim", round, victims);
        check(env, writes.of(target, from).empty(), "round %d: the head reduction's line was "
              "written to memory, though it was installed", round);
        check(env, channel.faults == 0, "round %d: AXI W changed %d times while it waited",
              round, channel.faults);
        read_back(env, ledger, starts, "after the head reduction");
        env.report.info("round %d: W held %d cycles (%llu with a beat waiting), DBID %llu "
                        "cycles after acceptance, operand %s", round, hold,
                        hex(channel.held_cycles), hex(request.dbid_cycle - request.accept_cycle),
                        hold && operand_cycle ? "in while W was held" : "in after W moved");
    }
    env.report.info("%d of the 4 rounds with W held took the operand before the victim's W",
                    under_hold);
    flush_atomic_lines(env);
}

// RD-2

// A scalar atomic finds a two-bit error in its word while a reduction behind it holds
// its DBID and pins the line, or while it is still deciding. The line stays in its slot
// poisoned until the pin ends, the atomic fails, the reduction completes poisoned
// (with or without its DBID), and so does a second atomic on the same beat. The line
// then goes to memory once, with that beat poisoned.
struct RoundTwo {
    int gap;             // cycles from the atomic to the reduction
    bool reduction_hit;  // a reduction held back by its operand finds the error instead
};

// A reduction finds a two-bit error while a second reduction pins the line, so the line
// is held poisoned until the second one's operand comes. A third reduction that comes
// meanwhile gets no DBID. It waits for the drop, is served from memory and finds the
// poison there, so it completes poisoned without a DBID, and its line is not installed
// but written whole with the beat poisoned. A ReadNoSnp afterwards returns that beat
// poisoned without a flush, and so does one after a fourth reduction on the dropped line.
void rd2_reduction_after_hold(Env& env, Lines& lines, int bad_word, uint32_t& failed_total) {
    const uint64_t line = lines.fresh();
    Ledger ledger(env);
    Polling polling(env, ledger);
    const LineData initial = fresh_value(env, line, AMO_CODE_ADD, true);
    install(env, ledger, line);
    const int bad_beat = bad_word * WORD_BYTES / BEAT_BYTES;
    Writes writes(env);
    Reads reads(env);

    const int finder = pinned(env, ledger, 3, line, 100);
    wait_dbid(env, ledger, finder, "the reduction that finds the error");
    const int holder = pinned(env, ledger, 6, line, 300);
    wait_dbid(env, ledger, holder, "the reduction that pins the line");
    FlipPlan plan;
    plan.ram = RAM_ALC_WORD0 + bad_word;
    plan.addr = -1;
    plan.bits = {11, 40};
    const size_t finished = flip_plans.finished.size();
    flip_plans.plans.push_back(plan);
    env.model.cache_ram_error(line, bad_word);
    env.run_until([&] { return ledger.done(finder); }, WAIT, "the reduction that finds the error");
    if (flip_plans.finished.size() != finished + 1) {
        flip_plans.plans.clear();
        throw TestAbort("the word with the planted error was never read");
    }
    expect_comp(env, ledger.request(finder), STATUS_POISON, "reduction that found the error");
    check(env, !ledger.done(holder), "the pinning reduction finished before its operand");

    const int late = ledger.issue(5, line, AMO_CODE_ADD, true,
                                  random_operand(env.rng, AMO_CODE_ADD, true), full_mask());
    env.run_until([&] { return ledger.all_done(); }, WAIT, "the reductions");
    env.quiesce();
    expect_comp(env, ledger.request(holder), STATUS_POISON, "pinning reduction on the line held "
                "poisoned");
    expect_comp(env, ledger.request(late), STATUS_POISON, "reduction that came while the line "
                "was held poisoned");
    check(env, !has_dbid(ledger, late), "the reduction that came while the line was held "
          "poisoned got a DBID at cycle %llu", hex(ledger.request(late).dbid_cycle));

    auto expect_written = [&](const MemWrite& write, const char* what) {
        check(env, write.strb == full_mask() && write.data.poison[bad_beat] &&
                       !write.data.poison[1 - bad_beat],
              "%s: written at cycle %llu with poison %d/%d and strobes %08x/%08x, expected "
              "beat %d poisoned and every strobe", what, hex(write.cycle), write.data.poison[1],
              write.data.poison[0], write.strb[1], write.strb[0], bad_beat);
        for (int word = 0; word < LINE_WORDS; ++word)
            if (word * WORD_BYTES / BEAT_BYTES != bad_beat)
                check(env, word_of(write.data, word) == word_of(initial, word), "%s: word %d "
                      "written as 0x%llx, expected 0x%llx", what, word,
                      hex(word_of(write.data, word)), hex(word_of(initial, word)));
    };
    auto expect_read_back = [&](size_t writes_before, const char* what) {
        const LineData seen = read_line(env, line, READER, WAIT);
        check(env, writes.of(line).size() == writes_before, "%s: the ReadNoSnp flushed the "
              "line, so it was installed", what);
        check(env, seen.poison[bad_beat] && !seen.poison[1 - bad_beat], "%s: the line reads "
              "back with poison %d/%d, expected beat %d only", what, seen.poison[1],
              seen.poison[0], bad_beat);
        for (int word = 0; word < LINE_WORDS; ++word)
            if (word * WORD_BYTES / BEAT_BYTES != bad_beat)
                check(env, word_of(seen, word) == word_of(initial, word), "%s: word %d reads "
                      "back 0x%llx, expected 0x%llx", what, word, hex(word_of(seen, word)),
                      hex(word_of(initial, word)));
    };

    // the drop once the pin has ended, then the late reduction's read and its own write
    const auto written = writes.of(line);
    check(env, written.size() == 2, "the line was written %zu times, expected the drop and "
          "the late reduction's line, which is not installed", written.size());
    for (const MemWrite* write : written) expect_written(*write, "the held line");
    if (written.size() == 2) {
        check(env, written[0]->cycle > operand_in(env, ledger, holder), "the line was dropped "
              "at cycle %llu, before the pinning operand came at %llu", hex(written[0]->cycle),
              hex(operand_in(env, ledger, holder)));
        const uint64_t served = reads.first(line, written[0]->cycle);
        check(env, served != 0 && served < written[1]->cycle, "the late reduction read the line "
              "at cycle %llu, expected a read between the drop at %llu and its own write at "
              "%llu", hex(served), hex(written[0]->cycle), hex(written[1]->cycle));
    }
    expect_read_back(writes.of(line).size(), "after the drop");

    // a reduction on the dropped line is a head reduction on poisoned memory
    const size_t before = writes.of(line).size();
    const int after = ledger.issue(7, line, AMO_CODE_ADD, true,
                                   random_operand(env.rng, AMO_CODE_ADD, true), full_mask());
    env.run_until([&] { return ledger.done(after); }, WAIT, "the reduction after the drop");
    env.quiesce();
    expect_comp(env, ledger.request(after), STATUS_POISON, "reduction after the drop");
    check(env, !has_dbid(ledger, after), "the reduction after the drop got a DBID at cycle "
          "%llu", hex(ledger.request(after).dbid_cycle));
    const auto again = writes.of(line);
    check(env, again.size() == before + 1, "the reduction after the drop wrote the line %zu "
          "times, expected once", again.size() - before);
    if (again.size() > before) expect_written(*again.back(), "the line after the drop");
    expect_read_back(again.size(), "after the reduction on the dropped line");
    failed_total += 4;
    expect_reduce_log(env, CAUSE_LINE_POISON, 3, ledger.request(finder).txn, line,
                      "after the reductions behind the drop", true);
}

void test_rd2_pinned_double_flip(Env& env) {
    env.check_irq = false;
    flip_plans.clock = &env.now;
    Lines lines;
    lines.base_set = 430;
    const RoundTwo rounds[] = {{1, false}, {1, true}, {2, false}, {2, true}, {3, false},
                               {5, false}};
    int with_dbid = 0;
    uint32_t failed_total = 0, executed_total = 0;
    clear_counts(env);
    for (int round = 0; round < 6; ++round) {
        const RoundTwo& shape = rounds[round];
        const uint64_t line = lines.fresh();
        Ledger ledger(env);
        Polling polling(env, ledger);
        const LineData initial = fresh_value(env, line, AMO_CODE_ADD, true);
        install(env, ledger, line);
        const int bad_word = round % LINE_WORDS, bad_beat = bad_word * WORD_BYTES / BEAT_BYTES;
        const int other_word = bad_beat * 4 + (bad_word + 1) % 4;
        Writes writes(env);

        FlipPlan plan;
        plan.ram = RAM_ALC_WORD0 + bad_word;
        plan.addr = -1;
        plan.bits = {11, 40};
        const size_t finished = flip_plans.finished.size();

        int head = -1;
        if (shape.reduction_hit) {
            head = pinned(env, ledger, 6, line, 200);
            wait_dbid(env, ledger, head, "the reduction ahead of the atomic");
        } else {
            flip_plans.plans.push_back(plan);
        }
        env.model.cache_ram_error(line, bad_word);
        const uint64_t at = env.now + 3;
        IssueOptions scalar = amo(AMO_CODE_ADD, true, false, WORD_BYTES * bad_word, 0x77);
        scalar.not_before = at;
        const int first = start(env, 4, REQ_ATOMIC, line, scalar);
        const int behind = ledger.issue(5, line, AMO_CODE_ADD, true,
                                        random_operand(env.rng, AMO_CODE_ADD, true), full_mask(),
                                        at + static_cast<uint64_t>(shape.gap));
        IssueOptions late = amo(AMO_CODE_ADD, true, false, WORD_BYTES * other_word, 0x99);
        late.not_before = at + static_cast<uint64_t>(shape.gap) + 3;
        const int last = start(env, 7, REQ_ATOMIC, line, late);
        if (shape.reduction_hit) {
            // the plan is armed once the reduction behind holds its pin, so that the
            // reduction ahead is the first to read the word
            wait_dbid(env, ledger, behind, "the reduction behind the atomic");
            check(env, !ledger.done(head), "round %d: the reduction ahead finished before its "
                  "operand", round);
            flip_plans.plans.push_back(plan);
        }
        wait_done(env, 4, first, WAIT);
        env.run_until([&] { return ledger.all_done(); }, WAIT, "the reductions");
        wait_done(env, 7, last, WAIT);
        env.quiesce();

        if (flip_plans.finished.size() != finished + 1) {
            flip_plans.plans.clear();
            throw TestAbort("the word with the planted error was never read");
        }
        const char* who = shape.reduction_hit ? "atomic behind a reduction that found the error"
                                              : "atomic that found the error";
        expect_error(env, env.agent(4).request(first), who);
        check(env, env.agent(4).request(first).last_rsp == RSP_AMO_RESULT, "round %d: %s "
              "ended with %s", round, who, rsp_op_name(env.agent(4).request(first).last_rsp));
        if (shape.reduction_hit)
            expect_comp(env, ledger.request(head), STATUS_POISON,
                        "reduction that found the error");
        const Agent::Request& reduction = ledger.request(behind);
        expect_comp(env, reduction, STATUS_POISON, "reduction on the poisoned line");
        with_dbid += has_dbid(ledger, behind);
        expect_error(env, env.agent(7).request(last), "atomic on the poisoned beat");
        failed_total += shape.reduction_hit ? 2 : 1;

        // The line leaves once the pin has ended, with the beat poisoned and the rest as
        // it was. Requests served from memory afterwards may write the same line again.
        const auto written = writes.of(line);
        check(env, !written.empty(), "round %d: the poisoned line was never written", round);
        if (!written.empty() && has_dbid(ledger, behind))
            check(env, written.front()->cycle > operand_in(env, ledger, behind), "round %d: the line "
                  "left at cycle %llu, before the pinned reduction's operand came at %llu",
                  round, hex(written.front()->cycle), hex(operand_in(env, ledger, behind)));
        for (const MemWrite* write : written) {
            check(env, write->data.poison[bad_beat] && !write->data.poison[1 - bad_beat] &&
                           write->strb == full_mask(),
                  "round %d: the line was written with poison %d/%d and strobes %08x/%08x, "
                  "expected beat %d poisoned and every strobe", round, write->data.poison[0],
                  write->data.poison[1], write->strb[1], write->strb[0], bad_beat);
            for (int word = 0; word < LINE_WORDS; ++word)
                if (word * WORD_BYTES / BEAT_BYTES != bad_beat)
                    check(env, word_of(write->data, word) == word_of(initial, word), "round %d: "
                          "word %d written as 0x%llx, expected 0x%llx", round, word,
                          hex(word_of(write->data, word)), hex(word_of(initial, word)));
        }
        const LineData seen = read_line(env, line, READER, WAIT);
        check(env, seen.poison[bad_beat] && !seen.poison[1 - bad_beat], "round %d: the line "
              "reads back with poison %d/%d, expected beat %d only", round, seen.poison[0],
              seen.poison[1], bad_beat);
        for (int word = 0; word < LINE_WORDS; ++word)
            if (word * WORD_BYTES / BEAT_BYTES != bad_beat)
                check(env, word_of(seen, word) == word_of(initial, word), "round %d: word %d "
                      "reads back 0x%llx, expected 0x%llx", round, word,
                      hex(word_of(seen, word)), hex(word_of(initial, word)));
        executed_total += 1;
        if (shape.reduction_hit)
            expect_reduce_log(env, CAUSE_LINE_POISON, 6, ledger.request(head).txn, line,
                              "after the line-cache error", true);
        else
            expect_reduce_log(env, CAUSE_LINE_POISON, 5, reduction.txn, line,
                              "after the line-cache error");
    }
    env.report.info("%d of the reductions behind the failing atomic held their DBID",
                    with_dbid);
    rd2_reduction_after_hold(env, lines, 5, failed_total);
    executed_total += 1;
    expect_counts(env, executed_total, failed_total, "after the rounds");
}

// RD-3

struct Scalar {
    int op;
    bool size64;
    int offset;
    uint64_t operand;
};

// The line as a scalar atomic leaves it, and the old value it returns
uint64_t apply_scalar(LineData& line, const Scalar& scalar) {
    const int size = scalar.size64 ? 8 : 4;
    const int index = scalar.offset / size;
    const uint64_t old = element(line, index, scalar.size64);
    const AmoOutcome outcome = amo_execute(scalar.op, scalar.size64, old, scalar.operand, 0);
    if (outcome.writes) set_element(line, index, scalar.size64, outcome.value);
    return old;
}

// A scalar atomic and a reduction on the same word, back to back with 1 to 5 cycles
// between them, in the order given. A reduction's operand follows its DBID, so the
// scalar behind it waits in the chain and must see the reduction's result, and a
// reduction behind a scalar op must read the word that op wrote.
void rd3(Env& env, int op, bool size64, bool scalar_first) {
    env.random_arbitration = false;
    Lines lines;
    lines.base_set = 460 + (op == AMO_CODE_FADD) * 8 + size64 * 4 + scalar_first * 2;
    const int size = size64 ? 8 : 4;
    int rounds = 0;
    for (int gap : {1, 2, 3, 5}) {
        for (int word : {0, 5}) {
            const uint64_t line = lines.fresh();
            Ledger ledger(env);
            Polling polling(env, ledger);
            LineData expected = fresh_value(env, line, op, size64);
            install(env, ledger, line);
            const int offset = word * WORD_BYTES + (size64 ? 0 : size * (gap % 2));
            const uint64_t value = element(random_operand(env.rng, op, size64), 0, size64);
            const Scalar scalar{op, size64, offset, value};
            const LineData data = random_operand(env.rng, op, size64);
            const uint64_t at = env.now + 4;
            IssueOptions options = amo(op, size64, false, offset, value);
            options.not_before = scalar_first ? at : at + static_cast<uint64_t>(gap);
            const int scalar_handle = start(env, 9, REQ_ATOMIC, line, options);
            const int reduction = ledger.issue(10, line, op, size64, data, full_mask(),
                                               scalar_first ? at + static_cast<uint64_t>(gap)
                                                            : at);
            // a second reduction right behind, which takes the line forwarded
            const LineData again = random_operand(env.rng, op, size64);
            const int third = ledger.issue(11, line, op, size64, again, full_mask(),
                                           at + static_cast<uint64_t>(gap) + 1);
            wait_done(env, 9, scalar_handle, WAIT);
            env.run_until([&] { return ledger.all_done(); }, WAIT, "the reductions");

            const Agent::Request& answer = env.agent(9).request(scalar_handle);
            const Agent::Request& first_reduction = ledger.request(reduction);
            check(env, scalar_first == (answer.accept_cycle < first_reduction.accept_cycle) &&
                           ledger.request(third).accept_cycle > answer.accept_cycle &&
                           ledger.request(third).accept_cycle > first_reduction.accept_cycle,
                  "gap %d: the requests were taken in the wrong order", gap);
            uint64_t old;
            if (scalar_first) {
                old = apply_scalar(expected, scalar);
                apply(op, size64, expected, data, full_mask());
            } else {
                apply(op, size64, expected, data, full_mask());
                old = apply_scalar(expected, scalar);
            }
            apply(op, size64, expected, again, full_mask());
            expect_ok(env, answer, "scalar atomic beside the reduction");
            check(env, answer.result == old, "%s, gap %d, word %d: the scalar %s returned "
                  "0x%llx, expected 0x%llx", scalar_first ? "scalar first" : "reduction first",
                  gap, word, amo_op_name(op), hex(answer.result), hex(old));
            check(env, ledger.failed() == 0, "gap %d: a reduction failed", gap);
            const LineData seen = read_line(env, line, READER, WAIT);
            check(env, seen.bytes == expected.bytes, "%s, gap %d, word %d: the line reads %s, "
                  "expected %s", scalar_first ? "scalar first" : "reduction first", gap, word,
                  hex_line(seen).c_str(), hex_line(expected).c_str());
            ++rounds;
        }
    }
    env.report.info("%d rounds", rounds);
    flush_atomic_lines(env);
}

// A sync request right behind a reduction on its word, and a reduction right behind a
// LockRelease. The reduction writes the word like a plain store.
void test_rd3_sync_after_reduce(Env& env) {
    env.random_arbitration = false;
    Lines lines;
    lines.base_set = 490;
    constexpr uint64_t GENERATION = 1ull << 32;
    for (int gap : {1, 2, 4}) {
        // a barrier whose count the reduction raises to N - 1, so the arrival completes it
        {
            const uint64_t line = lines.fresh();
            Ledger ledger(env);
            Polling polling(env, ledger);
            LineData initial;
            write_line(env, WRITER, line, initial);
            install(env, ledger, line);
            LineData data = random_operand(env.rng, AMO_CODE_ADD, true);
            set_element(data, 0, true, 3);
            const uint64_t at = env.now + 4;
            const int reduction = ledger.issue(12, line, AMO_CODE_ADD, true, data, full_mask(),
                                               at);
            IssueOptions arrive = sync_op(SYNC_BARRIER_ARRIVE, 0, 4);
            arrive.not_before = at + static_cast<uint64_t>(gap);
            const int handle = start(env, 13, REQ_SYNC, line, arrive);
            wait_done(env, 13, handle, WAIT);
            env.run_until([&] { return ledger.done(reduction); }, WAIT, "the reduction");
            expect_sync(env, env.agent(13).request(handle), STATUS_OK, true, 3,
                        "BarrierArrive behind a reduction that raised the count");
            LineData expected = initial;
            apply(AMO_CODE_ADD, true, expected, data, full_mask());
            set_element(expected, 0, true, GENERATION);
            const LineData seen = read_line(env, line, READER, WAIT);
            check(env, seen.bytes == expected.bytes, "barrier, gap %d: the line reads %s, "
                  "expected %s", gap, hex_line(seen).c_str(), hex_line(expected).c_str());
        }

        // a lock that the reduction hands to agent 3, so an acquire right behind it parks
        // and agent 3's release hands it over
        {
            const uint64_t line = lines.fresh();
            Ledger ledger(env);
            Polling polling(env, ledger);
            LineData initial;
            write_line(env, WRITER, line, initial);
            install(env, ledger, line);
            LineData data;
            set_element(data, 0, true, 4);
            const uint64_t at = env.now + 4;
            ledger.issue(12, line, AMO_CODE_ADD, true, data, select(true, 0x01), at);
            IssueOptions acquire = sync_op(SYNC_LOCK_ACQUIRE, 0);
            acquire.not_before = at + static_cast<uint64_t>(gap);
            const int waiter = start(env, 14, REQ_SYNC, line, acquire);
            env.run(200);
            check(env, !env.agent(14).done(waiter), "lock, gap %d: the LockAcquire behind the "
                  "reduction was answered (status %d, result 0x%llx), the lock is held by "
                  "agent 3", gap, env.agent(14).request(waiter).status,
                  hex(env.agent(14).request(waiter).result));
            const int release = complete(env, 3, REQ_SYNC, line,
                                         sync_op(SYNC_LOCK_RELEASE, 0), WAIT);
            expect_sync(env, env.agent(3).request(release), STATUS_OK, true, 4,
                        "LockRelease by the holder the reduction wrote");
            wait_done(env, 14, waiter, WAIT);
            expect_sync(env, env.agent(14).request(waiter), STATUS_OK, true, 4,
                        "the waiter handed the lock");
            const int mine = complete(env, 14, REQ_SYNC, line, sync_op(SYNC_LOCK_RELEASE, 0),
                                      WAIT);
            expect_sync(env, env.agent(14).request(mine), STATUS_OK, true, 15,
                        "LockRelease by the new holder");
            const LineData seen = read_line(env, line, READER, WAIT);
            check(env, word_of(seen, 0) == 0, "lock, gap %d: the lock word ends as 0x%llx",
                  gap, hex(word_of(seen, 0)));
        }

        // a LockRelease right behind a reduction that moved the lock to agent 4 must find
        // agent 4 holding it, and a reduction behind a LockRelease must not undo it
        {
            const uint64_t line = lines.fresh();
            Ledger ledger(env);
            Polling polling(env, ledger);
            LineData initial;
            write_line(env, WRITER, line, initial);
            install(env, ledger, line);
            const int acquire = complete(env, 3, REQ_SYNC, line, sync_op(SYNC_LOCK_ACQUIRE, 0),
                                         WAIT);
            expect_sync(env, env.agent(3).request(acquire), STATUS_OK, true, 0,
                        "LockAcquire of a free lock");
            LineData data;
            set_element(data, 0, true, 1);
            uint64_t at = env.now + 4;
            ledger.issue(12, line, AMO_CODE_ADD, true, data, select(true, 0x01), at);
            IssueOptions release = sync_op(SYNC_LOCK_RELEASE, 0);
            release.not_before = at + static_cast<uint64_t>(gap);
            const int handle = start(env, 4, REQ_SYNC, line, release);
            wait_done(env, 4, handle, WAIT);
            expect_sync(env, env.agent(4).request(handle), STATUS_OK, true, 5,
                        "LockRelease by the holder a reduction made");

            const int again = complete(env, 3, REQ_SYNC, line, sync_op(SYNC_LOCK_ACQUIRE, 0),
                                       WAIT);
            expect_sync(env, env.agent(3).request(again), STATUS_OK, true, 0,
                        "LockAcquire after the release");
            LineData others = random_operand(env.rng, AMO_CODE_ADD, true);
            set_element(others, 0, true, 0);
            at = env.now + 4;
            IssueOptions free = sync_op(SYNC_LOCK_RELEASE, 0);
            free.not_before = at;
            const int freed = start(env, 3, REQ_SYNC, line, free);
            const int reduction = ledger.issue(12, line, AMO_CODE_ADD, true, others, full_mask(),
                                               at + static_cast<uint64_t>(gap));
            wait_done(env, 3, freed, WAIT);
            env.run_until([&] { return ledger.done(reduction); }, WAIT, "the reduction");
            expect_sync(env, env.agent(3).request(freed), STATUS_OK, true, 4,
                        "LockRelease ahead of a reduction");
            const int last = complete(env, 15, REQ_SYNC, line, sync_op(SYNC_LOCK_ACQUIRE, 0),
                                      WAIT);
            expect_sync(env, env.agent(15).request(last), STATUS_OK, true, 0,
                        "LockAcquire after a reduction that followed a release");
            complete(env, 15, REQ_SYNC, line, sync_op(SYNC_LOCK_RELEASE, 0), WAIT);
            LineData expected = initial;
            apply(AMO_CODE_ADD, true, expected, others, full_mask());
            const LineData seen = read_line(env, line, READER, WAIT);
            check(env, seen.bytes == expected.bytes, "release, gap %d: the line reads %s, "
                  "expected %s", gap, hex_line(seen).c_str(), hex_line(expected).c_str());
        }
    }
    flush_atomic_lines(env);
}

// RD-4

// Fifteen of the sixteen cached lines are pinned by reductions whose operands are held
// back, so the install of a head reduction on a new line must pick the sixteenth as its
// victim. A reduction on that line arrives 0 to 14 cycles after the head's memory read
// ends, so in one of the rounds it comes in the cycle after the victim choice. It must
// either run before the eviction (its pin then holds the install back until it has
// executed) or wait and install the line again, and nothing may be lost.
void test_rd4_after_victim_choice(Env& env) {
    env.random_arbitration = false;
    Lines lines;
    lines.base_set = 520;
    int behind_eviction = 0;
    for (int offset = 0; offset < 15; ++offset) {
        Ledger ledger(env);
        Polling polling(env, ledger);
        std::map<uint64_t, LineData> starts;
        std::vector<uint64_t> pins;
        const uint64_t victim = lines.fresh();
        starts[victim] = fresh_value(env, victim, AMO_CODE_ADD, true);
        install(env, ledger, victim, 0);
        for (int k = 0; k < ALC_LINES - 1; ++k) {
            pins.push_back(lines.fresh());
            starts[pins.back()] = fresh_value(env, pins.back(), AMO_CODE_ADD, true);
            install(env, ledger, pins.back(), 1 + k);
        }
        std::vector<int> pin_calls;
        for (int k = 0; k < ALC_LINES - 1; ++k) pin_calls.push_back(pinned(env, ledger, k, pins[k], 400));
        for (int call : pin_calls) wait_dbid(env, ledger, call, "a pinning reduction");

        const uint64_t fresh = lines.fresh();
        starts[fresh] = fresh_value(env, fresh, AMO_CODE_ADD, true);
        Writes writes(env);
        uint64_t read_done = 0;
        auto previous = env.ddr.on_read_done;
        env.ddr.on_read_done = [&](uint64_t line) {
            if (line == fresh && !read_done) read_done = env.now;
            if (previous) previous(line);
        };
        int reduction = -1;
        polling.also = [&] {
            if (reduction < 0 && read_done && env.now >= read_done + static_cast<uint64_t>(offset))
                reduction = ledger.issue(20, victim, AMO_CODE_ADD, true,
                                         random_operand(env.rng, AMO_CODE_ADD, true),
                                         full_mask());
        };
        const int head = ledger.issue(21, fresh, AMO_CODE_ADD, true,
                                      random_operand(env.rng, AMO_CODE_ADD, true), full_mask());
        env.run_until([&] { return ledger.done(head) && reduction >= 0 && ledger.done(reduction); },
                      WAIT, "the head reduction and the reduction on the victim line");
        env.run_until([&] { return !writes.of(victim).empty(); }, WAIT, "the victim's write");
        env.ddr.on_read_done = previous;
        polling.also = nullptr;
        expect_comp(env, ledger.request(head), STATUS_OK, "head reduction whose install evicts");
        const Agent::Request& request = ledger.request(reduction);
        expect_comp(env, request, STATUS_OK, "reduction on the victim line");

        const auto evicted = writes.of(victim);
        if (evicted.front()->cycle < request.dbid_cycle) ++behind_eviction;
        for (const MemWrite* write : evicted) {
            const LineData before = starts[victim];
            const LineData after = ledger.expected(victim, starts[victim]);
            check(env, write->data.bytes == before.bytes || write->data.bytes == after.bytes,
                  "offset %d: the victim went to memory as %s, neither %s before the reduction "
                  "nor %s after it", offset, hex_line(write->data).c_str(),
                  hex_line(before).c_str(), hex_line(after).c_str());
        }
        env.run_until([&] { return ledger.all_done(); }, WAIT, "the pinned reductions");
        check(env, ledger.failed() == 0, "offset %d: %d reductions failed", offset,
              ledger.failed());
        read_back(env, ledger, starts, "after the victim choice");
    }
    env.report.info("%d of 15 reductions got their DBID after the victim's write", behind_eviction);
    flush_atomic_lines(env);
}

// RD-5

// A plain load flushes a line, and 32 reductions, one from each agent, queue behind it.
// The first installs the line again and the others get their DBIDs one per cycle in
// chain order. Their order at the response port is free, but with a DBID decided every
// cycle the port must carry one at least every turn of the response arbitration.
void test_rd5_after_flush(Env& env) {
    env.random_arbitration = false;
    Lines lines;
    lines.base_set = 560;
    const uint64_t line = lines.fresh();
    Ledger ledger(env);
    Polling polling(env, ledger);
    const LineData initial = fresh_value(env, line, AMO_CODE_ADD, true);
    install(env, ledger, line);
    const int requesters = std::min(COHERENT_AGENTS, 32);
    uint64_t worst_span = 0, worst_chain = 0, worst_gap = 0;
    for (int round = 0; round < 4; ++round) {
        const uint64_t at = env.now + 4;
        IssueOptions load;
        load.not_before = at;
        const int flush = start(env, READER, REQ_READ_NOSNP, line, load);
        std::vector<int> calls;
        for (int agent = 0; agent < requesters; ++agent)
            calls.push_back(ledger.issue(agent, line, round % 2 ? AMO_CODE_XOR : AMO_CODE_ADD,
                                         true, random_operand(env.rng, AMO_CODE_ADD, true),
                                         full_mask(), at + 1));
        wait_done(env, READER, flush, WAIT);
        env.run_until([&] { return ledger.all_done(); }, WAIT, "32 reductions after a flush");

        std::sort(calls.begin(), calls.end(), [&](int a, int b) {
            return ledger.entry(a).handshake < ledger.entry(b).handshake;
        });
        uint64_t first_accept = ~0ull, last_comp = 0, gap = 0;
        std::vector<uint64_t> dbids;
        for (int call : calls) {
            const Agent::Request& request = ledger.request(call);
            expect_comp(env, request, STATUS_OK, "reduction after a flush");
            first_accept = std::min(first_accept, request.accept_cycle);
            last_comp = std::max(last_comp, request.done_cycle);
            dbids.push_back(request.dbid_cycle);
        }
        std::sort(dbids.begin(), dbids.end());
        for (size_t i = 1; i < dbids.size(); ++i) gap = std::max(gap, dbids[i] - dbids[i - 1]);
        const uint64_t chain = dbids.back() - dbids.front();
        worst_span = std::max(worst_span, last_comp - first_accept);
        worst_chain = std::max(worst_chain, chain);
        worst_gap = std::max(worst_gap, gap);
        env.report.info("round %d: first acceptance to last Comp %llu cycles, first DBID to the "
                        "last %llu cycles, at most %llu between DBIDs", round,
                        hex(last_comp - first_accept), hex(chain), hex(gap));
        expect_line(env, ledger, line, initial, read_line(env, line, READER, WAIT),
                    "after 32 reductions");
    }
    std::printf("reduce_rd5_after_flush: 32 reductions after a flush completed within %llu "
                "cycles of the first acceptance, their 32 DBIDs within %llu cycles, at most "
                "%llu cycles apart (limit %d)\n",
                hex(worst_span), hex(worst_chain), hex(worst_gap), RESPONSE_SOURCES);
    check(env, worst_gap <= static_cast<uint64_t>(RESPONSE_SOURCES), "DBIDs of the chain left up "
          "to %llu cycles apart, more than one turn of the %d response sources", hex(worst_gap),
          RESPONSE_SOURCES);
    flush_atomic_lines(env);
}

// directory eviction and flushes while a reduction waits

constexpr int HOLD = 1000000;

void hold(Env& env, uint64_t line) {
    for (auto& agent : env.agents) agent->snoop_delay_for_line[line] = HOLD;
}

void release(Env& env, uint64_t line) {
    for (auto& agent : env.agents) {
        agent->snoop_delay_for_line.erase(line);
        for (auto& out : agent->srsp_out)
            if (out.line == line && out.ready_at > env.now) out.ready_at = env.now;
        for (auto& out : agent->din_out)
            if (out.line == line && out.ready_at > env.now) out.ready_at = env.now;
    }
}

// A head reduction follows, by one to four cycles, the miss that evicts its line from the
// directory. Every other way of the set is held busy by a forward whose owner keeps its
// answer, so the line owned dirty by agent 3 is the only possible victim. The reduction's
// lookup finds the line in the victim buffer, waits, and looks up again.
void test_directory_eviction(Env& env) {
    env.random_arbitration = false;
    for (int round = 0; round < 4; ++round) {
        const int set = 1240 % SETS + 5 * round;
        std::vector<uint64_t> ways;
        for (int k = 0; k < WAYS; ++k) ways.push_back(line_in_set(set, k));
        for (int k = 0; k < WAYS; ++k) own(env, k % 16, ways[k], true, WAIT);
        const uint64_t target = ways[3];
        std::vector<std::pair<int, int>> forwards;
        int requester = 16;
        for (int k = 0; k < WAYS; ++k) {
            if (k == 3) continue;
            hold(env, ways[k]);
            env.agent(k % 16).forward_delay_for_line[ways[k]] = 0;
            forwards.push_back({requester, start(env, requester, REQ_READ_SHARED, ways[k])});
            ++requester;
        }
        for (auto [agent, handle] : forwards)
            env.run_until([&] { return env.agent(agent).request(handle).got_data; }, 4000,
                          "a forward served while its owner's answer is held");

        Ledger ledger(env);
        Polling polling(env, ledger);
        LineData expected = env.golden.get(target);
        const LineData data = random_operand(env.rng, AMO_CODE_ADD, true);
        apply(AMO_CODE_ADD, true, expected, data, full_mask());
        const int victims = env.model.victims;
        const int miss = start(env, 31, REQ_READ_SHARED, line_in_set(set, WAYS + 1));
        const int reduction = ledger.issue(33, target, AMO_CODE_ADD, true, data, full_mask(),
                                           env.now + 1 + static_cast<uint64_t>(round));
        wait_done(env, 31, miss, WAIT);
        env.run_until([&] { return ledger.done(reduction); }, WAIT, "the reduction");
        expect_comp(env, ledger.request(reduction), STATUS_OK,
                    "reduction behind the eviction of its line");
        check(env, env.model.victims == victims + 1, "round %d: %d victims, expected one",
              round, env.model.victims - victims);
        for (uint64_t way : ways) release(env, way);
        env.quiesce();
        const LineData seen = read_line(env, target, 34, WAIT);
        check(env, seen.bytes == expected.bytes, "round %d: the line reads %s, expected %s",
              round, hex_line(seen).c_str(), hex_line(expected).c_str());
    }
    flush_atomic_lines(env);
}

// A plain read behind a pinned reduction waits for it and then flushes the line, a
// reduction behind the read installs the line again, and a reduction that arrives while
// the line is being flushed waits and does the same.
void test_flush_while_waiting(Env& env) {
    env.random_arbitration = false;
    Lines lines;
    lines.base_set = 600;
    for (int round = 0; round < 4; ++round) {
        const uint64_t line = lines.fresh();
        Ledger ledger(env);
        Polling polling(env, ledger);
        const LineData initial = fresh_value(env, line, AMO_CODE_ADD, true);
        install(env, ledger, line);

        const int held = pinned(env, ledger, 5, line, 60 + 40 * round);
        wait_dbid(env, ledger, held, "the pinned reduction");
        const int reader = round % 2 ? 8 : 34;
        const int read = start(env, reader, round % 2 ? REQ_READ_SHARED : REQ_READ_NOSNP, line);
        const int behind = ledger.issue(6, line, AMO_CODE_ADD, true,
                                        random_operand(env.rng, AMO_CODE_ADD, true), full_mask(),
                                        env.now + 2);
        wait_done(env, reader, read, WAIT);
        env.run_until([&] { return ledger.all_done(); }, WAIT, "the reductions");
        const Agent::Request& pin = ledger.request(held);
        const Agent::Request& load = env.agent(reader).request(read);
        expect_comp(env, pin, STATUS_OK, "pinned reduction ahead of a plain read");
        expect_comp(env, ledger.request(behind), STATUS_OK, "reduction behind the read");
        check(env, load.data_cycle > operand_in(env, ledger, held), "round %d: the read got its data at "
              "cycle %llu, before the reduction ahead of it had its operand at %llu", round,
              hex(load.data_cycle), hex(operand_in(env, ledger, held)));
        LineData after_pin = initial;
        apply(AMO_CODE_ADD, true, after_pin, ledger.entry(held).data, full_mask());
        check(env, load.received.bytes == after_pin.bytes, "round %d: the read behind the pinned "
              "reduction returned %s, expected %s", round, hex_line(load.received).c_str(),
              hex_line(after_pin).c_str());
        check(env, env.agent(reader).state(line) == Agent::I, "round %d: the reader kept its "
              "copy after the reduction behind it", round);

        // a reduction 1 to 4 cycles behind a flush
        const uint64_t at = env.now + 4;
        IssueOptions flush;
        flush.not_before = at;
        const int flusher = start(env, 35, REQ_READ_NOSNP, line, flush);
        const int late = ledger.issue(7, line, AMO_CODE_ADD, true,
                                      random_operand(env.rng, AMO_CODE_ADD, true), full_mask(),
                                      at + 1 + static_cast<uint64_t>(round));
        wait_done(env, 35, flusher, WAIT);
        env.run_until([&] { return ledger.done(late); }, WAIT, "the reduction behind a flush");
        expect_comp(env, ledger.request(late), STATUS_OK, "reduction behind a flush");
        expect_line(env, ledger, line, initial, read_line(env, line, READER, WAIT), "after the flushes");
    }
    flush_atomic_lines(env);
}

// Every slot of the line cache is pinned, so a head reduction on a new line must wait
// for a pin to end before it installs, and its DBID comes after the first pinning
// operand. A head atomic on another new line finds no line it could evict, so its line
// is not installed: the merged line with the add applied goes to memory once, whole, and
// a later ReadNoSnp returns it without a flush. The pinned lines keep their slots, and
// only a line whose pin has ended is evicted for the head reduction.
void test_all_slots_pinned(Env& env) {
    env.random_arbitration = false;
    Lines lines;
    lines.base_set = 640;
    constexpr int ATOMIC_OFFSET = 16;
    constexpr uint64_t ATOMIC_OPERAND = 5;
    for (int round = 0; round < 2; ++round) {
        const bool posted = round == 1;
        Ledger ledger(env);
        Polling polling(env, ledger);
        std::map<uint64_t, LineData> starts;
        std::vector<uint64_t> cached;
        for (int k = 0; k < ALC_LINES; ++k) {
            cached.push_back(lines.fresh());
            starts[cached.back()] = fresh_value(env, cached.back(), AMO_CODE_ADD, true);
            install(env, ledger, cached.back(), k);
        }
        const uint64_t fresh = lines.fresh(), other = lines.fresh();
        starts[fresh] = fresh_value(env, fresh, AMO_CODE_ADD, true);
        LineData merged = fresh_value(env, other, AMO_CODE_ADD, true);
        const uint64_t old = word_of(merged, ATOMIC_OFFSET / WORD_BYTES);
        set_element(merged, ATOMIC_OFFSET / WORD_BYTES, true, old + ATOMIC_OPERAND);

        std::vector<int> pins;
        for (int k = 0; k < ALC_LINES; ++k)
            pins.push_back(pinned(env, ledger, k, cached[k], 300 + 10 * k));
        for (int call : pins) wait_dbid(env, ledger, call, "a pinning reduction");

        Writes writes(env);
        const uint64_t from = env.now;
        const int head = ledger.issue(20, fresh, AMO_CODE_ADD, true,
                                      random_operand(env.rng, AMO_CODE_ADD, true), full_mask());
        const int atomic = start(env, 21, REQ_ATOMIC, other,
                                 amo(AMO_CODE_ADD, true, posted, ATOMIC_OFFSET, ATOMIC_OPERAND));
        env.run_until([&] { return ledger.all_done() && env.agent(21).done(atomic); }, WAIT,
                      "every reduction and the atomic");
        env.quiesce();

        uint64_t first_operand = ~0ull;
        for (int call : pins) first_operand = std::min(first_operand, operand_in(env, ledger, call));
        const Agent::Request& request = ledger.request(head);
        expect_comp(env, request, STATUS_OK, "head reduction while every slot is pinned");
        check(env, request.dbid_cycle > first_operand, "round %d: the head reduction had its "
              "DBID at cycle %llu, before any pin could end (first operand at %llu)", round,
              hex(request.dbid_cycle), hex(first_operand));
        check(env, ledger.failed() == 0, "round %d: %d reductions failed", round, ledger.failed());

        // the atomic, not installed
        const Agent::Request& answer = env.agent(21).request(atomic);
        expect_ok(env, answer, "head atomic while every slot is pinned");
        if (!posted)
            check(env, answer.result == old, "round %d: the head atomic returned 0x%llx, "
                  "expected 0x%llx", round, hex(answer.result), hex(old));
        check(env, answer.done_cycle < first_operand, "round %d: the head atomic was answered "
              "at cycle %llu, after the first pinning operand at %llu, so it waited for a slot",
              round, hex(answer.done_cycle), hex(first_operand));
        const auto atomic_writes = writes.of(other, from);
        check(env, atomic_writes.size() == 1, "round %d: the head atomic's line was written %zu "
              "times, expected once", round, atomic_writes.size());
        for (const MemWrite* write : atomic_writes)
            check(env, write->strb == full_mask() && !write->data.poison[0] &&
                           !write->data.poison[1] && write->data.bytes == merged.bytes,
                  "round %d: the head atomic's line went to memory with strobes %08x/%08x, "
                  "poison %d/%d and %s, expected every strobe, no poison and %s", round,
                  write->strb[1], write->strb[0], write->data.poison[1], write->data.poison[0],
                  hex_line(write->data).c_str(), hex_line(merged).c_str());

        // the pinned lines kept their slots, and only one whose pin had ended left
        int evicted = 0;
        for (size_t k = 0; k < cached.size(); ++k) {
            for (const MemWrite* write : writes.of(cached[k], from)) {
                ++evicted;
                const LineData expected = ledger.expected(cached[k], starts[cached[k]]);
                check(env, write->cycle > operand_in(env, ledger, pins[k]), "round %d: line "
                      "0x%llx was written at cycle %llu, before its pinning operand at %llu",
                      round, hex(cached[k]), hex(write->cycle),
                      hex(operand_in(env, ledger, pins[k])));
                check(env, write->strb == full_mask() && write->data.bytes == expected.bytes,
                      "round %d: the evicted line 0x%llx went to memory as %s, expected %s",
                      round, hex(cached[k]), hex_line(write->data).c_str(),
                      hex_line(expected).c_str());
            }
        }
        check(env, evicted == 1, "round %d: %d of the pinned lines were written, expected the "
              "one victim of the head reduction", round, evicted);
        read_back(env, ledger, starts, "after the pins");

        // the atomic's line is in memory only
        const size_t before = writes.of(other).size();
        const LineData seen = read_line(env, other, READER, WAIT);
        check(env, writes.of(other).size() == before, "round %d: the ReadNoSnp of the head "
              "atomic's line flushed it", round);
        check(env, seen.bytes == merged.bytes && !seen.poison[0] && !seen.poison[1],
              "round %d: the head atomic's line reads back as %s, expected %s", round,
              hex_line(seen).c_str(), hex_line(merged).c_str());
    }
    flush_atomic_lines(env);
}

// quarantine while the operand is awaited

// Agent 4 sends a reduction on a cached line and loses its operand, and is then
// quarantined by an invalidation of another line that it never answers. The reduction
// ends with Comp status error within the settle bound of the quarantine, a reduction
// of agent 6 behind it executes, and the line holds only agent 6's operand.
void test_quarantine_requester(Env& env) {
    const uint32_t timeout = 100;
    env.check_irq = false;
    reg_write(env, REG_SNOOP_TIMEOUT, timeout);
    Lines lines;
    lines.base_set = 680;
    clear_counts(env);
    const int silent = 4;
    const uint64_t line = lines.fresh(), shared = lines.fresh();
    Ledger ledger(env);
    Polling polling(env, ledger);
    const LineData initial = fresh_value(env, line, AMO_CODE_ADD, true);
    install(env, ledger, line);
    share(env, {silent, 9}, shared, WAIT);

    const int lost = ledger.issue(silent, line, AMO_CODE_ADD, true,
                                  random_operand(env.rng, AMO_CODE_ADD, true), full_mask(), 0,
                                  0, 0);
    wait_dbid(env, ledger, lost, "the reduction whose operand is lost");
    const int behind = ledger.issue(6, line, AMO_CODE_ADD, true,
                                    random_operand(env.rng, AMO_CODE_ADD, true), full_mask());
    env.run(100);
    check(env, !ledger.done(behind), "the reduction behind one that waits for its operand "
          "completed");

    env.agent(silent).faults.lose_snoops(shared, 0, LAST_ATTEMPT);
    const int unique = complete(env, 10, REQ_READ_UNIQUE, shared, {}, 8 * timeout + 4000);
    check(env, env.agent(silent).quarantined, "agent %d never lost its last attempt", silent);
    env.run_until([&] { return ledger.all_done(); }, WAIT, "the reductions");
    const Agent::Request& request = ledger.request(lost);
    expect_comp(env, request, STATUS_ERROR, "reduction of the quarantined requester");
    const uint64_t expiry = env.agent(silent).quarantine_cycle + timeout;
    check(env, request.done_cycle > env.agent(silent).quarantine_cycle &&
                   request.done_cycle <= expiry + HomeModel::QUARANTINE_SETTLE_BOUND,
          "the reduction of the quarantined agent ended at cycle %llu, the quarantining "
          "timeout expired at %llu", hex(request.done_cycle), hex(expiry));
    expect_comp(env, ledger.request(behind), STATUS_OK, "reduction behind the quarantined one");
    check(env, ledger.request(behind).done_cycle >= request.done_cycle, "the reduction behind "
          "completed before the one ahead of it");
    (void)unique;

    expect_reduce_log(env, CAUSE_ABANDONED, silent, request.txn, line, "after the quarantine");
    expect_counts(env, 2, 1, "after the quarantine");
    expect_line(env, ledger, line, initial, read_line(env, line, READER, WAIT),
                "the line after the quarantine");
    release_agent(env, silent);
    flush_atomic_lines(env);
}

// A head reduction recalls a line that agent 5 holds dirty, and agent 5 loses every
// attempt of the recall, so this job quarantines it. The reduction gets Comp status
// poisoned without a DBID, no earlier than four timeouts after it was taken, the line is
// not installed and is written whole with WUSER on both beats, and it reads back poisoned.
void test_quarantine_owner(Env& env) {
    const uint32_t timeout = 100;
    env.check_irq = false;
    reg_write(env, REG_SNOOP_TIMEOUT, timeout);
    Lines lines;
    lines.base_set = 700;
    clear_counts(env);
    const int silent = 5;
    const uint64_t line = lines.fresh();
    own(env, silent, line, true, WAIT);
    env.agent(silent).faults.lose_snoops(line, 0, LAST_ATTEMPT);
    Ledger ledger(env);
    Polling polling(env, ledger);
    Writes writes(env);
    const int call = ledger.issue(12, line, AMO_CODE_FADD, true,
                                  random_operand(env.rng, AMO_CODE_FADD, true), full_mask());
    env.run_until([&] { return ledger.done(call); }, 8 * timeout + 4000,
                  "the reduction whose recall is lost");
    const Agent::Request& request = ledger.request(call);
    check(env, env.agent(silent).quarantined, "agent %d never lost its last attempt", silent);
    expect_comp(env, request, STATUS_POISON, "head reduction whose recall was lost");
    check(env, request.dbid_cycle == 0, "the reduction on a lost line had a DBID");
    check(env, request.done_cycle - request.accept_cycle >= 4 * timeout, "the reduction "
          "completed %llu cycles after acceptance, before four timeouts",
          hex(request.done_cycle - request.accept_cycle));
    env.quiesce();
    const auto written = writes.of(line);
    check(env, written.size() == 1 && written.front()->data.poison[0] &&
                   written.front()->data.poison[1] && written.front()->strb == full_mask(),
          "the lost line was written %zu times, expected once whole with WUSER on both beats",
          written.size());
    const LineData seen = read_line(env, line, READER, WAIT);
    check(env, seen.poison[0] && seen.poison[1], "the line reads back with poison %d/%d",
          seen.poison[0], seen.poison[1]);
    expect_reduce_log(env, CAUSE_LINE_POISON, 12, request.txn, line, "after the lost recall");
    expect_counts(env, 0, 1, "after the lost recall");
    release_agent(env, silent);
}

// The watchdog ends a reduction whose operand never comes. It is one event, counted as a
// watchdog recovery of cause write data and as a failed reduction of cause 4.
void test_watchdog_operand(Env& env) {
    env.check_irq = false;
    const uint32_t period = 1000;
    reg_write(env, REG_WATCHDOG, period);
    Lines lines;
    lines.base_set = 720;
    clear_counts(env);
    const uint64_t line = lines.fresh();
    Ledger ledger(env);
    Polling polling(env, ledger);
    const LineData initial = fresh_value(env, line, AMO_CODE_ADD, true);
    install(env, ledger, line);
    const uint32_t watchdogs = reg_read(env, counter_offset(CNT_WATCHDOG));

    const int lost = ledger.issue(8, line, AMO_CODE_ADD, true,
                                  random_operand(env.rng, AMO_CODE_ADD, true), full_mask(), 0,
                                  0, 0);
    wait_dbid(env, ledger, lost, "the reduction whose operand is lost");
    const int behind = ledger.issue(9, line, AMO_CODE_ADD, true,
                                    random_operand(env.rng, AMO_CODE_ADD, true), full_mask());
    env.run_until([&] { return ledger.all_done(); }, 4 * period, "the watchdog's end");
    const Agent::Request& request = ledger.request(lost);
    expect_comp(env, request, STATUS_ERROR, "reduction whose operand never came");
    // The wait starts when the DBID is handed to the output arbitration, a few cycles
    // before it reaches the port, and the Comp follows the recovery through the operation
    // queue. Each is given 16 cycles here around the watchdog's window.
    const uint64_t waited = request.done_cycle - request.dbid_cycle;
    check(env, waited + 16 >= period && waited <= 2 * period + 16 + 16, "the watchdog ended "
          "the reduction %llu cycles after its DBID, with a period of %u", hex(waited), period);
    expect_comp(env, ledger.request(behind), STATUS_OK, "reduction behind the abandoned one");
    const uint32_t recovered = reg_read(env, counter_offset(CNT_WATCHDOG)) - watchdogs;
    check(env, recovered == 1, "WATCHDOG_COUNT rose by %u, expected one", recovered);
    const uint32_t log = reg_read(env, REG_RECOVERY_LOG);
    const uint32_t recovery = RasRegs::recovery_log(RECOVERY_WRITE_DATA, 8, request.home_id);
    check(env, (log & ~LOG_OVERFLOW) == recovery, "RECOVERY_LOG reads 0x%08x, expected 0x%08x "
          "for the reduction's write data", log, recovery);
    expect_reduce_log(env, CAUSE_ABANDONED, 8, request.txn, line, "after the watchdog");
    expect_counts(env, 2, 1, "after the watchdog");
    expect_line(env, ledger, line, initial, read_line(env, line, READER, WAIT), "after the watchdog");
}

// One-bit flips in the line cache's word RAMs while 16 agents reduce into four cached
// lines. Every flip is corrected, so every reduction succeeds, every line reads back as
// the reductions give it, and the correctable count is at least the number of flips.
void test_ram_flips(Env& env) {
    Lines lines;
    lines.base_set = 740;
    Ledger ledger(env);
    std::map<uint64_t, LineData> starts;
    std::vector<uint64_t> hot;
    {
        Polling polling(env, ledger);
        for (int k = 0; k < 4; ++k) {
            hot.push_back(lines.fresh());
            starts[hot.back()] = fresh_value(env, hot.back(), k % 2 ? AMO_CODE_ADD : AMO_CODE_XOR, true);
            install(env, ledger, hot.back());
        }
    }
    const uint32_t corrected = reg_read(env, counter_offset(CNT_ALC_CE));
    const uint32_t broken = reg_read(env, counter_offset(CNT_ALC_UE));
    const size_t applied = ram_flips.applied.size();
    std::vector<int> busy(16, -1);
    int armed = 0;
    {
        Polling polling(env, ledger);
        polling.also = [&] {
            for (int agent = 0; agent < 16; ++agent) {
                if (busy[agent] >= 0 && !ledger.done(busy[agent])) continue;
                const uint64_t line = hot[static_cast<size_t>(agent) % hot.size()];
                const int op = (agent % hot.size()) % 2 ? AMO_CODE_ADD : AMO_CODE_XOR;
                busy[agent] = ledger.issue(agent, line, op, true,
                                           random_operand(env.rng, op, true), full_mask());
            }
            if (env.now % 40 == 0 && ram_flips.targets.empty()) {
                const int word = env.rng.range(0, LINE_WORDS - 1);
                ram_flips.targets.push_back({RAM_ALC_WORD0 + word, RAM_ALC_WORD0 + word, -1,
                                             env.rng.range(0, 63)});
                ++armed;
            }
        };
        env.run(4000);
        polling.also = nullptr;
        ram_flips.targets.clear();
        env.run_until([&] { return ledger.all_done(); }, WAIT, "the last reductions");
    }
    const size_t flips = ram_flips.applied.size() - applied;
    env.run(40);
    const uint32_t seen = reg_read(env, counter_offset(CNT_ALC_CE)) - corrected;
    const uint32_t uncorrectable = reg_read(env, counter_offset(CNT_ALC_UE)) - broken;
    env.report.info("%d flips armed, %zu applied, ALC_CE_COUNT rose by %u, %zu reductions",
                    armed, flips, seen, ledger.size());
    check(env, flips >= 20, "only %zu flips landed in the line cache", flips);
    check(env, seen >= flips, "%zu one-bit flips, ALC_CE_COUNT rose by only %u", flips, seen);
    check(env, uncorrectable == 0, "ALC_UE_COUNT rose by %u under one-bit flips", uncorrectable);
    check(env, ledger.failed() == 0, "%d of %zu reductions failed", ledger.failed(),
          ledger.size());
    read_back(env, ledger, starts, "after the flips");
    flush_atomic_lines(env);
}

}  // namespace

}  // namespace lhn::reduce

namespace lhn {

std::vector<TestCase> reduce_rd_tests() {
    using namespace reduce;
    return {
        {"reduce_rd1_victim_w_held", 1, 100000, test_rd1_victim_w_held},
        {"reduce_rd2_pinned_double_flip", 1, 60000, test_rd2_pinned_double_flip},
        {"reduce_rd3_scalar_then_reduce_int", 1, 60000,
         [](Env& env) { rd3(env, AMO_CODE_ADD, true, true); }},
        {"reduce_rd3_scalar_then_reduce_fp64", 1, 60000,
         [](Env& env) { rd3(env, AMO_CODE_FADD, true, true); }, true},
        {"reduce_rd3_scalar_then_reduce_fp32", 1, 60000,
         [](Env& env) { rd3(env, AMO_CODE_FADD, false, true); }, true},
        {"reduce_rd3_reduce_then_scalar_int", 1, 60000,
         [](Env& env) { rd3(env, AMO_CODE_ADD, true, false); }},
        {"reduce_rd3_reduce_then_scalar_fp64", 1, 60000,
         [](Env& env) { rd3(env, AMO_CODE_FADD, true, false); }, true},
        {"reduce_rd3_reduce_then_scalar_fp32", 1, 60000,
         [](Env& env) { rd3(env, AMO_CODE_FADD, false, false); }, true},
        {"reduce_rd3_sync_after_reduce", 1, 60000, test_rd3_sync_after_reduce},
        {"reduce_rd4_after_victim_choice", 1, 150000, test_rd4_after_victim_choice},
        {"reduce_rd5_after_flush", 1, 60000, test_rd5_after_flush},
        {"reduce_directory_eviction", 1, 100000, test_directory_eviction},
        {"reduce_flush_while_waiting", 1, 60000, test_flush_while_waiting},
        {"reduce_all_slots_pinned", 1, 60000, test_all_slots_pinned},
        {"reduce_requester_quarantined_in_chain", 1, 60000, test_quarantine_requester},
        {"reduce_owner_quarantined_head", 1, 60000, test_quarantine_owner},
        {"reduce_watchdog_in_chain", 1, 60000, test_watchdog_operand},
        {"reduce_ram_flips", 1, 60000, test_ram_flips},
    };
}

}  // namespace lhn
