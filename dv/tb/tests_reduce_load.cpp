// Line reduction workloads at the top level, and the reduction targets
#include <algorithm>
#include <cstdio>
#include <memory>
#include <string>

#include "amo_ref.h"
#include "reduce_load.h"
#include "sync_load.h"
#include "test_steps.h"
#include "tests.h"

namespace lhn::reduce {

using namespace steps;

namespace {

constexpr uint64_t HOT_INT_TARGET = 3;   // cycles per reduction
constexpr uint64_t HOT_FP_TARGET = 4;
constexpr int64_t HOME_TIME_TARGET = 28;  // cycles
constexpr int HOT_COMPLETIONS = 1000;
constexpr uint64_t HOT_WARM_UP = 600;
constexpr int WRITER = AGENTS - 2;  // non-coherent in every build
constexpr int READER = AGENTS - 1;

int element_bytes(bool size64) { return size64 ? 8 : 4; }

bool selected_whole(const LineMask& mask, int index, bool size64, bool& partial) {
    const int size = element_bytes(size64);
    int set = 0;
    for (int byte = size * index; byte < size * (index + 1); ++byte)
        set += (mask[byte / BEAT_BYTES] >> (byte % BEAT_BYTES)) & 1u;
    partial = set != 0 && set != size;
    return set == size;
}

uint64_t random_fp(Rng& rng, bool size64) {
    if (size64) {
        const uint64_t exponent = static_cast<uint64_t>(1023 + rng.range(-4, 4));
        return (exponent << 52) | (rng.next() & ((1ull << 52) - 1));
    }
    const uint64_t exponent = static_cast<uint64_t>(127 + rng.range(-4, 4));
    return (exponent << 23) | (rng.next() & ((1ull << 23) - 1));
}

}  // namespace

uint64_t element(const LineData& line, int index, bool size64) {
    const int size = element_bytes(size64);
    uint64_t value = 0;
    for (int i = size - 1; i >= 0; --i) value = (value << 8) | line.bytes[size * index + i];
    return value;
}

void set_element(LineData& line, int index, bool size64, uint64_t value) {
    const int size = element_bytes(size64);
    for (int i = 0; i < size; ++i)
        line.bytes[size * index + i] = static_cast<uint8_t>(value >> (8 * i));
}

LineMask select(bool size64, uint32_t selected) {
    LineMask mask{};
    const int size = element_bytes(size64);
    for (int index = 0; index < elements(size64); ++index) {
        if (!((selected >> index) & 1u)) continue;
        for (int byte = size * index; byte < size * (index + 1); ++byte)
            mask[byte / BEAT_BYTES] |= 1u << (byte % BEAT_BYTES);
    }
    return mask;
}

bool apply(int op, bool size64, LineData& line, const LineData& data, const LineMask& mask) {
    for (int index = 0; index < elements(size64); ++index) {
        bool partial = false;
        selected_whole(mask, index, size64, partial);
        if (partial) return false;
    }
    for (int index = 0; index < elements(size64); ++index) {
        bool partial = false;
        if (!selected_whole(mask, index, size64, partial)) continue;
        const AmoOutcome outcome = amo_execute(op, size64, element(line, index, size64),
                                               element(data, index, size64), 0);
        if (outcome.writes) set_element(line, index, size64, outcome.value);
    }
    return true;
}

LineData random_operand(Rng& rng, int op, bool size64) {
    LineData data;
    for (int index = 0; index < elements(size64); ++index) {
        uint64_t value;
        if (op == AMO_CODE_FADD)
            value = random_fp(rng, size64);
        else if (op == AMO_CODE_ADD)
            value = rng.next() & (size64 ? 0xffffull : 0xfffull);
        else
            value = rng.next();
        set_element(data, index, size64, value);
    }
    return data;
}

// ledger

int Ledger::issue(int agent, uint64_t line, int op, bool size64, const LineData& data,
                  const LineMask& mask, uint64_t not_before, uint64_t operand_delay,
                  int operand_beats) {
    IssueOptions options = steps::reduce(op, size64, data, mask);
    options.not_before = not_before;
    options.operand_delay = operand_delay;
    options.operand_beats = operand_beats;
    Entry entry;
    entry.agent = agent;
    entry.line = line;
    entry.op = op;
    entry.size64 = size64;
    entry.data = data;
    entry.mask = mask;
    entry.handle = start(env_, agent, REQ_REDUCE, line, options);
    entries_.push_back(entry);
    pending_.push_back(static_cast<int>(entries_.size()) - 1);
    return static_cast<int>(entries_.size()) - 1;
}

// A request leaves QUEUED when the port takes it, and a Retry puts it back there before
// its resend, so the last such step is the handshake that places it.
void Ledger::poll() {
    for (size_t i = 0; i < pending_.size();) {
        Entry& entry = entries_[pending_[i]];
        const Agent::Stage stage = env_.agent(entry.agent).request(entry.handle).stage;
        if (entry.last_stage == Agent::QUEUED && stage != Agent::QUEUED)
            entry.handshake = env_.now - 1;
        entry.last_stage = stage;
        if (stage == Agent::DONE) {
            entry.finished = true;
            pending_[i] = pending_.back();
            pending_.pop_back();
        } else {
            ++i;
        }
    }
}

bool Ledger::done(int index) const {
    return env_.agent(entries_[index].agent).done(entries_[index].handle);
}

const Agent::Request& Ledger::request(int index) const {
    return env_.agent(entries_[index].agent).request(entries_[index].handle);
}

LineData Ledger::expected(uint64_t line, const LineData& start) const {
    std::vector<const Entry*> order;
    for (size_t index = 0; index < entries_.size(); ++index) {
        const Entry& entry = entries_[index];
        if (entry.line != line || !entry.finished || entry.handshake == 0) continue;
        if (request(static_cast<int>(index)).status != STATUS_OK) continue;
        order.push_back(&entry);
    }
    std::sort(order.begin(), order.end(),
              [](const Entry* a, const Entry* b) { return a->handshake < b->handshake; });
    LineData value = start;
    for (const Entry* entry : order)
        if (!apply(entry->op, entry->size64, value, entry->data, entry->mask))
            env_.report.error("testbench: a partly masked reduction completed with status OK");
    return value;
}

bool Ledger::all_done() const {
    for (size_t index = 0; index < entries_.size(); ++index)
        if (!done(static_cast<int>(index))) return false;
    return true;
}

int Ledger::failed() const {
    int count = 0;
    for (size_t index = 0; index < entries_.size(); ++index) {
        const Agent::Request& answer = request(static_cast<int>(index));
        if (answer.stage == Agent::DONE &&
            (answer.status != STATUS_OK || answer.last_rsp != RSP_COMP))
            ++count;
    }
    return count;
}

void write_line(Env& env, int agent, uint64_t line, const LineData& value) {
    IssueOptions options;
    options.given_data = true;
    options.data = value;
    options.mask = full_mask();
    complete(env, agent, REQ_WRITE_NOSNP, line, options, WAIT);
}

const HomeModel::ReduceRecord* record_of(const Env& env, int agent,
                                         const Agent::Request& request) {
    for (auto it = env.model.reductions.rbegin(); it != env.model.reductions.rend(); ++it)
        if (it->agent == agent && it->txn == request.txn && it->comp_cycle == request.done_cycle)
            return &*it;
    return nullptr;
}

void expect_line(Env& env, const Ledger& ledger, uint64_t line, const LineData& start,
                 const LineData& seen, const char* what) {
    const LineData expected = ledger.expected(line, start);
    for (int beat = 0; beat < BEATS; ++beat)
        check(env, !seen.poison[beat], "%s: line 0x%llx beat %d came back poisoned", what,
              hex(line), beat);
    if (seen.bytes == expected.bytes) return;
    for (int word = 0; word < LINE_BYTES / 8; ++word) {
        const uint64_t got = element(seen, word, true), want = element(expected, word, true);
        if (got != want)
            env.report.error("%s: line 0x%llx word %d reads 0x%016llx, the reductions in line "
                             "order give 0x%016llx", what, hex(line), word, hex(got), hex(want));
    }
}

// targets

// 32 requesters on one cached line, each sending its next reduction as soon as the last
// one is answered
void hot_line(Env& env, const char* name, int op, bool size64, uint64_t target_cycles) {
    Lines lines;
    lines.base_set = 310;
    const uint64_t line = lines.fresh();
    LineData start;
    for (int index = 0; index < elements(size64); ++index)
        set_element(start, index, size64, op == AMO_CODE_FADD ? random_fp(env.rng, size64) : 0);
    write_line(env, WRITER, line, start);

    Ledger ledger(env);
    const int first = ledger.issue(0, line, op, size64, random_operand(env.rng, op, size64),
                                   full_mask());
    env.on_cycle = [&ledger] { ledger.poll(); };
    env.run_until([&] { return ledger.done(first); }, WAIT, "the reduction that installs the line");

    const int requesters = std::min(COHERENT_AGENTS, 32);
    auto completions = std::make_shared<std::vector<uint64_t>>();
    auto last = std::make_shared<std::vector<int>>(requesters, -1);
    auto stopped = std::make_shared<bool>(false);
    env.on_cycle = [&env, &ledger, line, op, size64, requesters, completions, last, stopped] {
        ledger.poll();
        for (int agent = 0; agent < requesters; ++agent) {
            int& call = (*last)[agent];
            if (call >= 0) {
                if (!ledger.done(call)) continue;
                const Agent::Request& answer = ledger.request(call);
                if (answer.status == STATUS_OK) completions->push_back(answer.done_cycle);
                call = -1;
            }
            if (*stopped) continue;
            call = ledger.issue(agent, line, op, size64, random_operand(env.rng, op, size64),
                                full_mask());
        }
    };
    env.run(HOT_WARM_UP);
    const size_t warm = completions->size();
    const uint64_t from = env.now;
    env.run_until([&] { return completions->size() >= warm + HOT_COMPLETIONS; }, 40000,
                  "1,000 reductions on the hot line");
    const uint64_t cycles = env.now - from;
    const size_t counted = completions->size() - warm;
    *stopped = true;
    env.run_until([&] { return ledger.all_done(); }, WAIT, "the last reductions");
    env.on_cycle = nullptr;

    const double per = static_cast<double>(cycles) / static_cast<double>(counted);
    std::printf("%s: %.2f cycles per reduction, %zu reductions in %llu cycles after warm-up "
                "(target at most %llu)\n", name, per, counted, hex(cycles), hex(target_cycles));
    check(env, per <= static_cast<double>(target_cycles), "%.2f cycles per reduction on one "
          "line, the target is at most %llu", per, hex(target_cycles));
    check(env, ledger.failed() == 0, "%d of %zu reductions failed", ledger.failed(),
          ledger.size());
    expect_line(env, ledger, line, start, read_line(env, line, READER, WAIT), name);
    flush_atomic_lines(env);
}

namespace {

// Port cycles of the waits outside the home for one head reduction: the snoops of its
// line and their answers, and its memory read
class OutsideWaits {
public:
    OutsideWaits(Env& env, uint64_t line) : env_(env), line_(line) {
        previous_read_ = env.ddr.on_read;
        previous_done_ = env.ddr.on_read_done;
        env.ddr.on_read = [this](uint64_t address) {
            if (address == line_ && armed_ && !read_) read_ = env_.now;
            if (previous_read_) previous_read_(address);
        };
        env.ddr.on_read_done = [this](uint64_t address) {
            if (address == line_ && read_ && !read_done_) read_done_ = env_.now;
            if (previous_done_) previous_done_(address);
        };
    }
    ~OutsideWaits() {
        env_.ddr.on_read = previous_read_;
        env_.ddr.on_read_done = previous_done_;
    }

