// Snoop fan-out, quiet counters and RAM errors of the line buffers and the line cache
#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>

#include "amo_ref.h"
#include "flip_plan.h"
#include "ram_flip.h"
#include "test_steps.h"

namespace lhn {

namespace {

using namespace steps;

// RAM instance IDs of the flip hook and the widths of their words
constexpr int RAM_LB_BEAT0 = 4;
constexpr int RAM_ALC_WORD0 = 8;
constexpr int LB_RAM_BITS = 256 + 4 * 8;
constexpr int ALC_RAM_BITS = 64 + 8;
constexpr int WORD_BITS = 64;
constexpr int WORD_BYTES = 8;
constexpr int LINE_WORDS = LINE_BYTES / WORD_BYTES;

// SECDED over 64 data bits, an extended Hamming code. Data bit i takes the i-th codeword
// position, counting from 3, that is not a power of two. The syndrome holds the XOR of
// the flipped positions in bits 6:0 and the overall parity mismatch in bit 7. A RAM word
// holds the check bits above the data, so RAM bits 63:0 are data bits 63:0.
int code_position(int data_bit) {
    int position = 2;
    for (int placed = -1; placed < data_bit;) {
        ++position;
        if (position & (position - 1)) ++placed;
    }
    return position;
}

uint32_t syndrome_of(const std::vector<int>& data_bits) {
    uint32_t hamming = 0;
    for (int bit : data_bits) hamming ^= static_cast<uint32_t>(code_position(bit));
    return (data_bits.size() % 2 ? 0x80u : 0u) | hamming;
}

uint32_t lb_log(bool uncorrectable, bool line_cache, uint32_t syndrome, int index) {
    return LOG_VALID | (uncorrectable ? 2u : 0u) | (line_cache ? 4u : 0u) |
           ((syndrome & 0xffu) << 8) | ((static_cast<uint32_t>(index) & 0x7fu) << 16);
}

// Reads of every RAM word seen by the flip hook. The repeat call after a flip belongs
// to the same read.
class RamReads {
public:
    explicit RamReads(Env& env) : env_(env) {
        ram_flips.on_call = [this](int ram, int addr, int) {
            if (ram == last_ram_ && addr == last_addr_ && env_.now == last_cycle_) return;
            last_ram_ = ram;
            last_addr_ = addr;
            last_cycle_ = env_.now;
            cycles_[{ram, addr}].push_back(env_.now);
        };
    }
    ~RamReads() { ram_flips.on_call = nullptr; }

    int since(int ram, int addr, uint64_t cycle) const {
        auto it = cycles_.find({ram, addr});
        if (it == cycles_.end()) return 0;
        return static_cast<int>(std::count_if(it->second.begin(), it->second.end(),
                                              [cycle](uint64_t at) { return at >= cycle; }));
    }

private:
    Env& env_;
    int last_ram_ = -1, last_addr_ = -1;
    uint64_t last_cycle_ = ~0ull;
    std::map<std::pair<int, int>, std::vector<uint64_t>> cycles_;
};

// memory writes as the memory model takes them, passed on to the home model
class MemoryWrites {
public:
    explicit MemoryWrites(Env& env) : env_(env), previous_(env.ddr.on_write) {
        env_.ddr.on_write = [this](const MemWrite& write) {
            writes_.push_back(write);
            previous_(write);
        };
    }
    ~MemoryWrites() { env_.ddr.on_write = previous_; }

