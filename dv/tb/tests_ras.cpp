// Tests of the registers, timeouts, resends, quarantine, watchdog and scrubber
#include <algorithm>
#include <cstdarg>
#include <cstdio>

#include "env.h"
#include "ram_flip.h"
#include "tests.h"

namespace lhn {

namespace {

constexpr int LAST_ATTEMPT = 3;
constexpr int RAM_DIR_BANK0 = 0;
constexpr int DIR_BANKS = 4;

void check(Env& env, bool condition, const char* format, ...)
    __attribute__((format(printf, 3, 4)));

void check(Env& env, bool condition, const char* format, ...) {
    if (condition) return;
    char text[400];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    env.report.error("check failed: %s", text);
}

uint64_t line_at(int set, int index) {
    return (static_cast<uint64_t>(index + 1) << 15) | (static_cast<uint64_t>(set) << 4);
}

struct Lines {
    int set;
    int next = 0;
    explicit Lines(int first_set) : set(first_set) {}
    uint64_t fresh() { return line_at((set + 41 * next++) % SETS, 3); }
};

// requests

int start(Env& env, int agent, int op, uint64_t line, const IssueOptions& options = {}) {
    const int handle = env.agent(agent).issue(op, line, options);
    if (handle < 0) throw TestAbort("issue refused");
    return handle;
}

void wait_done(Env& env, int agent, int handle, uint64_t limit = 20000) {
    char what[120];
    const auto& request = env.agent(agent).request(handle);
    std::snprintf(what, sizeof what, "%s of agent %d line 0x%llx", req_op_name(request.op), agent,
                  static_cast<unsigned long long>(request.line));
    env.run_until([&] { return env.agent(agent).done(handle); }, limit, what);
}

int complete(Env& env, int agent, int op, uint64_t line, const IssueOptions& options = {}) {
    const int handle = start(env, agent, op, line, options);
    wait_done(env, agent, handle);
    return handle;
}

void own(Env& env, int agent, uint64_t line, bool dirty) {
    complete(env, agent, REQ_READ_UNIQUE, line);
    if (dirty) env.agent(agent).store_random(line);
}

void share(Env& env, const std::vector<int>& agents, uint64_t line) {
    for (int agent : agents) complete(env, agent, REQ_READ_SHARED, line);
}

const Agent::Request& request_of(Env& env, int agent, int handle) {
    return env.agent(agent).request(handle);
}

bool poisoned(const LineData& data) { return data.poison[0] && data.poison[1]; }

// registers

uint32_t reg_read(Env& env, int offset) {
    const size_t before = env.apb.log.size();
    env.apb_read(offset);
    env.run_until([&] { return env.apb.log.size() > before; }, 64, "an APB read");
    const Apb::Op& done = env.apb.log.back();
    check(env, !done.slverr || !env.regs.mapped(offset), "PSLVERR on a read of register 0x%03x",
          offset);
    return done.data;
}

void reg_write(Env& env, int offset, uint32_t data) {
    const size_t before = env.apb.log.size();
    env.apb_write(offset, data);
    env.run_until([&] { return env.apb.log.size() > before; }, 64, "an APB write");
    env.regs.write(offset, data);
}

void expect_reg(Env& env, int offset, const char* when) {
    const uint32_t seen = reg_read(env, offset);
    const uint32_t expected = env.regs.read(offset);
    const uint32_t loose = env.regs.dont_care(offset);
    const RegSpec* spec = find_register(offset);
    check(env, (seen & ~loose) == (expected & ~loose), "%s %s reads 0x%08x, expected 0x%08x",
          when, spec ? spec->name : "register", seen, expected);
}

void expect_all_regs(Env& env, const char* when) {
    for (const RegSpec& spec : register_table()) expect_reg(env, spec.offset, when);
}

void expect_irq(Env& env, const char* when) {
    env.run(4);
    check(env, env.irq == env.regs.irq(), "%s: irq is %d, expected %d (status 0x%04x, enable "
          "0x%04x)", when, env.irq, env.regs.irq(), env.regs.read(REG_IRQ_STATUS),
          env.regs.read(REG_IRQ_ENABLE));
}

void set_timeout(Env& env, uint32_t cycles) { reg_write(env, REG_SNOOP_TIMEOUT, cycles); }

// Every RAS test raises interrupts on purpose, and the APB checks replace the pin check.
void ras_setup(Env& env, uint32_t timeout) {
    env.check_irq = false;
    if (timeout) set_timeout(env, timeout);
}

void expect_quarantine_regs(Env& env, const char* when) {
    for (int i = 0; i < 4; ++i) expect_reg(env, REG_QUARANTINE0 + 4 * i, when);
    expect_reg(env, REG_IRQ_STATUS, when);
    expect_reg(env, REG_QUARANTINE_DROP_COUNT, when);
    expect_irq(env, when);
}

void release_agent(Env& env, int agent) {
    reg_write(env, REG_QUARANTINE0 + 4 * (agent / 32), 1u << (agent % 32));
    env.model.release(agent);
    env.agent(agent).release_quarantine();
}

void sync_drop_count(Env& env) {
    env.regs.count(REG_QUARANTINE_DROP_COUNT, env.quarantine_drops);
    env.quarantine_drops = 0;
}

// directed: registers

void test_registers_reset(Env& env) {
    env.check_irq = false;
    // every register in the first cycles after reset, before the init walk ends
    env.reset_dut(6, false);
    for (const RegSpec& spec : register_table()) env.apb_read(spec.offset);
    const size_t first = env.apb.log.size();
    env.run_until([&] { return env.apb.queue.empty() && env.apb.phase == Apb::IDLE; }, 400,
                  "the reads after reset");
    check(env, !env.init_done, "the init walk ended before the register reads did");
    size_t index = first - register_table().size();
    for (const RegSpec& spec : register_table()) {
        const Apb::Op& done = env.apb.log.at(index++);
        check(env, done.addr == spec.offset && !done.slverr && done.data == spec.reset,
              "%s after reset: 0x%08x%s, expected 0x%08x", spec.name, done.data,
              done.slverr ? " with PSLVERR" : "", spec.reset);
    }
    env.wait_init();

    // unmapped words answer PSLVERR, mapped ones never
    int errors = 0, mapped_errors = 0;
    for (int offset = 0; offset < 0x1000; offset += 4) {
        const size_t before = env.apb.log.size();
        env.apb_read(offset);
        env.run_until([&] { return env.apb.log.size() > before; }, 64, "an APB read");
        const bool slverr = env.apb.log.back().slverr;
        if (env.regs.mapped(offset)) {
            mapped_errors += slverr;
        } else {
            errors += !slverr;
            check(env, env.apb.log.back().data == 0 || errors > 4,
                  "unmapped read of 0x%03x returns 0x%08x", offset, env.apb.log.back().data);
        }
    }
    check(env, errors == 0, "%d unmapped reads without PSLVERR", errors);
    check(env, mapped_errors == 0, "%d mapped reads with PSLVERR", mapped_errors);
    const size_t before = env.apb.log.size();
    env.apb_write(0x0fc, 0xffffffffu);
    env.apb_write(0x064, 0xffffffffu);
    env.run_until([&] { return env.apb.log.size() >= before + 2; }, 64, "unmapped writes");
    check(env, env.apb.log[before].slverr && env.apb.log[before + 1].slverr,
          "an unmapped write completed without PSLVERR");
    expect_all_regs(env, "after unmapped writes");
}

void test_registers_access(Env& env) {
    env.check_irq = false;
    const uint32_t patterns[] = {0xffffffffu, 0x00000000u, 0xa5a5a5a5u, 0x5a5a5a5au, 0x00000001u};

    // read-write fields keep what was written, read-only ones ignore writes
    for (const RegSpec& spec : register_table()) {
        if (spec.offset == REG_CTRL) continue;
        for (uint32_t pattern : patterns) {
            if (spec.access == REG_RW1C || spec.access == REG_COUNTER) pattern = 0xffffffffu;
            reg_write(env, spec.offset, pattern);
            expect_reg(env, spec.offset, "after a write");
        }
    }
    for (uint32_t pattern : {0x2u, 0x0u, 0xfffffffcu})
        reg_write(env, REG_CTRL, pattern), expect_reg(env, REG_CTRL, "CTRL");

    // back to back: a write and its read in consecutive transfers, then a run of reads
    for (uint32_t value : {0x1234u, 0x00beefu, 0x0400u}) {
        const size_t before = env.apb.log.size();
        env.apb_write(REG_SNOOP_TIMEOUT, value);
        env.apb_read(REG_SNOOP_TIMEOUT);
        env.apb_write(REG_WATCHDOG, value << 4);
        env.apb_read(REG_WATCHDOG);
        env.apb_read(REG_SNOOP_TIMEOUT);
        env.run_until([&] { return env.apb.log.size() >= before + 5; }, 64, "back-to-back");
        env.regs.write(REG_SNOOP_TIMEOUT, value);
        env.regs.write(REG_WATCHDOG, value << 4);
        check(env, env.apb.log[before + 1].data == env.regs.read(REG_SNOOP_TIMEOUT) &&
                   env.apb.log[before + 4].data == env.regs.read(REG_SNOOP_TIMEOUT) &&
                   env.apb.log[before + 3].data == env.regs.read(REG_WATCHDOG),
              "back-to-back accesses read 0x%x, 0x%x, 0x%x", env.apb.log[before + 1].data,
              env.apb.log[before + 3].data, env.apb.log[before + 4].data);
    }

    // PSTRB and PPROT are ignored
    for (int variant = 0; variant < 8; ++variant) {
        Apb::Op op;
        op.write = true;
        op.addr = REG_SCRUB_INTERVAL;
        op.data = 0x00100010u * static_cast<uint32_t>(variant + 1);
        op.strb = static_cast<uint32_t>(variant * 2) & 0xfu;
        op.prot = variant;
        const size_t before = env.apb.log.size();
        env.apb_access(op);
        Apb::Op read;
        read.addr = REG_SCRUB_INTERVAL;
        read.prot = 7 - variant;
        read.strb = static_cast<uint32_t>(variant);
        env.apb_access(read);
        env.run_until([&] { return env.apb.log.size() >= before + 2; }, 64, "PSTRB write");
        env.regs.write(REG_SCRUB_INTERVAL, op.data);
        check(env, !env.apb.log[before].slverr && !env.apb.log[before + 1].slverr,
              "PSLVERR with PSTRB 0x%x PPROT %d", op.strb, op.prot);
        check(env, env.apb.log[before + 1].data == env.regs.read(REG_SCRUB_INTERVAL),
              "write with PSTRB 0x%x reads back 0x%08x, expected 0x%08x", op.strb,
              env.apb.log[before + 1].data, env.regs.read(REG_SCRUB_INTERVAL));
    }

    // defaults back, so the design runs as after reset
    for (const RegSpec& spec : register_table())
        if (spec.access == REG_RW) reg_write(env, spec.offset, spec.reset);
    expect_all_regs(env, "after restoring the reset values");
}

// directed: counters, logs and interrupts

// Parity errors on the three input channels in one cycle, repeated.
void test_counters_same_cycle(Env& env) {
    ras_setup(env, 0);
    const int rounds = 10;
    Lines lines(300);
    for (int round = 0; round < rounds; ++round) {
        const uint64_t at = env.now + 6;
        env.agent(32).issue_dropped(REQ_READ_NOSNP, lines.fresh(), true);
        env.agent(32).req_out.back().ready_at = at;
        env.agent(33).send_bogus_srsp(SRSP_INV_ACK, 5, 0, 0, true);
        env.agent(33).srsp_out.back().ready_at = at;
        env.agent(34).send_bogus_din(DIN_SNOOP, 5, 0, 0, true);
        env.agent(34).din_out.back().ready_at = at;
        env.run(30);
    }
    env.regs.count(REG_PARITY_COUNT, rounds * (1 + 1 + BEATS));
    env.regs.raise(IRQ_REQ_PARITY);
    env.regs.raise(IRQ_ANSWER_PARITY);
    env.regs.log(REG_REQ_ERR_LOG, RasRegs::req_log(REQ_ERR_HEADER, 32, 255));
    // the answer log takes one of the two parity errors of the first cycle
    env.regs.log(REG_ANSWER_ERR_LOG, RasRegs::answer_log(ANSWER_PARITY, 0, 0, 0));
    env.regs.set_dont_care(REG_ANSWER_ERR_LOG, 0x037f7f00u);
    expect_reg(env, REG_PARITY_COUNT, "after parity errors on every input in one cycle");
    expect_reg(env, REG_REQ_ERR_LOG, "after parity errors");
    expect_reg(env, REG_ANSWER_ERR_LOG, "after parity errors");
    expect_reg(env, REG_IRQ_STATUS, "after parity errors");
    expect_irq(env, "parity bits are not enabled at reset");
    const uint32_t agent = (reg_read(env, REG_ANSWER_ERR_LOG) >> 8) & 0x7f;
    check(env, agent == 33 || agent == 34, "answer log names agent %u", agent);

    // unexpected answers on both answer channels in one cycle
    for (int round = 0; round < rounds; ++round) {
        const uint64_t at = env.now + 6;
        env.agent(33).send_bogus_srsp(SRSP_NO_COPY, 9, 0, 0, false);
        env.agent(33).srsp_out.back().ready_at = at;
        env.agent(34).send_bogus_din(DIN_SNOOP_FWD, 9, 0, 0, false);
        env.agent(34).din_out.back().ready_at = at;
        env.run(30);
    }
    // a data answer counts once per message
    env.regs.count(REG_UNEXPECTED_COUNT, 2 * rounds);
    env.regs.raise(IRQ_UNEXPECTED);
    expect_reg(env, REG_UNEXPECTED_COUNT, "after unexpected answers in one cycle");

    // any write clears a counter, the logs keep their first error until cleared
    reg_write(env, REG_PARITY_COUNT, 0x1234u);
    expect_reg(env, REG_PARITY_COUNT, "after a write");
    env.agent(35).issue_dropped(REQ_READ_NOSNP, lines.fresh(), true);
    env.run(30);
    env.regs.count(REG_PARITY_COUNT);
    env.regs.log(REG_REQ_ERR_LOG, RasRegs::req_log(REQ_ERR_HEADER, 35, 255));
    expect_reg(env, REG_PARITY_COUNT, "after one more error");
    expect_reg(env, REG_REQ_ERR_LOG, "first error kept");
    reg_write(env, REG_REQ_ERR_LOG, 1);
    expect_reg(env, REG_REQ_ERR_LOG, "log cleared");
    env.agent(35).issue_dropped(REQ_READ_NOSNP, lines.fresh(), true);
    env.run(30);
    env.regs.count(REG_PARITY_COUNT);
    env.regs.log(REG_REQ_ERR_LOG, RasRegs::req_log(REQ_ERR_HEADER, 35, 255));
    expect_reg(env, REG_REQ_ERR_LOG, "log re-armed");
    expect_all_regs(env, "at the end");
}

void test_irq_enable_clear(Env& env) {
    ras_setup(env, 0);
    Lines lines(320);

    // credit misuse, logged and counted, interrupt status only
    IssueOptions claim;
    claim.claim_credit = true;
    const int handle = complete(env, 3, REQ_READ_SHARED, lines.fresh(), claim);
    env.regs.count(REG_CREDIT_MISUSE_COUNT);
    env.regs.raise(IRQ_CREDIT_MISUSE);
    env.regs.log(REG_REQ_ERR_LOG,
                 RasRegs::req_log(REQ_ERR_MISUSE, 3, request_of(env, 3, handle).txn));
    expect_all_regs(env, "after credit misuse");
    expect_irq(env, "misuse is not enabled");

    // enable, clear, disable
    reg_write(env, REG_IRQ_ENABLE, env.regs.read(REG_IRQ_ENABLE) | (1u << IRQ_CREDIT_MISUSE));
    expect_irq(env, "misuse enabled");
    reg_write(env, REG_IRQ_STATUS, 1u << IRQ_REQ_PARITY);
    expect_reg(env, REG_IRQ_STATUS, "clearing a bit that is not set");
    expect_irq(env, "misuse still set");
    reg_write(env, REG_IRQ_STATUS, 1u << IRQ_CREDIT_MISUSE);
    expect_irq(env, "misuse cleared");

    // an AXI write error is enabled at reset, so irq follows at once
    const uint64_t line = lines.fresh();
    own(env, 4, line, true);
    env.ddr.force_write_error(line, 2);
    complete(env, 4, REQ_WRITEBACK_FULL, line);
    env.quiesce();
    env.regs.count(REG_AXI_ERROR_COUNT);
    env.regs.raise(IRQ_AXI_WRITE);
    env.regs.log(REG_AXI_ERR_LOG, 1u | 2u | (2u << 2));
    const uint64_t address = line;
    env.regs.set_dont_care(REG_AXI_ERR_LINE_LO, 0);
    check(env, reg_read(env, REG_AXI_ERR_LINE_LO) == static_cast<uint32_t>(address) &&
               reg_read(env, REG_AXI_ERR_LINE_HI) == static_cast<uint32_t>(address >> 32),
          "AXI error line address does not name line 0x%llx",
          static_cast<unsigned long long>(address));
    expect_reg(env, REG_AXI_ERR_LOG, "after a write error");
    expect_reg(env, REG_AXI_ERROR_COUNT, "after a write error");
    expect_irq(env, "AXI write error");
    reg_write(env, REG_IRQ_ENABLE, 0);
    expect_irq(env, "every source disabled");
    reg_write(env, REG_IRQ_ENABLE, IRQ_BITS);
    expect_irq(env, "every source enabled");
    reg_write(env, REG_IRQ_STATUS, IRQ_BITS);
    expect_irq(env, "every bit cleared");
    expect_all_regs(env, "at the end");
}

// directed: resends

enum SnoopKind { KIND_INVALIDATE, KIND_FORWARD, KIND_RECALL };

const char* kind_name(int kind) {
    return kind == KIND_INVALIDATE ? "invalidate" : kind == KIND_FORWARD ? "forward" : "recall";
}

// One snoop whose first `lost` attempts never reach the agent, so it answers attempt `lost`.
void lost_snoops(Env& env, int lost) {
    const uint32_t timeout = 150;
    ras_setup(env, timeout);
    Lines lines(400 + 16 * lost);
    for (int kind : {KIND_INVALIDATE, KIND_FORWARD, KIND_RECALL}) {
        for (int round = 0; round < 2; ++round) {
            const uint64_t line = lines.fresh();
            const int target = 1 + kind * 2 + round, requester = 10 + kind * 2 + round;
            int handle = -1;
            if (kind == KIND_INVALIDATE) {
                share(env, {target}, line);
                env.agent(target).faults.lose_snoops(line, 0, lost - 1);
                handle = start(env, requester, REQ_READ_UNIQUE, line);
            } else if (kind == KIND_FORWARD) {
                own(env, target, line, round == 1);
                env.agent(target).faults.lose_snoops(line, 0, lost - 1);
                handle = start(env, requester, REQ_READ_SHARED, line);
            } else {
                own(env, target, line, true);
                env.agent(target).faults.lose_snoops(line, 0, lost - 1);
                handle = start(env, 32 + round, REQ_READ_NOSNP, line);
            }
            const int agent = kind == KIND_RECALL ? 32 + round : requester;
            const int resends = env.model.resends;
            wait_done(env, agent, handle);
            const auto& request = request_of(env, agent, handle);
            check(env, env.model.resends - resends == lost, "%s: %d resends, expected %d",
                  kind_name(kind), env.model.resends - resends, lost);
            check(env, request.done_cycle - request.accept_cycle >= lost * timeout,
                  "%s lost %d times completed after %llu cycles, under %d timeouts",
                  kind_name(kind), lost,
                  static_cast<unsigned long long>(request.done_cycle - request.accept_cycle),
                  lost);
            check(env, !poisoned(request.received), "%s recovered by a resend returned poison",
                  kind_name(kind));
            complete(env, 35, REQ_READ_NOSNP, line);
        }
    }
    expect_quarantine_regs(env, "no agent quarantined");
    expect_reg(env, REG_UNEXPECTED_COUNT, "resends alone");
}

// Quarantine with a waiter of every kind. Each round quarantines its own agent, which is
// released at the end of the round.
void test_quarantine_waiters(Env& env) {
    const uint32_t timeout = 120;
    ras_setup(env, timeout);
    Lines lines(600);
    for (int kind = 0; kind < 5; ++kind) {
        const int silent = 2 + kind, requester = 12 + kind;
        const uint64_t line = lines.fresh();
        int handle = -1, agent = requester;
        uint64_t written = 0;
        switch (kind) {
            case 0:  // read behind an invalidation
                share(env, {silent, 20}, line);
                env.agent(silent).faults.lose_snoops(line, 0, LAST_ATTEMPT);
                handle = start(env, requester, REQ_READ_UNIQUE, line);
                break;
            case 1:  // forward to the owner
                own(env, silent, line, true);
                env.agent(silent).faults.lose_snoops(line, 0, LAST_ATTEMPT);
                handle = start(env, requester, REQ_READ_SHARED, line);
                break;
            case 2:  // recall of the owner
                own(env, silent, line, true);
                env.agent(silent).faults.lose_snoops(line, 0, LAST_ATTEMPT);
                agent = 33;
                handle = start(env, agent, REQ_READ_NOSNP, line);
                break;
            case 3:  // CleanUnique behind an invalidation
                share(env, {silent, requester}, line);
                env.agent(silent).faults.lose_snoops(line, 0, LAST_ATTEMPT);
                handle = start(env, requester, REQ_CLEAN_UNIQUE, line);
                break;
            case 4: {  // the silent agent's own writeback waits for data
                written = lines.fresh();
                own(env, silent, written, true);
                env.agent(silent).faults.write[written].lose = true;
                complete(env, silent, REQ_WRITEBACK_FULL, written);
                share(env, {silent}, line);
                env.agent(silent).faults.lose_snoops(line, 0, LAST_ATTEMPT);
                handle = start(env, requester, REQ_READ_UNIQUE, line);
                break;
            }
        }
        wait_done(env, agent, handle, 8 * timeout + 4000);
        const auto& request = request_of(env, agent, handle);
        check(env, env.agent(silent).quarantined, "round %d: agent %d never lost its last "
              "attempt", kind, silent);
        if (kind == 3)
            check(env, request.status == STATUS_POISON, "CleanUnique waiting on a quarantined "
                  "sharer completed with status %d", request.status);
        else
            check(env, poisoned(request.received), "round %d: waiter on a quarantined agent got "
                  "data without poison", kind);
        check(env, request.done_cycle - request.accept_cycle >= 4 * timeout,
              "round %d: waiter completed %llu cycles after acceptance, before four timeouts",
              kind, static_cast<unsigned long long>(request.done_cycle - request.accept_cycle));
        env.run(200);
        sync_drop_count(env);
        expect_quarantine_regs(env, "quarantined");

        // later requests of the line see the poison that the model expects
        complete(env, 34, REQ_READ_NOSNP, line);
        if (written) {
            const int read = complete(env, 34, REQ_READ_NOSNP, written);
            check(env, poisoned(request_of(env, 34, read).received),
                  "writeback data that never came read back without poison");
        }
        release_agent(env, silent);
        expect_quarantine_regs(env, "released");
    }
}

// The agent quarantined while it owns other lines and has a writeback whose data never
// comes. Its owned lines are lost: read back and written with poison.
void test_dr08_lost_line(Env& env) {
    const uint32_t timeout = 100;
    ras_setup(env, timeout);
    Lines lines(700);
    const int silent = 5;
    const uint64_t dirty = lines.fresh(), clean = lines.fresh(), writeback = lines.fresh();
    const uint64_t trigger = lines.fresh();
    own(env, silent, dirty, true);
    own(env, silent, clean, false);
    own(env, silent, writeback, true);
    env.agent(silent).faults.write[writeback].beats = 1;
    complete(env, silent, REQ_WRITEBACK_PARTIAL, writeback);
    share(env, {silent, 6}, trigger);
    env.agent(silent).faults.lose_snoops(trigger, 0, LAST_ATTEMPT);
    complete(env, 7, REQ_READ_UNIQUE, trigger);
    env.run(200);
    env.agent(silent).drop_withheld_data();

    for (uint64_t line : {dirty, clean, writeback}) {
        const int read = complete(env, 8, REQ_READ_SHARED, line);
        check(env, poisoned(request_of(env, 8, read).received), "line 0x%llx of the quarantined "
              "agent read back without poison", static_cast<unsigned long long>(line));
        const int again = complete(env, 33, REQ_READ_NOSNP, line);
        check(env, poisoned(request_of(env, 33, again).received), "line 0x%llx lost its poison "
              "after the first touch", static_cast<unsigned long long>(line));
    }
    env.regs.raise(IRQ_LOST_LINE);
    sync_drop_count(env);
    expect_quarantine_regs(env, "after lost lines");
    check(env, env.model.lost_lines >= 2, "%d lost lines seen, expected the two owned lines",
          env.model.lost_lines);
}

// A late answer to an attempt of a tracker that has retired is dropped and counted.
void test_late_answer_after_resend(Env& env) {
    const uint32_t timeout = 200;
    ras_setup(env, timeout);
    Lines lines(800);
    const uint64_t line = lines.fresh();
    share(env, {1, 2}, line);
    env.agent(1).faults.delay_snoop(line, 0, timeout + 60);
    env.agent(1).faults.delay_snoop(line, 1, 3 * timeout);
    const int handle = complete(env, 3, REQ_READ_UNIQUE, line);
    check(env, env.model.resends == 1, "%d resends, expected one", env.model.resends);

    // reuse every home ID while the late answer is on its way
    std::vector<std::pair<int, int>> handles;
    for (int round = 0; round < 3; ++round) {
        for (int agent = 8; agent < 30; ++agent)
            handles.push_back({agent, start(env, agent, REQ_READ_SHARED, lines.fresh())});
        for (auto [agent, h] : handles) wait_done(env, agent, h);
        handles.clear();
    }
    env.quiesce();
    check(env, env.model.late_answers_dropped == 1, "%d late answers dropped, expected one",
          env.model.late_answers_dropped);
    env.regs.raise(IRQ_UNEXPECTED);
    expect_reg(env, REG_UNEXPECTED_COUNT, "after the late answer");
    expect_reg(env, REG_ANSWER_ERR_LOG, "after the late answer");
    complete(env, 33, REQ_READ_NOSNP, line);
    (void)handle;
}

// The owner serves attempt 0 of a forward but its answer is late, and the resent forward
// finds it in S. The requester must receive the line once.
void test_dr09_resent_forward(Env& env) {
    const uint32_t timeout = 150;
    ras_setup(env, timeout);
    Lines lines(900);
    for (int round = 0; round < 4; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = 1 + round, requester = 10 + round;
        own(env, owner, line, round % 2 == 0);
        env.agent(owner).faults.delay_snoop(line, 0, timeout + 80);
        const int op = round < 2 ? REQ_READ_SHARED : REQ_READ_UNIQUE;
        const int handle = complete(env, requester, op, line);
        check(env, env.model.resends >= round + 1, "no resend in round %d", round);
        check(env, !poisoned(request_of(env, requester, handle).received), "poison after a "
              "resent forward");
        complete(env, 33, REQ_READ_NOSNP, line);
    }
    expect_quarantine_regs(env, "after resent forwards");
}

// directed: counterexamples of the message model that need a resend

void test_model_forward_resend_nocopy_first(Env& env) {
    const uint32_t timeout = 150;
    ras_setup(env, timeout);
    Lines lines(1000);
    for (int round = 0; round < 2; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = 1 + round, requester = 10 + round;
        own(env, owner, line, round == 1);
        env.agent(owner).faults.hold[{line, 0}] = timeout + 100;
        env.agent(owner).faults.delay_snoop(line, 1, 200);
        const int before = env.model.forwards_no_copy;
        complete(env, requester, REQ_READ_SHARED, line);
        check(env, env.model.forwards_no_copy == before, "the NoCopy to attempt 0 settled the "
              "forward");
        check(env, env.model.dir_state(line) == DIR_S &&
                   env.model.dir_presence(line) == (agent_bit(owner) | agent_bit(requester)),
              "directory after the resent forward is not S with owner and requester");
        complete(env, 33, REQ_READ_NOSNP, line);
    }
}

void test_model_recall_resend_nocopy(Env& env) {
    const uint32_t timeout = 150;
    ras_setup(env, timeout);
    Lines lines(1100);
    for (int round = 0; round < 2; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = 1 + round;
        own(env, owner, line, true);
        env.agent(owner).faults.delay_snoop(line, 0, timeout + 200);
        const LineData expected = env.golden.get(line);
        const int handle = complete(env, 32 + round, REQ_READ_NOSNP, line);
        check(env, request_of(env, 32 + round, handle).received.bytes == expected.bytes,
              "ReadNoSnp after a resent recall did not return the owner's data");
        complete(env, 34, REQ_READ_NOSNP, line);
    }
}

void test_model_forward_repeat_shared(Env& env) {
    const uint32_t timeout = 150;
    ras_setup(env, timeout);
    Lines lines(1200);
    for (int round = 0; round < 2; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = 1 + round, requester = 10 + round;
        own(env, owner, line, false);
        env.agent(owner).faults.delay_snoop(line, 0, timeout + 100);
        complete(env, requester, REQ_READ_SHARED, line);
        env.run(400);
        check(env, env.agent(owner).state(line) == Agent::S, "owner left S after the repeated "
              "forward");
        complete(env, 33, REQ_READ_NOSNP, line);
    }
}

void test_model_late_answer_owner_reuse(Env& env) {
    const uint32_t timeout = 300;
    ras_setup(env, timeout);
    Lines lines(1300);
    for (int round = 0; round < 2; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = 1 + round, requester = 10 + round;
        own(env, owner, line, false);
        env.agent(owner).faults.delay_snoop(line, 0, timeout + 40);
        env.agent(owner).faults.delay_snoop(line, 1, 150);
        complete(env, requester, REQ_READ_SHARED, line);
        const int upgrade = complete(env, requester, REQ_CLEAN_UNIQUE, line);
        check(env, env.agent(owner).state(line) == Agent::I, "the old owner keeps a copy after "
              "the CleanUnique");
        check(env, request_of(env, requester, upgrade).status == STATUS_OK, "CleanUnique status "
              "%d", request_of(env, requester, upgrade).status);
        complete(env, 33, REQ_READ_NOSNP, line);
    }
}

// directed: credits of quarantined agents

// An agent that is owed a credit is quarantined before a tracker frees. It must never be
// granted, and every other retried request still completes.
void test_credit_to_quarantined(Env& env) {
    const uint32_t timeout = 100;
    ras_setup(env, timeout);
    Lines lines(1400);
    const int silent = 4;
    const uint64_t trigger = lines.fresh();
    share(env, {silent}, trigger);
    env.agent(silent).faults.lose_snoops(trigger, 0, LAST_ATTEMPT);
    env.ddr.config.latency = 1500;
    const int upgrade = start(env, 20, REQ_READ_UNIQUE, trigger);

    std::vector<std::pair<int, int>> handles;
    for (int agent = 8; agent < 32; ++agent)
        if (agent != 20)
            for (int k = 0; k < 3; ++k)
                handles.push_back({agent, start(env, agent, REQ_READ_SHARED, lines.fresh())});
    env.run(100);
    const int retried = start(env, silent, REQ_READ_SHARED, lines.fresh());
    env.run_until([&] { return request_of(env, silent, retried).retries > 0; }, 2000,
                  "a Retry for the agent to be quarantined");
    env.run_until([&] { return env.agent(silent).quarantined; }, 8 * timeout + 2000,
                  "the quarantine");
    wait_done(env, 20, upgrade, 10000);
    for (auto [agent, handle] : handles) wait_done(env, agent, handle, 20000);
    env.ddr.config.latency = 40;
    env.quiesce();
    check(env, env.model.retries[CLASS_READ] > 0, "no read was retried");
    sync_drop_count(env);
    expect_quarantine_regs(env, "after the quarantine");
}

// A granted credit that the agent never spends holds a tracker until the agent is
// quarantined. After that, 56 reads fit at once again.
void test_reclaimed_held_credit(Env& env) {
    const uint32_t timeout = 1000;
    ras_setup(env, timeout);
    Lines lines(1500);
    const int silent = 4;
    const uint64_t trigger = lines.fresh();
    share(env, {silent}, trigger);
    env.agent(silent).faults.lose_snoops(trigger, 0, LAST_ATTEMPT);
    env.agent(silent).faults.ignore_grants = true;
    env.ddr.config.latency = 600;
    const int upgrade = start(env, 20, REQ_READ_UNIQUE, trigger);

    std::vector<std::pair<int, int>> handles;
    for (int agent = 8; agent < 32; ++agent)
        if (agent != 20)
            for (int k = 0; k < 3; ++k)
                handles.push_back({agent, start(env, agent, REQ_READ_SHARED, lines.fresh())});
    env.run(50);
    start(env, silent, REQ_READ_SHARED, lines.fresh());
    for (auto [agent, handle] : handles) wait_done(env, agent, handle, 20000);
    env.run_until([&] { return env.agent(silent).faults.grants_ignored > 0; }, 5000,
                  "a grant to the agent that keeps it");
    env.run_until([&] { return env.agent(silent).quarantined; }, 8 * timeout, "the quarantine");
    wait_done(env, 20, upgrade, 10000);
    env.run(200);

    // 56 reads in flight at once need every tracker outside the writeback reserve
    const int retries = env.model.retries[CLASS_READ];
    handles.clear();
    for (int k = 0; k < TRACKERS - WB_RESERVE; ++k)
        handles.push_back({8 + k % 24, start(env, 8 + k % 24, REQ_READ_SHARED, lines.fresh())});
    for (auto [agent, handle] : handles) wait_done(env, agent, handle, 20000);
    check(env, env.model.retries[CLASS_READ] == retries, "%d of %d reads retried after the held "
          "tracker was reclaimed", env.model.retries[CLASS_READ] - retries,
          TRACKERS - WB_RESERVE);
    env.ddr.config.latency = 40;
    env.quiesce();
    sync_drop_count(env);
    expect_quarantine_regs(env, "after the reclaim");
}

// Requests of a quarantined agent complete with an error and change nothing. After its
// release through the register it is served again.
void test_quarantined_requests(Env& env) {
    const uint32_t timeout = 100;
    ras_setup(env, timeout);
    Lines lines(1600);
    const int silent = 6;
    const uint64_t trigger = lines.fresh();
    share(env, {silent}, trigger);
    env.agent(silent).faults.lose_snoops(trigger, 0, LAST_ATTEMPT);
    complete(env, 9, REQ_READ_UNIQUE, trigger);
    check(env, env.agent(silent).quarantined, "the agent was not quarantined");

    const uint64_t line = lines.fresh();
    int first_txn = -1;
    for (int op : {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_EVICT, REQ_READ_NOSNP}) {
        const int handle = complete(env, silent, op, line);
        const auto& request = request_of(env, silent, handle);
        if (first_txn < 0) first_txn = request.txn;
        check(env, request.status == STATUS_ERROR && request.last_rsp == RSP_COMP,
              "%s of a quarantined agent ended with %d status %d", req_op_name(op),
              request.last_rsp, request.status);
    }
    check(env, env.model.dir_state(line) == DIR_I, "a quarantined agent's request changed the "
          "directory");
    env.agent(silent).send_bogus_srsp(SRSP_INV_ACK, 3, 0, line, false);
    env.agent(silent).send_bogus_din(DIN_SNOOP, 3, 0, line, false);
    env.run(100);
    sync_drop_count(env);
    expect_reg(env, REG_REQ_ERR_LOG, "after requests of a quarantined agent");
    expect_quarantine_regs(env, "requests of a quarantined agent");

    release_agent(env, silent);
    expect_quarantine_regs(env, "after the release");
    const int handle = complete(env, silent, REQ_READ_SHARED, line);
    check(env, request_of(env, silent, handle).status == STATUS_OK &&
               request_of(env, silent, handle).got_data,
          "a released agent is not served");
    (void)first_txn;
}

// directed: watchdog and scrubber

void test_watchdog_withheld_beat(Env& env) {
    ras_setup(env, 0);
    const uint32_t bound = 2000;
    reg_write(env, REG_WATCHDOG, bound);
    Lines lines(1700);
    const uint64_t line = lines.fresh();
    own(env, 3, line, true);
    env.agent(3).faults.write[line].beats = 1;
    const int handle = complete(env, 3, REQ_WRITEBACK_FULL, line);
    const uint64_t start_cycle = env.agent(3).request(handle).accept_cycle;
    env.run(bound / 2);
    expect_reg(env, REG_IRQ_STATUS, "before the watchdog bound");
    env.run_until([&] { return env.irq; }, bound + 2000, "the watchdog interrupt");
    check(env, env.now - start_cycle >= bound, "watchdog fired %llu cycles after the data "
          "stopped, before its bound of %u", static_cast<unsigned long long>(env.now - start_cycle),
          bound);
    env.regs.raise(IRQ_WATCHDOG);
    env.agent(3).drop_withheld_data();
    env.model.write_data_withheld(line);
    expect_reg(env, REG_IRQ_STATUS, "after the watchdog");
    const int read = complete(env, 8, REQ_READ_SHARED, line);
    check(env, poisoned(env.agent(8).request(read).received), "a writeback cut by the watchdog "
          "read back without poison");
    reg_write(env, REG_IRQ_STATUS, 1u << IRQ_WATCHDOG);
    expect_irq(env, "watchdog cleared");
}

// A set lives in bank set[1:0], row set / 4.
constexpr int SCRUB_SET = 100;

void scrub_flip(Env& env, int bits) {
    ras_setup(env, 0);
    Lines lines(1800);
    for (int k = 0; k < 8; ++k) own(env, k, lines.fresh(), k % 2);
    env.quiesce();
    env.run(100);

    // flips land on the next reads of one row, which only the scrubber reads here
    const int bank = SCRUB_SET % DIR_BANKS, row = SCRUB_SET / DIR_BANKS;
    for (int bit = 0; bit < bits; ++bit)
        ram_flips.targets.push_back({RAM_DIR_BANK0 + bank, RAM_DIR_BANK0 + bank, row, 3 + 5 * bit});
    reg_write(env, REG_SCRUB_INTERVAL, 8);
    reg_write(env, REG_CTRL, 1);
    env.run_until([&] { return ram_flips.applied.size() >= 1; }, 8 * SCRUB_SET + 4000,
                  "the scrubber's read of the row");
    env.run(8 * 64);
    reg_write(env, REG_CTRL, 0);
    check(env, ram_flips.applied.size() == static_cast<size_t>(bits), "%zu of %d flips applied "
          "to the row", ram_flips.applied.size(), bits);
    ram_flips.targets.clear();
    const int set = SCRUB_SET;
    if (bits == 1) {
        env.regs.count(REG_DIR_CE_COUNT);
        env.regs.raise(IRQ_DIR_CE);
        env.regs.log(REG_DIR_ERR_LOG, static_cast<uint32_t>(set) << 16);
    } else {
        env.regs.count(REG_DIR_UE_COUNT);
        env.regs.raise(IRQ_DIR_UE);
        env.regs.log(REG_DIR_ERR_LOG, 2u | (static_cast<uint32_t>(set) << 16));
    }
    env.regs.set_dont_care(REG_DIR_ERR_LOG, 0x0000fff0u);
    env.regs.set_dont_care(REG_SCRUB_STATUS, 0x800007ffu);
    expect_reg(env, REG_DIR_CE_COUNT, "after the scrub pass");
    expect_reg(env, REG_DIR_UE_COUNT, "after the scrub pass");
    expect_reg(env, REG_DIR_ERR_LOG, "after the scrub pass");
    expect_reg(env, REG_IRQ_STATUS, "after the scrub pass");
    expect_irq(env, "after the scrub pass");
    check(env, ((reg_read(env, REG_DIR_ERR_LOG) >> 8) & 0xff) != 0, "syndrome zero in the log");

    // a corrected row stays corrected, the traffic after it sees a clean directory
    reg_write(env, REG_CTRL, 1);
    env.run(8 * 600);
    reg_write(env, REG_CTRL, 0);
    expect_reg(env, REG_DIR_CE_COUNT, "after a second pass");
    for (int k = 0; k < 8; ++k)
        complete(env, 20 + k, REQ_READ_SHARED, line_at((1800 + 41 * k) % SETS, 3));
}

void test_scrub_single_flip(Env& env) { scrub_flip(env, 1); }

void test_scrub_double_flip(Env& env) { scrub_flip(env, 2); }

}  // namespace

// The random error tests end with the registers, against the events the harness caused.
void check_error_registers(Env& env) {
    env.regs.count(REG_AXI_ERROR_COUNT, static_cast<uint64_t>(env.ddr.read_errors) +
                                            static_cast<uint64_t>(env.ddr.write_errors));
    env.regs.count(REG_RETRY_COUNT, static_cast<uint64_t>(env.model.retries[CLASS_READ]) +
                                        static_cast<uint64_t>(env.model.retries[CLASS_WRITEBACK]));
    if (env.ddr.read_errors) env.regs.raise(IRQ_AXI_READ);
    if (env.ddr.write_errors) env.regs.raise(IRQ_AXI_WRITE);
    if (env.ddr.read_errors + env.ddr.write_errors) {
        env.regs.log(REG_AXI_ERR_LOG, 0);
        env.regs.set_dont_care(REG_AXI_ERR_LOG, 0xeu);
        env.regs.set_dont_care(REG_AXI_ERR_LINE_LO, 0xffffffffu);
        env.regs.set_dont_care(REG_AXI_ERR_LINE_HI, 0x3ffu);
    }
    expect_all_regs(env, "after random errors");
    expect_irq(env, "after random errors");
}

std::vector<TestCase> ras_tests() {
    return {
        {"ras_registers_reset", 1, 40000, test_registers_reset},
        {"ras_registers_access", 1, 40000, test_registers_access},
        {"ras_counters_same_cycle", 1, 20000, test_counters_same_cycle},
        {"ras_irq_enable_clear", 1, 20000, test_irq_enable_clear},
        {"ras_snoop_lost_once", 1, 60000, [](Env& env) { lost_snoops(env, 1); }},
        {"ras_snoop_lost_twice", 1, 60000, [](Env& env) { lost_snoops(env, 2); }},
        {"ras_snoop_lost_three_times", 1, 80000, [](Env& env) { lost_snoops(env, 3); }},
        {"ras_quarantine_waiters", 1, 80000, test_quarantine_waiters},
        {"ras_quarantined_requests", 1, 40000, test_quarantined_requests},
        {"ras_credit_to_quarantined", 1, 80000, test_credit_to_quarantined},
        {"ras_reclaimed_held_credit", 1, 80000, test_reclaimed_held_credit},
        {"review_late_answer_after_resend", 1, 60000, test_late_answer_after_resend},
        {"dr08_quarantine_lost_line", 1, 60000, test_dr08_lost_line},
        {"dr09_resent_forward_no_double_data", 1, 60000, test_dr09_resent_forward},
        {"test_model_forward_resend_nocopy_first", 1, 40000,
         test_model_forward_resend_nocopy_first},
        {"test_model_recall_resend_nocopy", 1, 40000, test_model_recall_resend_nocopy},
        {"test_model_forward_repeat_shared", 1, 40000, test_model_forward_repeat_shared},
        {"test_model_late_answer_owner_reuse", 1, 40000, test_model_late_answer_owner_reuse},
        {"ras_watchdog_withheld_beat", 1, 40000, test_watchdog_withheld_beat},
        {"ras_scrub_single_flip", 1, 60000, test_scrub_single_flip},
        {"ras_scrub_double_flip", 1, 60000, test_scrub_double_flip},
    };
}

}  // namespace lhn