    void arm() { armed_ = true; }

    // once a cycle: an answer leaves its agent's queue in the cycle the port takes it
    void poll() {
        if (!armed_) return;
        for (auto& agent : env_.agents) {
            bool queued = false;
            for (const OutSrsp& out : agent->srsp_out) queued |= out.line == line_;
            for (const OutDin& out : agent->din_out)
                queued |= out.line == line_ && out.beats[0].din.kind != DIN_WRITE;
            bool& was = answering_[agent->id];
            if (was && !queued) answer_ = env_.now - 1;
            was = queued;
        }
    }

    // first snoop of the line at or after `from`
    uint64_t snoop(uint64_t from) const {
        uint64_t first = 0;
        for (auto& agent : env_.agents)
            for (const Agent::Arrival& arrival : agent->snoops_received)
                if (arrival.snp.line == line_ && arrival.cycle >= from &&
                    (!first || arrival.cycle < first))
                    first = arrival.cycle;
        return first;
    }

    uint64_t answer() const { return answer_; }
    uint64_t read() const { return read_; }
    uint64_t read_done() const { return read_done_; }

private:
    Env& env_;
    uint64_t line_;
    bool armed_ = false;
    uint64_t read_ = 0, read_done_ = 0, answer_ = 0;
    std::map<int, bool> answering_;
    std::function<void(uint64_t)> previous_read_, previous_done_;
};

// cycles covered by a set of spans, each counted once
uint64_t covered(std::vector<std::pair<uint64_t, uint64_t>> spans) {
    std::sort(spans.begin(), spans.end());
    uint64_t total = 0, to = 0;
    for (auto [from, end] : spans) {
        from = std::max(from, to);
        if (end > from) total += end - from;
        to = std::max(to, end);
    }
    return total;
}

// Home time of an FP64 add reduction on a line owned dirty elsewhere, with the line cache
// emptied before each round. The recall is answered before and after the memory data.
void test_home_time(Env& env) {
    Lines lines;
    lines.base_set = 330;
    int64_t worst = -1;
    for (int round = 0; round < 8; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = round % 16, requester = 16 + round % 16;
        own(env, owner, line, false, WAIT);
        LineData dirty;
        for (int index = 0; index < 8; ++index)
            set_element(dirty, index, true, random_fp(env.rng, true));
        env.agent(owner).store(line, 0, std::vector<uint8_t>(dirty.bytes.begin(),
                                                             dirty.bytes.end()));
        env.agent(owner).snoop_delay_for_line[line] = round % 2 ? 70 : 0;
        env.run(20);
        LineData expected = env.golden.get(line);
        const LineData data = random_operand(env.rng, AMO_CODE_FADD, true);
        const LineMask mask = round % 4 == 3 ? select(true, 0x5a) : full_mask();
        apply(AMO_CODE_FADD, true, expected, data, mask);

        OutsideWaits waits(env, line);
        waits.arm();
        env.on_cycle = [&waits] { waits.poll(); };
        const int handle = complete(env, requester, REQ_REDUCE, line,
                                    steps::reduce(AMO_CODE_FADD, true, data, mask), WAIT);
        env.run(4);
        env.on_cycle = nullptr;
        const Agent::Request& request = env.agent(requester).request(handle);
        check(env, request.status == STATUS_OK && request.last_rsp == RSP_COMP,
              "round %d: the reduction completed with %s status %d", round,
              rsp_op_name(request.last_rsp), request.status);
        const uint64_t accepted = request.accept_cycle, answered = request.done_cycle;
        const HomeModel::ReduceRecord* record = record_of(env, requester, request);
        check(env, record != nullptr, "round %d: the model has no record of the reduction",
              round);
        const uint64_t dbid = request.dbid_cycle, data_in = record ? record->operand_cycle : 0;
        const uint64_t snoop = waits.snoop(accepted);
        check(env, snoop && waits.answer() > snoop, "round %d: no recall of the dirty owner "
              "was seen with its answer", round);
        check(env, waits.read() && waits.read_done() > waits.read(), "round %d: no memory "
              "read of the line was seen", round);
        check(env, dbid > accepted && data_in > dbid && answered > data_in, "round %d: "
              "acceptance at %llu, DBID at %llu, last operand beat at %llu and Comp at %llu "
              "are out of order", round, hex(accepted), hex(dbid), hex(data_in), hex(answered));
        if (!(snoop && dbid > accepted && data_in > dbid && answered > data_in)) continue;

        const uint64_t outside = covered({{snoop, waits.answer()},
                                          {waits.read(), waits.read_done()}});
        const int64_t home = static_cast<int64_t>(answered - accepted) -
                             static_cast<int64_t>(outside) -
                             static_cast<int64_t>(data_in - dbid);
        auto at = [&](uint64_t cycle) { return static_cast<long long>(cycle - accepted); };
        env.report.info("round %d: recall +%lld to +%lld, memory +%lld to +%lld, DBID +%lld, "
                        "operand in +%lld, Comp +%lld, home time %lld", round, at(snoop),
                        at(waits.answer()), at(waits.read()), at(waits.read_done()), at(dbid),
                        at(data_in), at(answered), static_cast<long long>(home));
        worst = std::max(worst, home);

        const LineData seen = read_line(env, line, READER, WAIT);
        check(env, seen.bytes == expected.bytes, "round %d: the line reads back %s, expected "
              "%s", round, hex_line(seen).c_str(), hex_line(expected).c_str());
    }
    std::printf("reduce_home_time: at most %lld cycles of home time over 8 FP64 add reductions "
                "(target %lld)\n", static_cast<long long>(worst),
                static_cast<long long>(HOME_TIME_TARGET));
    check(env, worst >= 0 && worst <= HOME_TIME_TARGET, "%lld cycles of home time, the target "
          "is %lld", static_cast<long long>(worst), static_cast<long long>(HOME_TIME_TARGET));
    flush_atomic_lines(env);
}

// workloads

struct LineKind {
    int op;
    bool size64;
};

const LineKind kinds[] = {
    {AMO_CODE_ADD, true},   {AMO_CODE_ADD, false}, {AMO_CODE_FADD, true},
    {AMO_CODE_UMAX, true},  {AMO_CODE_XOR, false}, {AMO_CODE_FADD, false},
    {AMO_CODE_SMIN, false}, {AMO_CODE_OR, true},
};

// Reductions from every agent into 24 lines, more than the line cache holds, beside random
// traffic with atomics on other lines. Non-coherent reads of the reduction lines flush
// them now and then, and each read must return the reductions taken before it.
void mixed(Env& env, uint64_t cycles) {
    static std::vector<uint64_t> footprint, hot;
    footprint.clear();
    hot.clear();
    for (int s = 0; s < 32; ++s)
        for (int k = 0; k < 6; ++k) footprint.push_back(line_in_set((1100 + s * 29) % SETS, k));
    for (int k = 0; k < 8; ++k) hot.push_back(footprint[(k * 7919) % footprint.size()]);

    Lines lines;
    lines.base_set = 350;
    const int count = 24;
    std::vector<uint64_t> targets;
    std::map<uint64_t, LineKind> kind_of;
    std::map<uint64_t, LineData> start_of;
    for (int k = 0; k < count; ++k) {
        const uint64_t line = lines.fresh();
        targets.push_back(line);
        kind_of[line] = kinds[k % (sizeof kinds / sizeof kinds[0])];
        LineData start;
        for (int index = 0; index < elements(kind_of[line].size64); ++index)
            set_element(start, index, kind_of[line].size64,
                        kind_of[line].op == AMO_CODE_FADD ? random_fp(env.rng, kind_of[line].size64)
                                                          : env.rng.next());
        write_line(env, WRITER, line, start);
        start_of[line] = start;
    }

    for (auto& agent : env.agents) {
        agent->snoop_delay_max = 10;
        Traffic& traffic = agent->traffic;
        traffic.enabled = true;
        traffic.lines = &footprint;
        traffic.hot = &hot;
        traffic.atomic_lines = &hot;
        traffic.hot_share = 0.2;
        traffic.rate = agent->coherent ? 0.05 : 0.03;
        traffic.max_outstanding = 3;
        traffic.capacity = 24;
        traffic.atomic_share = 0.2;
    }

    struct Read {
        int agent;
        int handle;
        uint64_t line;
        uint64_t handshake = 0;
        Agent::Stage last_stage = Agent::QUEUED;
    };
    Ledger ledger(env);
    std::vector<Read> reads;
    std::vector<int> busy(AGENTS, -1);
    bool stopped = false;
    int masked = 0;
    env.on_cycle = [&] {
        ledger.poll();
        for (Read& read : reads) {
            const Agent::Stage stage = env.agent(read.agent).request(read.handle).stage;
            if (read.last_stage == Agent::QUEUED && stage != Agent::QUEUED)
                read.handshake = env.now - 1;
            read.last_stage = stage;
        }
        if (stopped) return;
        for (int agent = 0; agent < AGENTS; ++agent) {
            if (busy[agent] >= 0 && !ledger.done(busy[agent])) continue;
            busy[agent] = -1;
            if (!env.rng.chance(0.03)) continue;
            const uint64_t line = env.rng.pick(targets);
            if (env.agent(agent).busy(line)) continue;
            const LineKind& kind = kind_of[line];
            LineMask mask = full_mask();
            if (env.rng.chance(0.2)) {
                mask = select(kind.size64, static_cast<uint32_t>(env.rng.next()));
                ++masked;
            }
            busy[agent] = ledger.issue(agent, line, kind.op, kind.size64,
                                       random_operand(env.rng, kind.op, kind.size64), mask);
        }
        const int reader = COHERENT_AGENTS + env.rng.range(0, AGENTS - COHERENT_AGENTS - 1);
        if (env.rng.chance(0.004)) {
            const uint64_t line = env.rng.pick(targets);
            if (!env.agent(reader).busy(line))
                reads.push_back({reader, start(env, reader, REQ_READ_NOSNP, line), line});
        }
    };
    env.run(cycles);
    stopped = true;
    for (auto& agent : env.agents) agent->traffic.enabled = false;
    env.run_until([&] { return ledger.all_done(); }, 60000, "the last reductions");
    env.quiesce(100000);
    env.on_cycle = nullptr;

    // every read against the reductions ahead of it in line order
    int checked = 0;
    for (const Read& read : reads) {
        const Agent::Request& request = env.agent(read.agent).request(read.handle);
        if (request.stage != Agent::DONE) continue;
        const LineKind& kind = kind_of[read.line];
        LineData expected = start_of[read.line];
        std::vector<int> ahead;
        for (size_t index = 0; index < ledger.size(); ++index) {
            const Ledger::Entry& entry = ledger.entry(static_cast<int>(index));
            if (entry.line == read.line && entry.handshake && entry.handshake < read.handshake &&
                ledger.request(static_cast<int>(index)).status == STATUS_OK)
                ahead.push_back(static_cast<int>(index));
        }
        std::sort(ahead.begin(), ahead.end(), [&](int a, int b) {
            return ledger.entry(a).handshake < ledger.entry(b).handshake;
        });
        for (int index : ahead)
            apply(kind.op, kind.size64, expected, ledger.entry(index).data,
                  ledger.entry(index).mask);
        check(env, request.received.bytes == expected.bytes, "the read of line 0x%llx taken at "
              "cycle %llu returned %s, the %zu reductions ahead of it give %s", hex(read.line),
              hex(read.handshake), hex_line(request.received).c_str(), ahead.size(),
              hex_line(expected).c_str());
        ++checked;
    }
    for (uint64_t line : targets)
        expect_line(env, ledger, line, start_of[line], read_line(env, line, READER, WAIT),
                    "reduction line at the end");
    env.report.info("%zu reductions (%d with element masks), %d reads of reduction lines "
                    "checked", ledger.size(), masked, checked);
    check(env, ledger.failed() == 0, "%d of %zu reductions failed", ledger.failed(),
          ledger.size());
    check(env, checked > 10, "only %d reads of reduction lines were checked", checked);
    print_stats(env);
    flush_atomic_lines(env);
}

}  // namespace

// All-reduce: every agent adds its vector into four shared lines, meets the others at a
// barrier, reads every line with plain loads and meets them again before the next round.
// Each read must return the sum of every vector so far in line order.
void all_reduce(Env& env, int participants, int rounds) {
    syncload::SyncLoad load(env);
    Lines lines;
    lines.base_set = 380;
    const uint64_t barrier = lines.fresh();
    syncload::clear_word(env, load, barrier, 0);
    const std::vector<LineKind> vector_kinds = {{AMO_CODE_ADD, true},
                                                {AMO_CODE_FADD, true},
                                                {AMO_CODE_FADD, false},
                                                {AMO_CODE_ADD, false}};
    std::vector<uint64_t> vector_lines;
    std::vector<LineData> starts;
    for (size_t k = 0; k < vector_kinds.size(); ++k) {
        vector_lines.push_back(lines.fresh());
        LineData start;
        for (int index = 0; index < elements(vector_kinds[k].size64); ++index)
            set_element(start, index, vector_kinds[k].size64,
                        vector_kinds[k].op == AMO_CODE_FADD
                            ? random_fp(env.rng, vector_kinds[k].size64)
                            : 0);
        write_line(env, WRITER, vector_lines.back(), start);
        starts.push_back(start);
    }

    enum Step { REDUCE, ARRIVE, READ, LEAVE, FINISHED };
    struct Worker {
        Step step = REDUCE;
        int round = 0;
        std::vector<int> calls;
        int arrival = -1;
        std::vector<int> reads;
    };
    Ledger ledger(env);
    std::vector<Worker> workers(static_cast<size_t>(participants));
    int reads_checked = 0, mismatches = 0;
    // expected lines per round, filled once every reduction of the round is answered
    std::map<std::pair<int, size_t>, LineData> round_value;

    auto expected_for = [&](int round, size_t k) -> const LineData& {
        auto key = std::make_pair(round, k);
        auto found = round_value.find(key);
        if (found != round_value.end()) return found->second;
        return round_value[key] = ledger.expected(vector_lines[k], starts[k]);
    };

    load.drive = [&] {
        ledger.poll();
        for (int agent = 0; agent < participants; ++agent) {
            Worker& worker = workers[agent];
            switch (worker.step) {
                case REDUCE:
                    if (worker.calls.empty()) {
                        for (size_t k = 0; k < vector_kinds.size(); ++k)
                            worker.calls.push_back(ledger.issue(
                                agent, vector_lines[k], vector_kinds[k].op,
                                vector_kinds[k].size64,
                                random_operand(env.rng, vector_kinds[k].op, vector_kinds[k].size64),
                                full_mask()));
                        break;
                    }
                    if (!std::all_of(worker.calls.begin(), worker.calls.end(),
                                     [&](int call) { return ledger.done(call); }))
                        break;
                    worker.calls.clear();
                    worker.arrival = load.sync(agent, barrier, SYNC_BARRIER_ARRIVE,
                                               static_cast<uint32_t>(participants));
                    worker.step = ARRIVE;
                    break;
                case ARRIVE:
                    if (!load.done(worker.arrival)) break;
                    for (uint64_t line : vector_lines)
                        worker.reads.push_back(start(env, agent,
                                                     env.agent(agent).coherent ? REQ_READ_SHARED
                                                                               : REQ_READ_NOSNP,
                                                     line));
                    worker.step = READ;
                    break;
                case READ: {
                    Agent& reader = env.agent(agent);
                    if (!std::all_of(worker.reads.begin(), worker.reads.end(),
                                     [&](int handle) { return reader.done(handle); }))
                        break;
                    // every reduction of this round is in, because each agent arrives only
                    // once its own are answered
                    for (size_t k = 0; k < vector_lines.size(); ++k) {
                        const LineData& want = expected_for(worker.round, k);
                        const LineData& seen = reader.request(worker.reads[k]).received;
                        ++reads_checked;
                        if (seen.bytes != want.bytes && mismatches++ < 8)
                            env.report.error("round %d: agent %d read line %zu as %s, the sum "
                                             "in line order is %s", worker.round, agent, k,
                                             hex_line(seen).c_str(), hex_line(want).c_str());
                    }
                    worker.reads.clear();
                    worker.arrival = load.sync(agent, barrier, SYNC_BARRIER_ARRIVE,
                                               static_cast<uint32_t>(participants));
                    worker.step = LEAVE;
                    break;
                }
                case LEAVE:
                    if (!load.done(worker.arrival)) break;
                    worker.step = ++worker.round < rounds ? REDUCE : FINISHED;
                    break;
                case FINISHED:
                    break;
            }
        }
    };
    env.run_until(
        [&] {
            return std::all_of(workers.begin(), workers.end(),
                               [](const Worker& worker) { return worker.step == FINISHED; });
        },
        static_cast<uint64_t>(rounds) * 20000, "every round of the all-reduce");
    load.drive = nullptr;

    check(env, ledger.failed() == 0, "%d of %zu reductions failed", ledger.failed(),
          ledger.size());
    check(env, mismatches == 0, "%d of %d reads disagree with the sum in line order",
          mismatches, reads_checked);
    check(env, reads_checked == participants * rounds * static_cast<int>(vector_lines.size()),
          "%d reads checked", reads_checked);
    for (size_t k = 0; k < vector_lines.size(); ++k)
        expect_line(env, ledger, vector_lines[k], starts[k],
                    read_line(env, vector_lines[k], READER, WAIT), "all-reduce line at the end");
    load.settle();
    check(env, load.barrier_times.size() == static_cast<size_t>(2 * rounds),
          "%zu of %d barrier generations completed", load.barrier_times.size(), 2 * rounds);
    env.report.info("%d agents, %d rounds, %zu reductions, %d reads", participants, rounds,
                    ledger.size(), reads_checked);
    flush_atomic_lines(env);
}

// Every agent in [first, last] reduces into one line once per round, all in the same
// cycle, and the line is read back after each round.
void many_requesters(Env& env, int first_agent, int last_agent, int rounds, int base_set) {
    Lines lines;
    lines.base_set = base_set;
    const uint64_t line = lines.fresh();
    LineData start;
    for (int index = 0; index < 8; ++index) set_element(start, index, true, 0);
    write_line(env, WRITER, line, start);
    Ledger ledger(env);
    env.on_cycle = [&ledger] { ledger.poll(); };
    for (int round = 0; round < rounds; ++round) {
        const uint64_t at = env.now + 4;
        std::vector<int> calls;
        for (int agent = first_agent; agent <= last_agent; ++agent) {
            LineData data;
            for (int index = 0; index < 8; ++index)
                set_element(data, index, true,
                            (static_cast<uint64_t>(agent) << 16) + static_cast<uint64_t>(index));
            calls.push_back(ledger.issue(agent, line, AMO_CODE_ADD, true, data,
                                         round % 2 ? select(true, 0xa5) : full_mask(), at));
        }
        env.run_until([&] { return ledger.all_done(); }, WAIT, "a round of reductions");
        expect_line(env, ledger, line, start, read_line(env, line, READER, WAIT),
                    "the line after a round");
    }
    env.on_cycle = nullptr;
    check(env, ledger.failed() == 0, "%d of %zu reductions failed", ledger.failed(),
          ledger.size());
    flush_atomic_lines(env);
}

}  // namespace lhn::reduce

namespace lhn {

std::vector<TestCase> reduce_load_tests() {
    using namespace reduce;
    std::vector<TestCase> list = {
        {"reduce_hot_int", 1, 100000,
         [](Env& env) { hot_line(env, "reduce_hot_int", AMO_CODE_ADD, true, HOT_INT_TARGET); }},
        {"reduce_hot_fp64", 1, 100000,
         [](Env& env) { hot_line(env, "reduce_hot_fp64", AMO_CODE_FADD, true, HOT_FP_TARGET); },
         true},
        {"reduce_hot_fp32", 1, 100000,
         [](Env& env) { hot_line(env, "reduce_hot_fp32", AMO_CODE_FADD, false, HOT_FP_TARGET); },
         true},
        {"reduce_home_time", 1, 100000, test_home_time, true},
        {"reduce_all_reduce", 1, 200000, [](Env& env) { all_reduce(env, AGENTS, 4); }, true},
    };
    for (uint64_t seed : {1, 2})
        list.push_back({"reduce_mixed." + std::to_string(seed), seed, 400000,
                        [](Env& env) { mixed(env, 30000); }, true});
    return list;
}

}  // namespace lhn