    std::vector<MemWrite> of(uint64_t line, uint64_t from_cycle) const {
        std::vector<MemWrite> found;
        for (const MemWrite& write : writes_)
            if (write.line == line && write.cycle >= from_cycle) found.push_back(write);
        return found;
    }

private:
    Env& env_;
    std::function<void(const MemWrite&)> previous_;
    std::vector<MemWrite> writes_;
};

uint64_t word_of(const LineData& data, int word) {
    uint64_t value = 0;
    for (int i = WORD_BYTES - 1; i >= 0; --i) value = (value << 8) | data.bytes[word * WORD_BYTES + i];
    return value;
}

const Agent::Request& atomic(Env& env, int agent, uint64_t line, const IssueOptions& options) {
    return env.agent(agent).request(complete(env, agent, REQ_ATOMIC, line, options));
}

// installs a line in the line cache and runs hot atomics on every word of it
void install_hot(Env& env, uint64_t line) {
    const auto& first = atomic(env, 0, line, amo(AMO_CODE_ADD, true, false, 0, 1));
    expect_status(env, first, STATUS_OK, "installing atomic");
    check(env, env.model.line_cached(line), "line 0x%llx was not installed", hex(line));
    std::vector<std::pair<int, int>> handles;
    for (int k = 0; k < 24; ++k) {
        const int agent = 1 + k;
        handles.push_back({agent, start(env, agent, REQ_ATOMIC, line,
                                        amo(k % 3 ? AMO_CODE_ADD : AMO_CODE_XOR, true, k % 2,
                                            WORD_BYTES * (k % LINE_WORDS), 0x101ull * (k + 1)))});
    }
    for (auto [agent, handle] : handles) {
        wait_done(env, agent, handle);
        expect_status(env, env.agent(agent).request(handle), STATUS_OK, "hot atomic");
    }
    env.quiesce();
    check(env, env.model.line_cached(line), "line 0x%llx left the line cache", hex(line));
}

// other lines in the line cache, so the line under test takes another slot
void install_others(Env& env, Lines& lines, int count) {
    for (int k = 0; k < count; ++k) {
        const uint64_t other = lines.fresh();
        expect_status(env, atomic(env, 30, other, amo(AMO_CODE_ADD, true, false, 8, 2)),
                      STATUS_OK, "installing atomic");
    }
}

// snoop fan-out

constexpr int FANOUT_ROUNDS = 4;
constexpr int FANOUT_LINES = 6;
constexpr int FANOUT_SHARERS = 12;

struct FanoutJob {
    uint64_t line = 0;
    std::vector<int> sharers;
    int requester = 0;
    int op = 0;
    int handle = -1;
};

// Several invalidation fan-outs at once while the snoop channel runs out of credits in
// bursts. A snoop that waits for a credit must leave exactly once.
void test_snoop_fanout_backpressure(Env& env) {
    Lines lines;
    lines.base_set = 600;
    Fabric& fabric = env.snp_fabric;
    uint64_t starved = 0;
    for (int round = 0; round < FANOUT_ROUNDS; ++round) {
        std::vector<FanoutJob> jobs(FANOUT_LINES);
        for (int j = 0; j < FANOUT_LINES; ++j) {
            FanoutJob& job = jobs[j];
            job.line = lines.fresh();
            const int base = (5 * j + 7 * round) % COHERENT_AGENTS;
            for (int s = 0; s < FANOUT_SHARERS; ++s)
                job.sharers.push_back((base + s) % COHERENT_AGENTS);
            job.op = j % 2 ? REQ_CLEAN_UNIQUE : REQ_READ_UNIQUE;
            job.requester = job.op == REQ_CLEAN_UNIQUE
                                ? job.sharers[3]
                                : (base + FANOUT_SHARERS + round) % COHERENT_AGENTS;
            share(env, job.sharers, job.line);
        }
        env.quiesce();

        std::vector<size_t> marks;
        for (auto& agent : env.agents) marks.push_back(agent->snoops_seen.size());
        const uint64_t starved_before = fabric.zero_credit_cycles;

        // the first snoops use up the credits, the rest wait behind them
        fabric.withheld_until = env.now + 40;
        fabric.withhold_chance = 0.05;
        fabric.withhold_min = 8;
        fabric.withhold_max = 60;
        for (FanoutJob& job : jobs) job.handle = start(env, job.requester, job.op, job.line);
        for (FanoutJob& job : jobs) wait_done(env, job.requester, job.handle, 20000);
        fabric.withhold_chance = 0.0;
        env.quiesce();
        starved += fabric.zero_credit_cycles - starved_before;

        for (const FanoutJob& job : jobs) {
            std::set<int> owners;
            for (int agent = 0; agent < AGENTS; ++agent) {
                int count = 0;
                const auto& snoops = env.agent(agent).snoops_seen;
                for (size_t i = marks[agent]; i < snoops.size(); ++i) {
                    const Snp& snp = snoops[i];
                    if (snp.line != job.line) continue;
                    ++count;
                    owners.insert(snp.owner);
                    check(env, snp.op == SNP_INVALIDATE && snp.attempt == 0,
                          "round %d line 0x%llx: agent %d got %s attempt %d, expected "
                          "Invalidate attempt 0", round, hex(job.line), agent,
                          snp_op_name(snp.op), snp.attempt);
                }
                const bool target =
                    agent != job.requester &&
                    std::find(job.sharers.begin(), job.sharers.end(), agent) != job.sharers.end();
                check(env, count == (target ? 1 : 0), "round %d %s of line 0x%llx: agent %d got "
                      "%d snoops, expected %d", round, req_op_name(job.op), hex(job.line), agent,
                      count, target ? 1 : 0);
            }
            check(env, owners.size() == 1, "round %d line 0x%llx: snoops carried %zu home IDs",
                  round, hex(job.line), owners.size());

            const auto& request = env.agent(job.requester).request(job.handle);
            check(env, request.status == STATUS_OK, "round %d %s of line 0x%llx: status %d",
                  round, req_op_name(job.op), hex(job.line), request.status);
            if (job.op == REQ_CLEAN_UNIQUE)
                check(env, !request.got_data && request.grant == GRANT_E,
                      "CleanUnique of a sharer ended with %s grant %s", request.got_data ?
                      "data" : "Comp", grant_name(request.grant));
            else
                check(env, request.got_data && request.grant == GRANT_E,
                      "ReadUnique of a shared line ended without data in E");
            expect_state(env, job.requester, job.line, Agent::E);
            for (int sharer : job.sharers)
                if (sharer != job.requester) expect_state(env, sharer, job.line, Agent::I);
        }
    }
    expect_rows(env, {"ReadUnique/S/R-not-in-P/others", "CleanUnique/S/R-in-P/others"});
    env.report.info("snoop channel without credits for %llu cycles", hex(starved));
    check(env, starved >= 200, "the snoop channel ran out of credits for only %llu cycles",
          hex(starved));

    // a snoop recovered by a resend would pass the data checks, so none may have happened
    expect_registers(env, "after the fan-outs");
    check(env, env.regs.counter(CNT_SNOOP_TIMEOUT) == 0 && env.regs.counter(CNT_RESEND) == 0,
          "the model saw %u snoop timeouts and %u resends", env.regs.counter(CNT_SNOOP_TIMEOUT),
          env.regs.counter(CNT_RESEND));
}

// RAS counters under error-free traffic

void test_ras_counters_quiet(Env& env) {
    Lines lines;
    lines.base_set = 700;

    // reads from memory, forwards of dirty lines, writebacks and Evicts
    const uint64_t forwarded = lines.fresh(), taken = lines.fresh();
    own(env, 0, forwarded, true);
    complete(env, 1, REQ_READ_SHARED, forwarded);
    own(env, 2, taken, true);
    complete(env, 3, REQ_READ_UNIQUE, taken);
    const uint64_t full = lines.fresh(), partial = lines.fresh(), clean = lines.fresh();
    own(env, 4, full, true);
    complete(env, 4, REQ_WRITEBACK_FULL, full);
    own(env, 5, partial, false);
    env.agent(5).store(partial, 40, {1, 2, 3});
    complete(env, 5, REQ_WRITEBACK_PARTIAL, partial);
    own(env, 6, clean, false);
    complete(env, 6, REQ_EVICT, clean);

    // invalidations, a recall for a non-coherent read, a partial non-coherent write
    const uint64_t shared = lines.fresh(), recalled = lines.fresh(), written = lines.fresh();
    share(env, {7, 8, 9, 10}, shared);
    complete(env, 8, REQ_CLEAN_UNIQUE, shared);
    own(env, 11, recalled, true);
    complete(env, COHERENT_AGENTS, REQ_READ_NOSNP, recalled);
    complete(env, COHERENT_AGENTS + 1, REQ_WRITE_NOSNP, written,
             partial_write(env, 0x0f0f00ffu, 0x80000001u));
    complete(env, COHERENT_AGENTS + 2, REQ_READ_NOSNP, written);

    // atomics: a recall for one, a hot line in the line cache, a flush by a read
    const uint64_t owned = lines.fresh(), hot = lines.fresh();
    own(env, 12, owned, true);
    atomic(env, 13, owned, amo(AMO_CODE_UMAX, true, false, 16, 0x55));
    install_hot(env, hot);
    complete(env, 14, REQ_READ_SHARED, hot);
    expect_rows(env, {"ReadShared/O/other", "ReadUnique/O/other", "WriteBackFull/O",
                      "WriteBackPartial/O", "CleanUnique/S/R-in-P/others", "ReadNoSnp/O/other",
                      "WriteNoSnp/I"});

    // then random traffic with atomics
    static std::vector<uint64_t> footprint, atomic_lines;
    footprint.clear();
    atomic_lines.clear();
    for (int s = 0; s < 32; ++s)
        for (int k = 0; k < 6; ++k) footprint.push_back(line_in_set((900 + 31 * s) % SETS, k));
    for (int k = 0; k < 12; ++k) atomic_lines.push_back(footprint[(k * 53) % footprint.size()]);
    for (int index = 0; index < AGENTS; ++index) {
        Traffic& traffic = env.agent(index).traffic;
        traffic.enabled = true;
        traffic.lines = &footprint;
        traffic.hot = &atomic_lines;
        traffic.atomic_lines = &atomic_lines;
        traffic.hot_share = 0.2;
        traffic.rate = index < COHERENT_AGENTS ? 0.05 : 0.03;
        traffic.max_outstanding = 3;
        traffic.capacity = 24;
        traffic.atomic_share = 0.2;
    }
    env.run(12000);
    flush_atomic_lines(env);
    print_stats(env);

    // nothing but retries may have been counted, and every register must agree
    for (int k = 0; k < COUNTERS; ++k)
        if (k != CNT_RETRY)
            check(env, env.regs.counter(k) == 0, "the register model counted %u events of "
                  "counter %d in error-free traffic", env.regs.counter(k), k);
    check(env, env.regs.read(REG_IRQ_STATUS) == 0, "the register model raised IRQ_STATUS 0x%05x",
          env.regs.read(REG_IRQ_STATUS));
    expect_registers(env, "after error-free traffic");
    for (int offset : {REG_DIR_ERR_LOG, REG_LB_ERR_LOG, REG_REQ_ERR_LOG, REG_ANSWER_ERR_LOG,
                       REG_AXI_ERR_LOG, REG_RECOVERY_LOG})
        check(env, (reg_read(env, offset) & LOG_VALID) == 0, "%s is valid after error-free "
              "traffic", find_register(offset)->name.c_str());
    check(env, !env.irq, "irq is high after error-free traffic");
}

// line-buffer correctable errors

constexpr int LB_FLIPS = 6;

// CleanUniques whose invalidation acks come late hold trackers, so the request after
// them gets another home ID
std::vector<std::pair<int, int>> hold_trackers(Env& env, Lines& lines, int count) {
    std::vector<uint64_t> held;
    for (int k = 0; k < count; ++k) {
        held.push_back(lines.fresh());
        share(env, {20 + k, 26 + k}, held.back());
        env.agent(26 + k).snoop_delay_for_line[held.back()] = 300;
    }
    env.quiesce();
    std::vector<std::pair<int, int>> handles;
    for (int k = 0; k < count; ++k)
        handles.push_back({20 + k, start(env, 20 + k, REQ_CLEAN_UNIQUE, held[k])});
    env.run(40);
    return handles;
}

// Each flip lands in the one read of a beat: the data sent for a ReadNoSnp from memory,
// or the write data of a writeback on its way to memory. A ReadNoSnp takes no line block,
// so the home ID of its data names its line buffer.
void test_linebuf_correctable_exact(Env& env) {
    Lines lines;
    lines.base_set = 800;
    RamReads reads(env);
    for (int i = 0; i < LB_FLIPS; ++i) {
        const uint64_t line = lines.fresh();
        const int beat = i % 2, bit = (7 + 13 * i) % WORD_BITS, agent = 3 * i;
        const bool writeback = i >= LB_FLIPS - 2;
        if (writeback) {
            own(env, agent, line, false);
            env.agent(agent).store(line, beat * BEAT_BYTES, {0x5a, 0xa5});
            env.quiesce();
        }

        const auto holders = hold_trackers(env, lines, i);
        const size_t applied = ram_flips.applied.size();
        const uint64_t armed = env.now;
        ram_flips.targets.push_back({RAM_LB_BEAT0 + beat, RAM_LB_BEAT0 + beat, -1, bit});
        const int handle =
            complete(env, agent, writeback ? REQ_WRITEBACK_FULL : REQ_READ_NOSNP, line);
        for (auto [holder, held] : holders) wait_done(env, holder, held);
        env.quiesce();
        if (ram_flips.applied.size() != applied + 1) {
            ram_flips.targets.clear();
            check(env, false, "flip %d in line-buffer beat %d was never read", i, beat);
            continue;
        }
        const RamFlips::Applied& hit = ram_flips.applied.back();
        const int home_id = env.agent(agent).request(handle).home_id;
        check(env, hit.width == LB_RAM_BITS, "line-buffer beat RAM is %d bits wide, expected %d",
              hit.width, LB_RAM_BITS);
        env.report.info("flip %d: %s home ID %d, bit %d of beat %d in line buffer %d, %d reads "
                        "of it since", i, writeback ? "WriteBackFull" : "ReadNoSnp", home_id,
                        bit, beat, hit.addr, reads.since(hit.ram, hit.addr, armed));
        check(env, hit.addr == home_id, "flip %d landed in line buffer %d, the request had home "
              "ID %d", i, hit.addr, home_id);

        env.regs.count(CNT_LB_CE);
        env.regs.raise(IRQ_LB_CE);
        env.regs.log(REG_LB_ERR_LOG, lb_log(false, false, syndrome_of({bit}), home_id));
    }
    expect_registers(env, "after the line-buffer flips");
    const uint32_t log = reg_read(env, REG_LB_ERR_LOG);
    check(env, (log & 0x7u) == LOG_VALID && ((log >> 8) & 0xffu) == syndrome_of({7}),
          "LB_ERR_LOG 0x%08x does not hold the first correctable error, syndrome 0x%02x",
          log, syndrome_of({7}));
}

// line-cache RAM errors

constexpr uint32_t LB_LOG_INDEX = 0x007f0000u;

// A one-bit flip in one word of a hot cached line, read by an add. Other lines are
// installed first so the line takes a later slot. Returns that slot.
int correctable_cache_flip(Env& env, int base_set, int others, int word, int bit) {
    Lines lines;
    lines.base_set = base_set;
    RamReads reads(env);
    install_others(env, lines, others);
    const uint64_t line = lines.fresh();
    install_hot(env, line);

    const uint64_t operand = 0x0123456789abcdefull;
    const uint64_t old = word_of(env.golden.get(line), word);
    const size_t applied = ram_flips.applied.size();
    const uint64_t armed = env.now;
    ram_flips.targets.push_back({RAM_ALC_WORD0 + word, RAM_ALC_WORD0 + word, -1, bit});
    const auto& request = atomic(env, 20, line, amo(AMO_CODE_ADD, true, false, WORD_BYTES * word,
                                                    operand));
    env.quiesce();
    expect_status(env, request, STATUS_OK, "add on the flipped word");
    check(env, request.result == old, "add on the flipped word returned 0x%llx, expected 0x%llx",
          hex(request.result), hex(old));
    if (ram_flips.applied.size() != applied + 1) {
        ram_flips.targets.clear();
        throw TestAbort("the flipped line-cache word was never read");
    }
    const RamFlips::Applied& hit = ram_flips.applied.back();
    check(env, hit.width == ALC_RAM_BITS, "line-cache word RAM is %d bits wide, expected %d",
          hit.width, ALC_RAM_BITS);
    const int slot = hit.addr;
    env.report.info("bit %d of word %d in line-cache slot %d, read %d times since, by an add "
                    "with home ID %d", bit, word, slot, reads.since(hit.ram, slot, armed),
                    request.home_id);

    // the add rewrote the word, so later reads find no error
    env.regs.count(CNT_ALC_CE);
    env.regs.raise(IRQ_LB_CE);
    env.regs.log(REG_LB_ERR_LOG, lb_log(false, true, syndrome_of({bit}), slot));
    const auto& again = atomic(env, 21, line, amo(AMO_CODE_OR, true, false, WORD_BYTES * word, 0));
    expect_status(env, again, STATUS_OK, "read-back of the corrected word");
    check(env, again.result == old + operand, "the corrected word reads 0x%llx, expected 0x%llx",
          hex(again.result), hex(old + operand));
    return slot;
}

void test_alc_ram_correctable_logged(Env& env) {
    const int bit = 37;
    correctable_cache_flip(env, 820, 3, 5, bit);
    env.regs.set_dont_care(REG_LB_ERR_LOG, LB_LOG_INDEX);
    expect_registers(env, "after the line-cache correctable error");
    const uint32_t log = reg_read(env, REG_LB_ERR_LOG);
    check(env, (log & 0x7u) == (LOG_VALID | 4u) && ((log >> 8) & 0xffu) == syndrome_of({bit}),
          "LB_ERR_LOG 0x%08x, expected valid, line cache, syndrome 0x%02x", log,
          syndrome_of({bit}));
    flush_atomic_lines(env);
    expect_registers(env, "after the flush");
}

// The line index of a line-cache error is the slot, the row of the word RAMs.
void test_alc_ram_error_slot_logged(Env& env) {
    const int slot = correctable_cache_flip(env, 830, 6, 1, 50);
    expect_registers(env, "after the line-cache correctable error");
    const uint32_t log = reg_read(env, REG_LB_ERR_LOG);
    check(env, static_cast<int>((log & LB_LOG_INDEX) >> 16) == slot, "LB_ERR_LOG 0x%08x names "
          "line %u, the error was in line-cache slot %d", log, (log & LB_LOG_INDEX) >> 16, slot);
    flush_atomic_lines(env);
}

struct QueuedAtomic {
    int agent;
    int word;
    int op;
    bool posted;
    int handle = -1;
};

// A burst of atomics on a cached line meets a two-bit error in one of its words. The
// error poisons that word's beat: the first atomic to read the word and every later one
// on the beat fail, the others complete, and the line leaves the cache with the beat
// poisoned. Where the burst splits into queued atomics and those served from memory
// depends on the pipeline, so the model finds it from the memory reads.
void test_alc_ram_uncorrectable_drops_line(Env& env) {
    env.check_irq = false;
    flip_plans.clock = &env.now;
    Lines lines;
    lines.base_set = 840;
    RamReads reads(env);
    MemoryWrites writes(env);
    install_others(env, lines, 5);
    const uint64_t line = lines.fresh();
    install_hot(env, line);

    const int bad_word = 2, bad_beat = bad_word * WORD_BYTES / BEAT_BYTES;
    const std::vector<int> bits = {11, 40};
    FlipPlan plan;
    plan.ram = RAM_ALC_WORD0 + bad_word;
    plan.addr = -1;
    plan.bits = bits;
    const size_t finished = flip_plans.finished.size();
    flip_plans.plans.push_back(plan);
    env.model.cache_ram_error(line, bad_word);

    std::vector<QueuedAtomic> queued = {
        {4, 1, AMO_CODE_ADD, false},  {5, 5, AMO_CODE_ADD, false},
        {6, bad_word, AMO_CODE_ADD, false}, {7, bad_word, AMO_CODE_SWAP, false},
        {8, 6, AMO_CODE_XOR, true},   {9, 3, AMO_CODE_ADD, false},
        {10, bad_word, AMO_CODE_OR, true}, {11, 7, AMO_CODE_UMAX, false},
        {12, 0, AMO_CODE_ADD, false}, {13, 1, AMO_CODE_ADD, true},
    };
    const uint64_t armed = env.now;
    const int served_before = env.model.atomics_after_drop;
    const uint64_t issue_at = env.now + 4;
    for (QueuedAtomic& op : queued) {
        IssueOptions options = amo(op.op, true, op.posted, WORD_BYTES * op.word,
                                   0x1000ull + static_cast<uint64_t>(op.agent));
        options.not_before = issue_at;
        op.handle = start(env, op.agent, REQ_ATOMIC, line, options);
    }
    for (const QueuedAtomic& op : queued) wait_done(env, op.agent, op.handle);
    const uint64_t completed = env.now;

    if (flip_plans.finished.size() != finished + 1) {
        flip_plans.plans.clear();
        throw TestAbort("the word with the planted error was never read");
    }
    const FlipPlan& hit = flip_plans.finished.back();
    check(env, hit.one_read() && hit.width == ALC_RAM_BITS, "the two flips went to %s of a "
          "%d-bit word", hit.one_read() ? "one read" : "two reads", hit.width);
    const int slot = hit.addr;

    // expected status in acceptance order: the first atomic on the word finds the error,
    // and from then on its beat is poisoned
    std::vector<const QueuedAtomic*> order;
    for (const QueuedAtomic& op : queued) order.push_back(&op);
    std::sort(order.begin(), order.end(), [&](const QueuedAtomic* a, const QueuedAtomic* b) {
        return env.agent(a->agent).request(a->handle).accept_cycle <
               env.agent(b->agent).request(b->handle).accept_cycle;
    });
    bool poisoned = false;
    int queued_failed = 0, queued_good = 0;
    for (const QueuedAtomic* op : order) {
        const auto& request = env.agent(op->agent).request(op->handle);
        const bool first = op->word == bad_word && !poisoned;
        if (first)
            env.report.info("the first atomic on word %d has home ID %d", bad_word,
                            request.home_id);
        if (op->word == bad_word) poisoned = true;
        const bool fails = poisoned && op->word * WORD_BYTES / BEAT_BYTES == bad_beat;
        char what[80];
        std::snprintf(what, sizeof what, "%s on word %d from agent %d", amo_op_name(op->op),
                      op->word, op->agent);
        expect_status(env, request, fails ? STATUS_ERROR : STATUS_OK, what);

        // queued behind the failing atomic, so finished in the cache before the drop
        if (!poisoned || first) continue;
        for (const auto& record : env.model.atomics)
            if (record.agent == op->agent && record.accept_cycle >= armed && record.from_cache)
                ++(fails ? queued_failed : queued_good);
    }
    env.report.info("%d atomics on the poisoned beat and %d on the other finished in the "
                    "cache after the error", queued_failed, queued_good);
    check(env, queued_failed > 0 && queued_good > 0, "the burst left no queued atomic behind "
          "the failing one on %s, so that case went untested",
          queued_failed ? "the good beat" : "the poisoned beat");

    // The line is written to memory and dropped without waiting for another request.
    // Atomics that had not reached the operation queue when the error was found read the
    // line from memory after that write, and each writes it back whole with the poison.
    env.run(200);
    const int from_memory = env.model.atomics_after_drop - served_before;
    env.report.info("%d atomics finished in the line cache, %d were served from memory after "
                    "the drop", static_cast<int>(queued.size()) - from_memory, from_memory);
    const std::vector<MemWrite> dropped = writes.of(line, armed);
    check(env, static_cast<int>(dropped.size()) == 1 + from_memory, "%zu memory writes of the "
          "line after the error, expected the drop and %d of atomics served from memory",
          dropped.size(), from_memory);
    for (size_t i = 0; i < dropped.size(); ++i) {
        const MemWrite& write = dropped[i];
        const char* what = i == 0 ? "the dropped line" : "a merged line after the drop";
        check(env, write.strb == full_mask(), "%s was written with strobes %08x/%08x", what,
              write.strb[0], write.strb[1]);
        check(env, write.data.poison[bad_beat] && !write.data.poison[1 - bad_beat],
              "%s was written with WUSER %d/%d, expected beat %d poisoned", what,
              write.data.poison[0], write.data.poison[1], bad_beat);
    }
    if (!dropped.empty())
        check(env, dropped.back().data.beat(1 - bad_beat) ==
                       env.golden.get(line).beat(1 - bad_beat),
              "the good beat of the last write of the line is not its last value");
    check(env, !env.model.line_cached(line), "the line is still in the line cache after the "
          "error");

    // a later request is served from memory and sees the poison
    const int reader = 20;
    const auto& read = env.agent(reader).request(complete(env, reader, REQ_READ_SHARED, line));
    check(env, read.received.poison[bad_beat] && !read.received.poison[1 - bad_beat],
          "the read after the error got poison %d/%d, expected beat %d only",
          read.received.poison[0], read.received.poison[1], bad_beat);
    check(env, writes.of(line, completed + 200).empty(), "the read flushed the line again");
    complete(env, reader, REQ_EVICT, line);
    flush_atomic_lines(env);

    // every read of the broken word found the error
    const int bad_reads = reads.since(hit.ram, slot, armed);
    env.report.info("two flips in word %d of line-cache slot %d, %d reads of it with the error",
                    bad_word, slot, bad_reads);
    for (int k = 0; k < bad_reads; ++k) {
        env.regs.count(CNT_ALC_UE);
        env.regs.raise(IRQ_ALC_UE);
        env.regs.log(REG_LB_ERR_LOG, lb_log(true, true, syndrome_of(bits), slot));
    }
    env.regs.set_dont_care(REG_LB_ERR_LOG, LB_LOG_INDEX);
    expect_registers(env, "after the line-cache uncorrectable error");
    const uint32_t log = reg_read(env, REG_LB_ERR_LOG);
    check(env, (log & 0x7u) == (LOG_VALID | 6u) && ((log >> 8) & 0xffu) == syndrome_of(bits),
          "LB_ERR_LOG 0x%08x, expected valid, uncorrectable, line cache, syndrome 0x%02x", log,
          syndrome_of(bits));
}

// poison merge

constexpr int SLVERR = 2;
constexpr int ANSWER_LATE = 150;  // cycles, well past the memory beats

// The cycle at which the owner's recall answer was due to leave and the cycle at which
// the memory beats of the line ended, for one line.
class ArrivalOrder {
public:
    ArrivalOrder(Env& env, int owner, uint64_t line)
        : env_(env), previous_read_(env.ddr.on_read_done), previous_cycle_(env.on_cycle) {
        env_.ddr.on_read_done = [this, line](uint64_t read_line) {
            if (read_line == line && !memory) memory = env_.now;
            if (previous_read_) previous_read_(read_line);
        };
        env_.on_cycle = [this, owner, line] {
            for (const OutDin& out : env_.agent(owner).din_out)
                if (out.line == line && !answer) answer = out.ready_at;
            if (previous_cycle_) previous_cycle_();
        };
    }
    ~ArrivalOrder() {
        env_.ddr.on_read_done = previous_read_;
        env_.on_cycle = previous_cycle_;
    }

