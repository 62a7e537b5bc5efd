// Test steps shared by every suite of the top-level testbench
#pragma once

#include <cstdarg>
#include <cstdio>
#include <initializer_list>
#include <string>
#include <vector>

#include "amo_ref.h"
#include "env.h"
#include "tests.h"

namespace lhn::steps {

inline unsigned long long hex(uint64_t value) { return static_cast<unsigned long long>(value); }

inline uint64_t line_in_set(int set, int index) {
    return (static_cast<uint64_t>(index + 1) << 15) | (static_cast<uint64_t>(set) << 4);
}

// fresh lines, one per set until every set has one
struct Lines {
    int next = 0;
    int base_set = 0;
    uint64_t fresh() {
        const int n = next++;
        return line_in_set((base_set + n * 37 + 5) % SETS, 8 + n / SETS);
    }
};

inline void check(Env& env, bool condition, const char* format, ...)
    __attribute__((format(printf, 3, 4)));

inline void check(Env& env, bool condition, const char* format, ...) {
    if (condition) return;
    char text[400];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    env.report.error("check failed: %s", text);
}

inline int start(Env& env, int agent, int op, uint64_t line, const IssueOptions& options = {}) {
    const int handle = env.agent(agent).issue(op, line, options);
    if (handle < 0) throw TestAbort("issue refused");
    return handle;
}

inline void wait_done(Env& env, int agent, int handle, uint64_t limit = 6000) {
    char what[120];
    const auto& request = env.agent(agent).request(handle);
    std::snprintf(what, sizeof what, "%s of agent %d line 0x%llx", req_op_name(request.op), agent,
                  static_cast<unsigned long long>(request.line));
    env.run_until([&] { return env.agent(agent).done(handle); }, limit, what);
}

inline int complete(Env& env, int agent, int op, uint64_t line, const IssueOptions& options = {},
                    uint64_t limit = 6000) {
    const int handle = start(env, agent, op, line, options);
    wait_done(env, agent, handle, limit);
    return handle;
}

inline void expect_state(Env& env, int agent, uint64_t line, Agent::State state) {
    const Agent::State seen = env.agent(agent).state(line);
    check(env, seen == state, "agent %d holds line 0x%llx in %s, expected %s", agent,
          static_cast<unsigned long long>(line), state_name(seen), state_name(state));
}

inline void own(Env& env, int agent, uint64_t line, bool dirty, uint64_t limit = 6000) {
    complete(env, agent, REQ_READ_UNIQUE, line, {}, limit);
    expect_state(env, agent, line, Agent::E);
    if (dirty) env.agent(agent).store_random(line);
}

inline void share(Env& env, const std::vector<int>& sharers, uint64_t line,
                  uint64_t limit = 6000) {
    for (int agent : sharers) complete(env, agent, REQ_READ_SHARED, line, {}, limit);
    for (int agent : sharers) expect_state(env, agent, line, Agent::S);
}

// registers, with the register model moved by every write
inline uint32_t reg_read(Env& env, int offset) {
    const size_t before = env.apb.log.size();
    env.apb_read(offset);
    env.run_until([&] { return env.apb.log.size() > before; }, 64, "an APB read");
    const Apb::Op& done = env.apb.log.back();
    check(env, !done.slverr || !env.regs.mapped(offset), "PSLVERR on a read of register 0x%03x",
          offset);
    return done.data;
}

inline void reg_write(Env& env, int offset, uint32_t data) {
    const size_t before = env.apb.log.size();
    env.apb_write(offset, data);
    env.run_until([&] { return env.apb.log.size() > before; }, 64, "an APB write");
    env.regs.write(offset, data);
}

inline void expect_reg(Env& env, int offset, const char* when) {
    const uint32_t seen = reg_read(env, offset);
    const uint32_t expected = env.regs.read(offset);
    const uint32_t loose = env.regs.dont_care(offset);
    const RegSpec* spec = find_register(offset);
    check(env, (seen & ~loose) == (expected & ~loose), "%s %s reads 0x%08x, expected 0x%08x",
          when, spec ? spec->name.c_str() : "register", seen, expected);
}

inline void expect_rows(Env& env, const std::vector<std::string>& rows) {
    for (const auto& row : rows)
        check(env, env.model.rows.count(row) != 0, "table row %s not exercised", row.c_str());
}

inline IssueOptions after(Env& env, uint64_t cycles) {
    IssueOptions options;
    options.not_before = env.now + cycles;
    return options;
}

inline IssueOptions partial_write(Env& env, uint32_t mask0, uint32_t mask1) {
    IssueOptions options;
    options.given_data = true;
    for (auto& byte : options.data.bytes) byte = static_cast<uint8_t>(env.rng.next());
    options.mask = {mask0, mask1};
    return options;
}

inline void print_stats(Env& env) {
    int retries = 0, completed = 0;
    for (auto& agent : env.agents) {
        retries += agent->retries;
        completed += agent->completed;
    }
    env.report.info("%d requests completed, %d retries, grants %d/%d, %llu snoops, %llu "
                    "data-out lines, memory reads %d writes %d",
                    completed, retries, env.model.grants[CLASS_READ],
                    env.model.grants[CLASS_WRITEBACK],
                    static_cast<unsigned long long>(env.snoop_count),
                    static_cast<unsigned long long>(env.dout_lines), env.ddr.reads_done,
                    env.ddr.writes_done);
}

// every agent that the model lists for a line must include each agent holding a copy
inline void check_superset(Env& env, const std::vector<uint64_t>& lines) {
    for (uint64_t line : lines) {
        const AgentSet presence = env.model.dir_presence(line);
        for (int agent = 0; agent < COHERENT_AGENTS; ++agent)
            if (env.agent(agent).state(line) != Agent::I)
                check(env, (presence & agent_bit(agent)) != 0,
                      "agent %d holds line 0x%llx in %s outside the presence set %s", agent,
                      static_cast<unsigned long long>(line),
                      state_name(env.agent(agent).state(line)), agent_list(presence).c_str());
    }
}

// snoops of one op each agent saw for a line since the marks were taken
struct SnoopMarks {
    std::vector<size_t> seen;
    explicit SnoopMarks(Env& env) {
        for (auto& agent : env.agents) seen.push_back(agent->snoops_seen.size());
    }
    AgentSet targets(Env& env, uint64_t line, int op) const {
        AgentSet set = 0;
        for (int agent = 0; agent < AGENTS; ++agent) {
            const auto& snoops = env.agent(agent).snoops_seen;
            for (size_t i = seen[agent]; i < snoops.size(); ++i)
                if (snoops[i].line == line && snoops[i].op == op) set |= agent_bit(agent);
        }
        return set;
    }
};

inline void expect_targets(Env& env, const SnoopMarks& marks, uint64_t line, int op,
                           AgentSet expected, const char* what) {
    const AgentSet seen = marks.targets(env, line, op);
    check(env, seen == expected, "%s: %s went to %s, expected %s", what, snp_op_name(op),
          agent_list(seen).c_str(), agent_list(expected).c_str());
}

inline AgentSet groups_of(std::initializer_list<int> agents) {
    AgentSet set = 0;
    for (int agent : agents) set |= agent_bit(agent);
    return expand_groups(set);
}

// five sharers in five groups make the entry coarse
inline void make_coarse(Env& env, uint64_t line, const std::vector<int>& sharers) {
    share(env, sharers, line);
    check(env, env.model.dir_coarse(line), "line 0x%llx is not coarse after %zu sharers",
          static_cast<unsigned long long>(line), sharers.size());
}

// atomics

inline IssueOptions amo(int op, bool size64, bool posted, int offset, uint64_t operand,
                        uint64_t compare = 0) {
    IssueOptions options;
    options.amo_op = op;
    options.amo_size64 = size64;
    options.posted = posted;
    options.offset = offset;
    options.operand = operand;
    options.compare = compare;
    return options;
}

// a well-formed Sync request on the word at byte offset `offset` of its line, with the
// barrier's participant count as its operand
inline IssueOptions sync_op(int op, int offset, uint32_t participants = 0) {
    return amo(op, true, false, offset, participants);
}

// the answer of a Sync request: AtomicResult with its status, and with status OK the
// done flag in bit 63 over bits 62:0 of the word the request found
inline void expect_sync(Env& env, const Agent::Request& request, int status, bool done,
                        uint64_t word, const char* what) {
    check(env, request.stage == Agent::DONE, "%s has no answer", what);
    check(env, request.last_rsp == RSP_AMO_RESULT, "%s completed with %s", what,
          rsp_op_name(request.last_rsp));
    check(env, request.status == status, "%s completed with status %d, expected %d", what,
          request.status, status);
    const uint64_t result =
        status == STATUS_OK ? (static_cast<uint64_t>(done) << 63) | (word & ~(1ull << 63)) : 0;
    check(env, request.result == result, "%s returned 0x%llx, expected 0x%llx", what,
          hex(request.result), hex(result));
}

// a Sync request that is still parked at home
inline void expect_parked(Env& env, int agent, int handle, const char* what) {
    const Agent::Request& request = env.agent(agent).request(handle);
    check(env, request.accept_cycle != 0 && request.stage == Agent::WAIT_RSP,
          "%s is not parked (stage %d, status %d, result 0x%llx)", what, request.stage,
          request.status, hex(request.result));
}

// SYNC_CANCEL of one word (its byte address) or of every word, with the home model told
// in the cycle the start bit is written; sync_cancel also waits for the start bit to clear
inline void sync_cancel_start(Env& env, bool every_word, uint64_t word_address = 0) {
    reg_write(env, REG_SYNC_CANCEL_LO, static_cast<uint32_t>(word_address) & ~7u);
    reg_write(env, REG_SYNC_CANCEL_HI, static_cast<uint32_t>(word_address >> 32) & 0xffffu);
    reg_write(env, REG_SYNC_CANCEL, every_word ? 3u : 1u);
    env.model.sync_cancel(every_word, word_address);
}

inline void sync_cancel(Env& env, bool every_word, uint64_t word_address = 0) {
    sync_cancel_start(env, every_word, word_address);
    for (int tries = 0; reg_read(env, REG_SYNC_CANCEL) & 1u; ++tries)
        if (tries == 64) {
            env.report.error("SYNC_CANCEL still reads its start bit after 64 reads");
            break;
        }
}

inline void expect_status(Env& env, const Agent::Request& request, int status,
                          const char* what) {
    check(env, request.status == status, "%s completed with status %d, expected %d", what,
          request.status, status);
    check(env, request.last_rsp == (request.options.posted ? RSP_COMP : RSP_AMO_RESULT),
          "%s completed with %s", what, rsp_op_name(request.last_rsp));
    if (status != STATUS_OK)
        check(env, request.result == 0, "%s returned 0x%llx with its error", what,
              hex(request.result));
}

inline void expect_ok(Env& env, const Agent::Request& request, const char* what) {
    check(env, request.status == STATUS_OK, "%s completed with status %d", what, request.status);
    check(env, request.last_rsp == (request.options.posted ? RSP_COMP : RSP_AMO_RESULT),
          "%s completed with %s", what, rsp_op_name(request.last_rsp));
}

inline void expect_error(Env& env, const Agent::Request& request, const char* what) {
    check(env, request.status == STATUS_ERROR, "%s completed with status %d, expected error",
          what, request.status);
    check(env, request.result == 0, "%s returned 0x%llx with its error", what,
          hex(request.result));
}

// Reads every line that saw an atomic, so no line is left in the line cache when memory
// is compared at the end.
inline void flush_atomic_lines(Env& env) {
    for (auto& agent : env.agents) agent->traffic.enabled = false;
    env.on_cycle = nullptr;
    env.quiesce(200000);
    const std::vector<uint64_t> lines(env.model.atomic_lines().begin(),
                                      env.model.atomic_lines().end());
    for (size_t first = 0; first < lines.size(); first += 64) {
        std::vector<std::pair<int, int>> handles;
        for (size_t i = first; i < lines.size() && i < first + 64; ++i) {
            const int agent = COHERENT_AGENTS + static_cast<int>(i % (AGENTS - COHERENT_AGENTS));
            handles.push_back({agent, start(env, agent, REQ_READ_NOSNP, lines[i])});
        }
        for (auto [agent, handle] : handles) wait_done(env, agent, handle, 20000);
    }
    env.quiesce(100000);
    for (uint64_t line : lines)
        check(env, !env.model.line_cached(line), "line 0x%llx still in the line cache after a "
              "read", static_cast<unsigned long long>(line));
}

// line reductions

// a well-formed ReduceLine of `operand`, the mask selecting every element unless given
inline IssueOptions reduce(int op, bool size64, const LineData& operand,
                           const LineMask& mask = full_mask()) {
    IssueOptions options;
    options.amo_op = op;
    options.amo_size64 = size64;
    options.posted = true;
    options.operand_line = operand;
    options.operand_mask = mask;
    return options;
}

// a byte mask that selects the listed elements whole
inline LineMask element_mask(bool size64, std::initializer_list<int> elements) {
    const int size = size64 ? 8 : 4;
    LineMask mask{0, 0};
    for (int element : elements)
        for (int byte = element * size; byte < (element + 1) * size; ++byte)
            mask[byte / BEAT_BYTES] |= 1u << (byte % BEAT_BYTES);
    return mask;
}

// an operand line from its elements, element 0 first; missing elements are zero
inline LineData operand_of(bool size64, const std::vector<uint64_t>& elements) {
    LineData line;
    for (size_t i = 0; i < elements.size() && static_cast<int>(i) < reduce_elements(size64); ++i)
        write_element(line, size64, static_cast<int>(i), elements[i]);
    return line;
}

// the Comp of a reduction, with whether a DBID came before it
inline void expect_reduce(Env& env, const Agent::Request& request, int status, bool dbid,
                          const char* what) {
    check(env, request.stage == Agent::DONE, "%s has no Comp", what);
    check(env, request.last_rsp == RSP_COMP, "%s completed with %s", what,
          rsp_op_name(request.last_rsp));
    check(env, request.comps == 1, "%s got %d Comps", what, request.comps);
    check(env, request.status == status, "%s completed with status %d, expected %d", what,
          request.status, status);
    check(env, request.dbids == (dbid ? 1 : 0), "%s got %d DBIDs, expected %d", what,
          request.dbids, dbid ? 1 : 0);
    check(env, request.result == 0, "%s returned 0x%llx", what, hex(request.result));
}

// A plain read of a line by a non-coherent requester. The model checks the data as it
// arrives, and the line read is returned for the test's own comparison.
inline LineData read_line(Env& env, uint64_t line, int agent = COHERENT_AGENTS,
                          uint64_t limit = 6000) {
    const int handle = complete(env, agent, REQ_READ_NOSNP, line, {}, limit);
    return env.agent(agent).request(handle).received;
}

// software release of a quarantined agent, in the registers, the model and the agent
inline void release_agent(Env& env, int agent) {
    reg_write(env, REG_QUARANTINE0 + 4 * (agent / 32), 1u << (agent % 32));
    env.model.release(agent);
    env.agent(agent).release_quarantine();
}

// every register and the interrupt pin, once the events have had time to show
inline void expect_registers(Env& env, const char* when) {
    env.run(40);
    for (const RegSpec& spec : register_table()) expect_reg(env, spec.offset, when);
    env.run(4);
    check(env, env.irq == env.regs.irq(), "%s: irq is %d, expected %d (status 0x%05x, enable "
          "0x%05x)", when, env.irq, env.regs.irq(), env.regs.read(REG_IRQ_STATUS),
          env.regs.read(REG_IRQ_ENABLE));
}

}  // namespace lhn::steps