    uint64_t answer = 0;
    uint64_t memory = 0;

private:
    Env& env_;
    std::function<void(uint64_t)> previous_read_;
    std::function<void()> previous_cycle_;
};

struct MergeCase {
    bool atomic = false;
    bool full = false;  // the recall covers every byte of both beats
};

// A line owned dirty elsewhere, whose memory read returns SLVERR on both beats, is
// recalled for an atomic or a ReadNoSnp. With a full recall no memory byte survives, so
// the result is good. With a partial one the partly dirty beat keeps the read's poison.
// Odd rounds send the recall answer after the memory beats, even rounds before them. A
// ReadUnique on such a line is served by a forward and reads no memory, so the read case
// uses ReadNoSnp, whose recall and memory read run in parallel.
void poison_merge(Env& env, const MergeCase& merge) {
    env.check_irq = false;
    Lines lines;
    lines.base_set = merge.atomic ? 1900 : 1950;
    MemoryWrites writes(env);
    std::vector<uint64_t> good_lines;
    for (int round = 0; round < 4; ++round) {
        const bool late = round % 2;
        const int partial_beat = round < 2 ? 0 : 1;
        const int owner = round, requester = merge.atomic ? 10 + round : 32 + round;
        const uint64_t line = lines.fresh();
        own(env, owner, line, false);
        std::vector<uint8_t> bytes(LINE_BYTES);
        for (auto& byte : bytes) byte = static_cast<uint8_t>(env.rng.next());
        if (merge.full) {
            env.agent(owner).store(line, 0, bytes);
        } else {
            const int full_beat = 1 - partial_beat;
            env.agent(owner).store(line, full_beat * BEAT_BYTES,
                                   std::vector<uint8_t>(bytes.begin(), bytes.begin() + BEAT_BYTES));
            env.agent(owner).store(line, partial_beat * BEAT_BYTES + 3, {0x5a, 0xa5, 0x3c});
        }
        env.agent(owner).snoop_delay_for_line[line] = late ? ANSWER_LATE : 0;
        env.ddr.force_read_error(line, SLVERR, 3);
        const int errors_before = env.ddr.read_errors;
        const uint64_t start_cycle = env.now;
        const LineData before = env.golden.get(line);
        char what[120];
        std::snprintf(what, sizeof what, "round %d (%s recall, answer %s the memory beats)",
                      round, merge.full ? "full" : "partial", late ? "after" : "before");

        ArrivalOrder order(env, owner, line);
        if (merge.atomic) {
            // the operand lies in the partly dirty beat in rounds 0 and 1
            const int word = (round < 2 ? partial_beat : 1 - partial_beat) * 4 + 1;
            const auto& request =
                atomic(env, requester, line, amo(AMO_CODE_ADD, true, false, word * WORD_BYTES,
                                                 0x1111));
            const bool fails = !merge.full && round < 2;
            expect_status(env, request, fails ? STATUS_ERROR : STATUS_OK, what);
            if (!fails)
                check(env, request.result == word_of(before, word), "%s returned 0x%llx, the "
                      "word held 0x%llx", what, hex(request.result), hex(word_of(before, word)));
            check(env, env.model.line_cached(line) == merge.full, "%s: the line is %s the line "
                  "cache", what, env.model.line_cached(line) ? "in" : "not in");
        } else {
            const auto& request =
                env.agent(requester).request(complete(env, requester, REQ_READ_NOSNP, line));
            for (int beat = 0; beat < BEATS; ++beat) {
                const bool poisoned = !merge.full && beat == partial_beat;
                check(env, request.received.poison[beat] == poisoned, "%s: beat %d arrived with "
                      "poison %d, expected %d", what, beat, request.received.poison[beat],
                      poisoned);
            }
        }
        check(env, env.ddr.read_errors == errors_before + 1, "%s: the forced read error was "
              "not taken by the line's read", what);
        check(env, order.answer && order.memory && (order.answer > order.memory) == late,
              "%s: the answer was due at cycle %llu and the memory beats ended at %llu", what,
              hex(order.answer), hex(order.memory));

        // the merged line, or the recalled dirty bytes, written to memory
        env.run(100);
        const std::vector<MemWrite> written = writes.of(line, start_cycle);
        if (merge.atomic && merge.full) {
            check(env, written.empty(), "%s: %zu memory writes of a line that was installed",
                  what, written.size());
            good_lines.push_back(line);
        } else if (written.size() != 1) {
            check(env, false, "%s: %zu memory writes of the line, expected one", what,
                  written.size());
        } else {
            // recalled bytes carry their own poison, a whole failed line its merged poison
            for (int beat = 0; beat < BEATS; ++beat) {
                const bool poisoned = merge.atomic && !merge.full && beat == partial_beat;
                check(env, written[0].data.poison[beat] == poisoned, "%s: beat %d written with "
                      "WUSER %d, expected %d", what, beat, written[0].data.poison[beat],
                      poisoned);
            }
        }
        complete(env, 35, REQ_READ_NOSNP, line);
    }
    if (!merge.atomic) return;
    flush_atomic_lines(env);
    for (uint64_t line : good_lines) {
        const LineData memory = env.ddr.read_line(line);
        check(env, !memory.poison[0] && !memory.poison[1], "memory holds line 0x%llx with "
              "poison %d/%d", hex(line), memory.poison[0], memory.poison[1]);
    }
}

}  // namespace

std::vector<TestCase> fault_tests() {
    return {
        {"snoop_fanout_backpressure", 1, 200000, test_snoop_fanout_backpressure},
        {"ras_counters_quiet", 1, 200000, test_ras_counters_quiet},
        {"linebuf_correctable_exact", 1, 60000, test_linebuf_correctable_exact},
        {"alc_ram_correctable_logged", 1, 60000, test_alc_ram_correctable_logged},
        {"alc_ram_uncorrectable_drops_line", 1, 60000, test_alc_ram_uncorrectable_drops_line},
        {"alc_ram_error_slot_logged", 1, 60000, test_alc_ram_error_slot_logged},
        {"poison_merge_atomic_full_recall", 1, 40000,
         [](Env& env) { poison_merge(env, {true, true}); }},
        {"poison_merge_atomic_partial_recall", 1, 40000,
         [](Env& env) { poison_merge(env, {true, false}); }},
        {"poison_merge_read_full_recall", 1, 40000,
         [](Env& env) { poison_merge(env, {false, true}); }},
        {"poison_merge_read_partial_recall", 1, 40000,
         [](Env& env) { poison_merge(env, {false, false}); }},
    };
}

}  // namespace lhn
