// Tests of the registers, timeouts, resends, quarantine, watchdog and scrubber
#include <algorithm>
#include <cstdio>
#include <functional>
#include <set>

#include "amo_ref.h"
#include "env.h"
#include "ram_flip.h"
#include "test_steps.h"
#include "tests.h"

namespace lhn {

namespace {

using steps::check;
using steps::complete;
using steps::expect_reg;
using steps::expect_registers;
using steps::own;
using steps::partial_write;
using steps::release_agent;
using steps::reg_read;
using steps::reg_write;
using steps::share;
using steps::start;
using steps::wait_done;

constexpr uint64_t WAIT = 20000;  // cycles a request may take in these tests
constexpr int LAST_ATTEMPT = 3;
constexpr int RAM_DIR_BANK0 = 0;
constexpr int DIR_BANKS = 4;

uint64_t line_at(int set, int index) {
    return (static_cast<uint64_t>(index + 1) << 15) | (static_cast<uint64_t>(set) << 4);
}

struct Lines {
    int set;
    int next = 0;
    explicit Lines(int first_set) : set(first_set) {}
    uint64_t fresh() { return line_at((set + 41 * next++) % SETS, 3); }
};

const Agent::Request& request_of(Env& env, int agent, int handle) {
    return env.agent(agent).request(handle);
}

bool poisoned(const LineData& data) { return data.poison[0] && data.poison[1]; }

// registers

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

void expect_all_regs_except_scrub(Env& env, const char* when) {
    env.regs.set_dont_care(REG_SCRUB_STATUS, 0x800007ffu);
    expect_all_regs(env, when);
}

// directed: registers

void test_registers_reset(Env& env) {
    env.check_irq = false;
    const auto& table = register_table();

    // every register from the cycle the pin rises, through the reset synchronizer and
    // the init walk
    env.reset_dut(6, false);
    const size_t first = env.apb.log.size();
    for (const RegSpec& spec : table) env.apb_read(spec.offset);
    env.run_until([&] { return env.apb.log.size() >= first + table.size(); }, 400,
                  "the reads after reset");
    check(env, env.apb.log[first].addr == table.front().offset, "log order");
    check(env, !env.init_done, "the init walk ended before the register reads did");
    for (size_t i = 0; i < table.size(); ++i) {
        const Apb::Op& done = env.apb.log.at(first + i);
        check(env, done.addr == table[i].offset && !done.slverr && done.data == table[i].reset,
              "%s after reset: 0x%08x%s, expected 0x%08x", table[i].name.c_str(), done.data,
              done.slverr ? " with PSLVERR" : "", table[i].reset);
    }
    env.wait_init();

    // unmapped words read 0 with PSLVERR, mapped ones never raise it
    int missing = 0, spurious = 0, nonzero = 0;
    const size_t before = env.apb.log.size();
    for (int offset = 0; offset < 0x1000; offset += 4) env.apb_read(offset);
    env.run_until([&] { return env.apb.log.size() >= before + 1024; }, 4000, "the read sweep");
    for (int i = 0; i < 1024; ++i) {
        const Apb::Op& done = env.apb.log[before + static_cast<size_t>(i)];
        if (env.regs.mapped(done.addr)) {
            spurious += done.slverr;
        } else {
            missing += !done.slverr;
            nonzero += done.data != 0;
        }
    }
    check(env, missing == 0, "%d unmapped reads without PSLVERR", missing);
    check(env, nonzero == 0, "%d unmapped reads returned data", nonzero);
    check(env, spurious == 0, "%d mapped reads with PSLVERR", spurious);

    // unmapped writes are dropped with PSLVERR, writes to read-only registers without
    const size_t writes = env.apb.log.size();
    env.apb_write(0x0fc, 0xffffffffu);
    env.apb_write(0x16c, 0xffffffffu);
    env.apb_write(0xffc, 0xffffffffu);
    env.apb_write(REG_ID, 0);
    env.apb_write(REG_SCRUB_STATUS, 0xffffffffu);
    env.run_until([&] { return env.apb.log.size() >= writes + 5; }, 64, "the writes");
    for (int i = 0; i < 5; ++i) {
        const Apb::Op& done = env.apb.log[writes + static_cast<size_t>(i)];
        check(env, done.slverr == !env.regs.mapped(done.addr), "write to 0x%03x: PSLVERR %d",
              done.addr, done.slverr);
    }
    expect_all_regs(env, "after the writes");
}

void test_registers_access(Env& env) {
    env.check_irq = false;
    const uint32_t patterns[] = {0xffffffffu, 0x00000000u, 0xa5a5a5a5u, 0x5a5a5a5au, 0x00000001u,
                                 0x80000000u};

    // every access type with every pattern; scrub enable is left for the end
    for (const RegSpec& spec : register_table()) {
        if (spec.offset == REG_CTRL) continue;
        for (uint32_t pattern : patterns) {
            reg_write(env, spec.offset, pattern);
            expect_reg(env, spec.offset, "after a write");
        }
        if (spec.access == REG_RW) reg_write(env, spec.offset, spec.reset);
    }

    // back to back: writes and reads in consecutive transfers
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
        Apb::Op write;
        write.write = true;
        write.addr = REG_SCRUB_INTERVAL;
        write.data = 0x00100010u * static_cast<uint32_t>(variant + 1);
        write.strb = static_cast<uint32_t>(variant * 2) & 0xfu;
        write.prot = variant;
        Apb::Op read;
        read.addr = REG_SCRUB_INTERVAL;
        read.prot = 7 - variant;
        read.strb = static_cast<uint32_t>(variant);
        const size_t before = env.apb.log.size();
        env.apb_access(write);
        env.apb_access(read);
        env.run_until([&] { return env.apb.log.size() >= before + 2; }, 64, "PSTRB write");
        env.regs.write(REG_SCRUB_INTERVAL, write.data);
        check(env, !env.apb.log[before].slverr && !env.apb.log[before + 1].slverr,
              "PSLVERR with PSTRB 0x%x PPROT %d", write.strb, write.prot);
        check(env, env.apb.log[before + 1].data == env.regs.read(REG_SCRUB_INTERVAL),
              "write with PSTRB 0x%x reads back 0x%08x, expected 0x%08x", write.strb,
              env.apb.log[before + 1].data, env.regs.read(REG_SCRUB_INTERVAL));
    }
    reg_write(env, REG_SCRUB_INTERVAL, 0x1000);

    // scrub enable, with the scrubber then free to move its status
    for (uint32_t pattern : {0xfffffffeu, 0xffffffffu, 0x0u}) {
        reg_write(env, REG_CTRL, pattern);
        expect_reg(env, REG_CTRL, "CTRL");
    }
    expect_all_regs_except_scrub(env, "at the end");
}

// directed: counters, logs and interrupts

void test_counters_same_cycle(Env& env) {
    env.check_irq = false;
    const int rounds = 10;
    Lines lines(300);

    // parity errors on the three input channels in one cycle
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
    // the answer log takes the data-in parity error of the first cycle
    expect_registers(env, "after parity errors on every input in one cycle");
    check(env, env.regs.counter(CNT_DIN_HEADER_PARITY) == 2u * rounds, "model count");
    const uint32_t answer = reg_read(env, REG_ANSWER_ERR_LOG);
    check(env, ((answer >> 1) & 7) == ANSWER_DIN_HEADER && ((answer >> 8) & 0x7f) == 34,
          "answer log 0x%08x does not hold the data-in parity error of the first cycle",
          answer);

    // unexpected answers on both answer channels in one cycle, a data beat counts once
    for (int round = 0; round < rounds; ++round) {
        const uint64_t at = env.now + 6;
        env.agent(33).send_bogus_srsp(SRSP_NO_COPY, 9, 0, 0, false);
        env.agent(33).srsp_out.back().ready_at = at;
        env.agent(34).send_bogus_din(DIN_SNOOP_FWD, 9, 0, 0, false);
        env.agent(34).din_out.back().ready_at = at;
        env.agent(35).send_bogus_srsp(SRSP_COMP_ACK, 9, 0, 0, false);
        env.agent(35).srsp_out.back().ready_at = at + 1;
        env.run(30);
    }
    expect_registers(env, "after unexpected answers in one cycle");

    // a write clears a counter, the logs keep their first event until cleared
    reg_write(env, counter_offset(CNT_REQ_HEADER_PARITY), 0x1234u);
    reg_write(env, REG_REQ_ERR_LOG, LOG_OVERFLOW);
    expect_reg(env, REG_REQ_ERR_LOG, "overflow cleared");
    env.agent(35).issue_dropped(REQ_READ_NOSNP, lines.fresh(), true);
    env.run(30);
    expect_registers(env, "after one more header error");
    reg_write(env, REG_REQ_ERR_LOG, LOG_VALID);
    expect_reg(env, REG_REQ_ERR_LOG, "log cleared");
    env.agent(35).issue_dropped(11, lines.fresh(), false);
    env.run(30);
    expect_registers(env, "a reserved opcode re-arms the log");
}

void test_irq_enable_clear(Env& env) {
    env.check_irq = false;
    Lines lines(320);

    // credit misuse raises a status bit that is not enabled at reset
    IssueOptions claim;
    claim.claim_credit = true;
    complete(env, 3, REQ_READ_SHARED, lines.fresh(), claim, WAIT);
    expect_registers(env, "after credit misuse");

    reg_write(env, REG_IRQ_ENABLE, env.regs.read(REG_IRQ_ENABLE) | (1u << IRQ_CREDIT_MISUSE));
    expect_irq(env, "misuse enabled");
    reg_write(env, REG_IRQ_STATUS, 1u << IRQ_REQ_PARITY);
    expect_irq(env, "clearing a bit that is not set");
    reg_write(env, REG_IRQ_STATUS, 1u << IRQ_CREDIT_MISUSE);
    expect_irq(env, "misuse cleared");

    // a memory write error is enabled at reset
    const uint64_t line = lines.fresh();
    own(env, 4, line, true, WAIT);
    env.ddr.force_write_error(line, 2);
    complete(env, 4, REQ_WRITEBACK_FULL, line, {}, WAIT);
    env.quiesce();
    expect_registers(env, "after a write error");
    reg_write(env, REG_IRQ_ENABLE, 0);
    expect_irq(env, "every source disabled");
    reg_write(env, REG_IRQ_ENABLE, IRQ_BITS);
    expect_irq(env, "every source enabled");

    // a read error and payload parity on write data, both not enabled at reset
    const uint64_t other = lines.fresh();
    env.ddr.force_read_error(other, 3, 2);
    complete(env, 5, REQ_READ_SHARED, other, {}, WAIT);
    IssueOptions bad;
    bad.bad_payload = true;
    complete(env, 7, REQ_READ_SHARED, lines.fresh(), bad, WAIT);
    expect_registers(env, "after a read error and payload parity");
    reg_write(env, REG_IRQ_STATUS, IRQ_BITS);
    expect_registers(env, "every bit cleared");
    reg_write(env, REG_IRQ_ENABLE, IRQ_ENABLE_RESET);
    expect_registers(env, "at the end");
}

// directed: resends

enum SnoopKind { KIND_INVALIDATE, KIND_FORWARD, KIND_RECALL };

const char* kind_name(int kind) {
    return kind == KIND_INVALIDATE ? "invalidate" : kind == KIND_FORWARD ? "forward" : "recall";
}

// The first `lost` attempts of one snoop never reach the agent, so it answers attempt
// `lost`.
void lost_snoops(Env& env, int lost) {
    const uint32_t timeout = 150;
    ras_setup(env, timeout);
    Lines lines(400 + 16 * lost);
    for (int kind : {KIND_INVALIDATE, KIND_FORWARD, KIND_RECALL}) {
        for (int round = 0; round < 2; ++round) {
            const uint64_t line = lines.fresh();
            const int target = 1 + kind * 2 + round, requester = 10 + kind * 2 + round;
            int handle = -1, agent = requester;
            if (kind == KIND_INVALIDATE) {
                share(env, {target, 20}, line, WAIT);
                handle = start(env, requester, REQ_READ_UNIQUE, line);
            } else if (kind == KIND_FORWARD) {
                own(env, target, line, round == 1, WAIT);
                handle = start(env, requester, REQ_READ_SHARED, line);
            } else {
                own(env, target, line, true, WAIT);
                agent = 32 + round;
                handle = start(env, agent, REQ_READ_NOSNP, line);
            }
            env.agent(target).faults.lose_snoops(line, 0, lost - 1);
            const int resends = env.model.resends;
            wait_done(env, agent, handle, WAIT);
            const auto& request = request_of(env, agent, handle);
            check(env, env.model.resends - resends == lost, "%s: %d resends, expected %d",
                  kind_name(kind), env.model.resends - resends, lost);
            // a lost attempt is never answered, so the job waits for the timeout of
            // attempt 3 and data from the home waits with it; a forward's line comes
            // from the owner when it answers the attempt that reached it
            const uint64_t took = request.done_cycle - request.accept_cycle;
            const uint64_t first = kind == KIND_FORWARD ? lost : 4;
            check(env, took >= first * timeout, "%s lost %d times completed after %llu cycles, "
                  "under %llu timeouts", kind_name(kind), lost,
                  static_cast<unsigned long long>(took), static_cast<unsigned long long>(first));
            check(env, took <= first * (timeout + 16) + 300, "%s lost %d times completed after "
                  "%llu cycles", kind_name(kind), lost, static_cast<unsigned long long>(took));
            check(env, !poisoned(request.received), "%s recovered by a resend returned poison",
                  kind_name(kind));
            complete(env, 35, REQ_READ_NOSNP, line, {}, WAIT);
        }
    }
    expect_registers(env, "after the resends");
}

// Quarantine with a waiter of every kind. Each round quarantines its own agent, which is
// released at the end of the round.
void test_quarantine_waiters(Env& env) {
    const uint32_t timeout = 120;
    ras_setup(env, timeout);
    Lines lines(600);
    // the invalidation waiters first, then the owner's
    for (int kind : {0, 4, 3, 1, 2}) {
        const int silent = 2 + kind, requester = 12 + kind;
        const uint64_t line = lines.fresh();
        int handle = -1, agent = requester;
        uint64_t written = 0;
        switch (kind) {
            case 0:  // read behind an invalidation
                share(env, {silent, 20}, line, WAIT);
                handle = start(env, requester, REQ_READ_UNIQUE, line);
                break;
            case 1:  // forward to the owner
                own(env, silent, line, true, WAIT);
                handle = start(env, requester, REQ_READ_SHARED, line);
                break;
            case 2:  // recall of the owner
                own(env, silent, line, true, WAIT);
                agent = 33;
                handle = start(env, agent, REQ_READ_NOSNP, line);
                break;
            case 3:  // CleanUnique behind an invalidation
                share(env, {silent, requester}, line, WAIT);
                handle = start(env, requester, REQ_CLEAN_UNIQUE, line);
                break;
            default: {  // the silent agent's own writeback waits for its data
                written = lines.fresh();
                own(env, silent, written, true, WAIT);
                env.agent(silent).faults.write[written].lose = true;
                complete(env, silent, REQ_WRITEBACK_FULL, written, {}, WAIT);
                share(env, {silent, 21}, line, WAIT);
                handle = start(env, requester, REQ_READ_UNIQUE, line);
                break;
            }
        }
        env.agent(silent).faults.lose_snoops(line, 0, LAST_ATTEMPT);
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
        expect_registers(env, "after the quarantine");

        // the next requests of the lines see what the model expects
        complete(env, 34, REQ_READ_NOSNP, line, {}, WAIT);
        if (written) {
            const int read = complete(env, 34, REQ_READ_NOSNP, written, {}, WAIT);
            check(env, poisoned(request_of(env, 34, read).received),
                  "writeback data that never came read back without poison");
        }
        release_agent(env, silent);
        expect_registers(env, "after the release");
    }
}

// Agent `silent` owns a line dirty and shares another, and it answers no snoop of either.
// The invalidation of the shared line starts first, so its last timeout quarantines the
// agent while the forward or recall of the owned line is still at attempt 2 or 3. That
// job is lost by the other job's quarantine: the requester gets the line poisoned and the
// whole line is written with poison, neither before the quarantine, which the home model
// checks by cycle. In the first round the owned line's job starts half a timeout after
// the invalidation, so its attempt 3 leaves after the harness has quarantined the agent
// and before the home does.
void lost_by_other_job(Env& env, bool forward) {
    const uint32_t timeout = 120;
    ras_setup(env, timeout);
    Lines lines(forward ? 840 : 880);
    for (int round = 0; round < 2; ++round) {
        const int silent = (forward ? 2 : 4) + round, other = 20;
        const uint64_t line = lines.fresh(), trigger = lines.fresh();
        own(env, silent, line, true, WAIT);
        share(env, {silent, other}, trigger, WAIT);
        env.agent(silent).faults.lose_snoops(trigger, 0, LAST_ATTEMPT);
        env.agent(silent).faults.lose_snoops(line, 0, LAST_ATTEMPT);
        const int before = env.model.poisoned_waiters;

        const int invalidation = start(env, 7, REQ_READ_UNIQUE, trigger);
        env.run(round == 0 ? timeout / 2 : 3 * timeout / 2);
        const int agent = forward ? 12 + round : 33;
        const int handle = start(env, agent, forward ? REQ_READ_SHARED : REQ_READ_NOSNP, line);
        wait_done(env, 7, invalidation, 8 * timeout + 4000);
        wait_done(env, agent, handle, 8 * timeout + 4000);

        const auto& first = request_of(env, 7, invalidation);
        const auto& request = request_of(env, agent, handle);
        const char* what = forward ? "forward" : "recall";
        check(env, env.agent(silent).quarantined, "round %d: agent %d was not quarantined",
              round, silent);
        check(env, poisoned(first.received), "round %d: the read behind the lost invalidation "
              "got data without poison", round);
        check(env, poisoned(request.received), "round %d: the %s lost by the quarantine "
              "returned data without poison", round, what);
        check(env, env.model.poisoned_waiters - before == 2, "round %d: %d poisoned waiters, "
              "expected the invalidation's and the %s's", round,
              env.model.poisoned_waiters - before, what);
        check(env, request.done_cycle >= first.accept_cycle + 4 * timeout, "round %d: the %s "
              "completed %llu cycles after the invalidation was accepted, before its four "
              "timeouts", round, what,
              static_cast<unsigned long long>(request.done_cycle - first.accept_cycle));
        expect_registers(env, "after the quarantine");

        // the whole line went to memory poisoned
        const int read = complete(env, 34, REQ_READ_NOSNP, line, {}, WAIT);
        check(env, poisoned(request_of(env, 34, read).received), "round %d: the line of the "
              "lost %s read back without poison", round, what);
        const LineData memory = env.ddr.read_line(line);
        check(env, poisoned(memory), "round %d: memory holds the line of the lost %s with poison "
              "%d/%d", round, what, memory.poison[0], memory.poison[1]);
        release_agent(env, silent);
        expect_registers(env, "after the release");
    }
}

// The agent is quarantined while it owns other lines and has a writeback whose second
// beat never comes. Its owned lines are lost, read back and written with poison.
void test_dr08_lost_line(Env& env) {
    const uint32_t timeout = 100;
    ras_setup(env, timeout);
    Lines lines(700);
    const int silent = 5;
    const uint64_t dirty = lines.fresh(), clean = lines.fresh(), writeback = lines.fresh();
    const uint64_t trigger = lines.fresh();
    own(env, silent, dirty, true, WAIT);
    own(env, silent, clean, false, WAIT);
    own(env, silent, writeback, true, WAIT);
    env.agent(silent).faults.write[writeback].beats = 1;
    complete(env, silent, REQ_WRITEBACK_PARTIAL, writeback, {}, WAIT);
    share(env, {silent, 6}, trigger, WAIT);
    env.agent(silent).faults.lose_snoops(trigger, 0, LAST_ATTEMPT);
    complete(env, 7, REQ_READ_UNIQUE, trigger, {}, WAIT);
    env.run(200);
    env.agent(silent).drop_withheld_data();

    for (uint64_t line : {dirty, clean, writeback}) {
        const int read = complete(env, 8, REQ_READ_SHARED, line, {}, WAIT);
        check(env, poisoned(request_of(env, 8, read).received), "line 0x%llx of the quarantined "
              "agent read back without poison", static_cast<unsigned long long>(line));
        const int again = complete(env, 33, REQ_READ_NOSNP, line, {}, WAIT);
        check(env, poisoned(request_of(env, 33, again).received), "line 0x%llx lost its poison "
              "after the first touch", static_cast<unsigned long long>(line));
    }
    check(env, env.model.lost_lines == 2, "%d lost lines, expected the two owned lines",
          env.model.lost_lines);
    env.regs.set_dont_care(REG_RECOVERY_LOG, 0x007f0000u);
    expect_registers(env, "after the lost lines");
}

// Agent `silent` owns one line dirty and one clean, then is quarantined by an
// invalidation that it never answers on a line of its own.
void quarantine_owner(Env& env, Lines& lines, int silent, uint64_t dirty, uint64_t clean) {
    own(env, silent, dirty, true, WAIT);
    own(env, silent, clean, false, WAIT);

    const uint64_t trigger = lines.fresh();
    share(env, {silent, 6}, trigger, WAIT);
    env.agent(silent).faults.lose_snoops(trigger, 0, LAST_ATTEMPT);
    complete(env, 7, REQ_READ_UNIQUE, trigger, {}, WAIT);
    env.run(200);
    check(env, env.agent(silent).quarantined, "agent %d never lost its last attempt", silent);
    expect_registers(env, "after the quarantine");
    env.regs.set_dont_care(REG_RECOVERY_LOG, 0x007f0000u);
}

// The log keeps the first lost line, so its overflow bit is set from the second on.
void expect_lost_line_logged(Env& env, int silent, uint32_t count, bool overflow,
                             const char* which) {
    const uint32_t seen = reg_read(env, counter_offset(CNT_LOST_LINE));
    check(env, seen == count, "LOST_LINE_COUNT is %u after the %s line, expected %u", seen,
          which, count);
    const uint32_t log = reg_read(env, REG_RECOVERY_LOG);
    const uint32_t first = 1u | (RECOVERY_LOST_LINE << 1) | (silent << 8);
    check(env, (log & 0x7f07u) == first, "RECOVERY_LOG reads 0x%08x, expected cause lost "
          "line and agent %d", log, silent);
    check(env, ((log >> 31) & 1u) == overflow, "RECOVERY_LOG overflow is %u after the %s line",
          log >> 31, which);
    expect_registers(env, "after the lost line");
}

// A request other than a read meets a line owned by a quarantined agent. The lookup
// takes the entry as I, so an Evict or writeback from an agent without a copy gets a
// plain Comp and a CleanUnique is served as ReadUnique, and each writes the line with
// poison. The read that follows must return poison.
void lost_line_request(Env& env, int op) {
    const uint32_t timeout = 100;
    ras_setup(env, timeout);
    Lines lines(2000);
    const int silent = 4, requester = 9, reader = 11;
    const uint64_t dirty = lines.fresh(), clean = lines.fresh();
    quarantine_owner(env, lines, silent, dirty, clean);

    uint32_t count = reg_read(env, counter_offset(CNT_LOST_LINE));
    for (uint64_t line : {dirty, clean}) {
        const char* which = line == dirty ? "dirty" : "clean";
        const int handle = complete(env, requester, op, line, {}, WAIT);
        const auto& request = request_of(env, requester, handle);
        if (op == REQ_CLEAN_UNIQUE)
            check(env, poisoned(request.received), "CleanUnique of the %s lost line got data "
                  "without poison", which);
        else
            check(env, request.last_rsp == RSP_COMP, "%s of the %s lost line ended with "
                  "response %d, expected Comp", req_op_name(op), which, request.last_rsp);

        const int read = complete(env, reader, REQ_READ_SHARED, line, {}, WAIT);
        check(env, poisoned(request_of(env, reader, read).received), "ReadShared after %s of "
              "the %s lost line returned data without poison", req_op_name(op), which);
        expect_lost_line_logged(env, silent, ++count, line == clean, which);
    }
    check(env, env.model.lost_lines == 2, "the model counted %d lost lines, expected two",
          env.model.lost_lines);
}

// A WriteNoSnp meets a line owned by a quarantined agent. It writes the whole line,
// poisoned in every beat that it did not write in full and in every beat sent with a
// payload parity error. The read that follows must find exactly those beats poisoned
// and the others as written.
void lost_line_write(Env& env, const LineMask& mask, const std::array<bool, BEATS>& bad) {
    const uint32_t timeout = 100;
    ras_setup(env, timeout);
    Lines lines(2100);
    const int silent = 4, writer = 33, reader = 11;
    const uint64_t dirty = lines.fresh(), clean = lines.fresh();
    quarantine_owner(env, lines, silent, dirty, clean);

    uint32_t count = reg_read(env, counter_offset(CNT_LOST_LINE));
    for (uint64_t line : {dirty, clean}) {
        const char* which = line == dirty ? "dirty" : "clean";
        IssueOptions options = partial_write(env, mask[0], mask[1]);
        options.write_bad_payload = bad;
        const LineData sent = options.data;
        const int handle = complete(env, writer, REQ_WRITE_NOSNP, line, options, WAIT);
        const auto& write = request_of(env, writer, handle);
        check(env, write.last_rsp == RSP_COMP && write.status == STATUS_OK, "WriteNoSnp of "
              "the %s lost line ended with response %d status %d, expected Comp with status OK",
              which, write.last_rsp, write.status);

        const int read = complete(env, reader, REQ_READ_SHARED, line, {}, WAIT);
        const LineData& seen = request_of(env, reader, read).received;
        for (int beat = 0; beat < BEATS; ++beat) {
            const bool good = mask[beat] == 0xffffffffu && !bad[beat];
            check(env, seen.poison[beat] != good, "ReadShared after a WriteNoSnp with mask "
                  "%08x_%08x of the %s lost line: beat %d %s", mask[1], mask[0], which, beat,
                  good ? "poisoned, although it was written in full" : "without poison");
            if (!good || seen.poison[beat]) continue;
            int same = 0;
            while (same < BEAT_BYTES && seen.bytes[beat * BEAT_BYTES + same] ==
                                            sent.bytes[beat * BEAT_BYTES + same])
                ++same;
            check(env, same == BEAT_BYTES, "ReadShared after a WriteNoSnp of the %s lost line: "
                  "byte %d is not the one written", which, beat * BEAT_BYTES + same);
        }
        expect_lost_line_logged(env, silent, ++count, line == clean, which);
    }
    check(env, env.model.lost_lines == 2, "the model counted %d lost lines, expected two",
          env.model.lost_lines);
}

// An agent owns a line, dirty in the first pass and clean in the second, and loses
// every attempt of the recall that a WriteNoSnp from agent 33 sends it, so this job
// quarantines it. The whole line is written with poison, the WriteNoSnp's bytes
// included, because the owner may have held it dirty, and the ReadShared that follows
// must return both beats poisoned. The lookup found the owner live, so no lost line is
// counted.
void write_nosnp_recall_lost(Env& env, const LineMask& mask) {
    const uint32_t timeout = 100;
    ras_setup(env, timeout);
    Lines lines(2200);
    const int writer = 33, reader = 11, first_silent = 4;
    uint32_t quarantines = reg_read(env, counter_offset(CNT_QUARANTINE));
    for (bool dirty : {true, false}) {
        const char* which = dirty ? "dirty" : "clean";
        const int silent = dirty ? first_silent : first_silent + 1;
        const uint64_t line = lines.fresh();
        own(env, silent, line, dirty, WAIT);
        env.agent(silent).faults.lose_snoops(line, 0, LAST_ATTEMPT);
        const uint32_t resends = reg_read(env, counter_offset(CNT_RESEND));
        const uint32_t timeouts = reg_read(env, counter_offset(CNT_SNOOP_TIMEOUT));

        const int handle = complete(env, writer, REQ_WRITE_NOSNP, line,
                                    partial_write(env, mask[0], mask[1]), 8 * timeout + 4000);
        const auto& write = request_of(env, writer, handle);
        check(env, env.agent(silent).quarantined, "%s pass: agent %d never lost its last "
              "attempt", which, silent);
        check(env, write.last_rsp == RSP_COMP && write.status == STATUS_POISON, "WriteNoSnp "
              "whose recall of the %s owner was lost ended with response %d status %d, "
              "expected Comp with status poisoned", which, write.last_rsp, write.status);
        check(env, write.done_cycle - write.accept_cycle >= 4 * timeout, "WriteNoSnp whose "
              "recall of the %s owner was lost completed %llu cycles after acceptance, before "
              "four timeouts", which,
              static_cast<unsigned long long>(write.done_cycle - write.accept_cycle));

        const int read = complete(env, reader, REQ_READ_SHARED, line, {}, WAIT);
        const LineData& seen = request_of(env, reader, read).received;
        for (int beat = 0; beat < BEATS; ++beat)
            check(env, seen.poison[beat], "ReadShared after a WriteNoSnp with mask %08x_%08x "
                  "whose recall of the %s owner was lost: beat %d without poison", mask[1],
                  mask[0], which, beat);

        // one quarantine with three resends and four timeouts, and no lost line
        ++quarantines;
        const uint32_t quarantined = reg_read(env, REG_QUARANTINE0);
        check(env, ((quarantined >> silent) & 1u) != 0, "QUARANTINE0 reads 0x%08x after the "
              "%s pass, agent %d is not set", quarantined, which, silent);
        const uint32_t count = reg_read(env, counter_offset(CNT_QUARANTINE));
        check(env, count == quarantines, "QUARANTINE_COUNT is %u after the %s pass, expected "
              "%u", count, which, quarantines);
        const uint32_t resent = reg_read(env, counter_offset(CNT_RESEND)) - resends;
        const uint32_t expired = reg_read(env, counter_offset(CNT_SNOOP_TIMEOUT)) - timeouts;
        check(env, resent == 3 && expired == 4, "%s pass: %u resends and %u snoop timeouts, "
              "expected 3 and 4", which, resent, expired);
        const uint32_t lost = reg_read(env, counter_offset(CNT_LOST_LINE));
        check(env, lost == 0, "LOST_LINE_COUNT is %u after the %s pass, expected 0", lost,
              which);
        const uint32_t log = reg_read(env, REG_REQ_ERR_LOG);
        const uint32_t first = LOG_VALID | (REQ_ERR_AGENT_QUARANTINED << 1) | (first_silent << 8);
        check(env, (log & 0x7f0fu) == first && ((log & LOG_OVERFLOW) != 0) == !dirty,
              "REQ_ERR_LOG reads 0x%08x after the %s pass, expected cause agent quarantined "
              "with agent %d%s", log, which, first_silent, dirty ? "" : " and overflow");
        expect_registers(env, "after the quarantine");

        release_agent(env, silent);
        expect_registers(env, "after the release");
    }
}

enum LostAtomic { LOST_INT, LOST_FP64, LOST_CAS };

// the word the owner holds dirty at byte 16 of the line, and an atomic on it that would
// change it if it executed
IssueOptions lost_atomic_op(LostAtomic kind, bool posted, uint64_t old) {
    switch (kind) {
        case LOST_INT: return steps::amo(AMO_CODE_ADD, false, posted, 16, 0x11);
        case LOST_FP64: return steps::amo(AMO_CODE_FADD, true, posted, 16, 0x3ff0000000000000ull);
        default: return steps::amo(AMO_CODE_CAS, true, posted, 16, 0x5555, old);
    }
}

// The owner of a line holds it dirty and loses every attempt of the recall that a head
// atomic sends it, so this job quarantines it. A second atomic waits behind the head on
// the line. The head waits on the quarantined owner and completes with status poisoned,
// executes nothing and writes the whole line with WUSER on both beats. The second atomic
// then finds the line poisoned in memory and completes with status error, and so does a
// third one sent after agent 34 has read the line back poisoned. The home model predicts
// every answer and memory write and checks the end of the lost job against its settle
// bound. After the release a WriteNoSnp of the whole line makes it good again, and an
// atomic on it executes.
void atomic_recall_quarantined(Env& env, LostAtomic kind) {
    const uint32_t timeout = 100;
    ras_setup(env, timeout);
    Lines lines(2300 + 16 * kind);
    const int head_agent = 12, queued_agent = 13, late_agent = 20, reader = 34, writer = 33;
    uint32_t quarantines = reg_read(env, counter_offset(CNT_QUARANTINE));
    for (bool posted : {false, true}) {
        const char* pass = posted ? "posted" : "value-returning";
        const int silent = posted ? 5 : 4;
        const uint64_t line = lines.fresh();
        own(env, silent, line, true, WAIT);
        const uint64_t old = kind == LOST_FP64 ? 0x4000000000000000ull : 0x1234;
        std::vector<uint8_t> bytes(8);
        for (int i = 0; i < 8; ++i) bytes[i] = static_cast<uint8_t>(old >> (8 * i));
        env.agent(silent).store(line, 16, bytes);
        env.agent(silent).faults.lose_snoops(line, 0, LAST_ATTEMPT);
        const uint32_t resends = reg_read(env, counter_offset(CNT_RESEND));
        const uint32_t timeouts = reg_read(env, counter_offset(CNT_SNOOP_TIMEOUT));
        const int lost_before = env.model.lost_atomics;

        const IssueOptions options = lost_atomic_op(kind, posted, old);
        const int head = start(env, head_agent, REQ_ATOMIC, line, options);
        env.run(timeout / 2);
        const int queued = start(env, queued_agent, REQ_ATOMIC, line, options);
        wait_done(env, head_agent, head, 8 * timeout + 4000);
        wait_done(env, queued_agent, queued, WAIT);
        const auto& first = request_of(env, head_agent, head);
        const auto& second = request_of(env, queued_agent, queued);
        check(env, env.agent(silent).quarantined, "%s pass: agent %d never lost its last "
              "attempt", pass, silent);
        steps::expect_status(env, first, STATUS_POISON, "head atomic whose recall was lost");
        check(env, first.done_cycle - first.accept_cycle >= 4 * timeout, "%s pass: the head "
              "atomic completed %llu cycles after acceptance, before four timeouts", pass,
              static_cast<unsigned long long>(first.done_cycle - first.accept_cycle));
        steps::expect_status(env, second, STATUS_ERROR, "atomic queued behind the lost recall");
        check(env, second.done_cycle > first.done_cycle, "%s pass: the queued atomic completed "
              "before the head", pass);
        check(env, env.model.lost_atomics - lost_before == 1, "%s pass: the model saw %d lost "
              "atomics, expected one", pass, env.model.lost_atomics - lost_before);
        check(env, !env.model.line_cached(line), "%s pass: the lost line was installed", pass);

        // one quarantine with three resends and four timeouts, and no lost line
        ++quarantines;
        const uint32_t quarantined = reg_read(env, REG_QUARANTINE0);
        check(env, ((quarantined >> silent) & 1u) != 0, "QUARANTINE0 reads 0x%08x after the "
              "%s pass, agent %d is not set", quarantined, pass, silent);
        const uint32_t count = reg_read(env, counter_offset(CNT_QUARANTINE));
        check(env, count == quarantines, "QUARANTINE_COUNT is %u after the %s pass, expected %u",
              count, pass, quarantines);
        const uint32_t resent = reg_read(env, counter_offset(CNT_RESEND)) - resends;
        const uint32_t expired = reg_read(env, counter_offset(CNT_SNOOP_TIMEOUT)) - timeouts;
        check(env, resent == 3 && expired == 4, "%s pass: %u resends and %u snoop timeouts, "
              "expected 3 and 4", pass, resent, expired);
        const uint32_t lost = reg_read(env, counter_offset(CNT_LOST_LINE));
        check(env, lost == 0, "LOST_LINE_COUNT is %u after the %s pass, expected 0", lost, pass);
        expect_registers(env, "after the quarantine");

        // the line reads back poisoned, from the home and in memory
        const int read = complete(env, reader, REQ_READ_NOSNP, line, {}, WAIT);
        check(env, poisoned(request_of(env, reader, read).received), "%s pass: the line of the "
              "lost recall read back without poison", pass);
        const LineData memory = env.ddr.read_line(line);
        check(env, poisoned(memory), "%s pass: memory holds the line with poison %d/%d", pass,
              memory.poison[0], memory.poison[1]);
        const int late = complete(env, late_agent, REQ_ATOMIC, line, options, WAIT);
        steps::expect_status(env, request_of(env, late_agent, late), STATUS_ERROR,
                             "atomic on the poisoned line");
        expect_registers(env, "after the read back");

        // a whole-line write makes the line good again
        release_agent(env, silent);
        IssueOptions whole = steps::partial_write(env, 0xffffffffu, 0xffffffffu);
        complete(env, writer, REQ_WRITE_NOSNP, line, whole, WAIT);
        const int again = complete(env, late_agent, REQ_ATOMIC, line, options, WAIT);
        steps::expect_ok(env, request_of(env, late_agent, again), "atomic after the line was "
                         "written whole");
        expect_registers(env, "after the release");
    }
    steps::flush_atomic_lines(env);
}

// A late answer to an attempt of a job that has ended is dropped and counted.
void test_late_answer_after_resend(Env& env) {
    const uint32_t timeout = 200;
    ras_setup(env, timeout);
    Lines lines(800);
    const uint64_t line = lines.fresh();
    share(env, {1, 2}, line, WAIT);
    env.agent(1).faults.delay_snoop(line, 0, timeout + 60);
    // long after the job ends at the timeout of attempt 3
    env.agent(1).faults.delay_snoop(line, 1, 4 * timeout + 100);
    complete(env, 3, REQ_READ_UNIQUE, line, {}, WAIT);
    check(env, env.model.resends == 1, "%d resends, expected one", env.model.resends);

    // reuse every home ID while the late answer is on its way
    for (int round = 0; round < 3; ++round) {
        std::vector<std::pair<int, int>> handles;
        for (int agent = 8; agent < 30; ++agent)
            handles.push_back({agent, start(env, agent, REQ_READ_SHARED, lines.fresh())});
        for (auto [agent, h] : handles) wait_done(env, agent, h, WAIT);
    }
    env.quiesce();
    check(env, env.model.late_answers_dropped == 1, "%d late answers dropped, expected one",
          env.model.late_answers_dropped);
    expect_registers(env, "after the late answer");
    complete(env, 33, REQ_READ_NOSNP, line, {}, WAIT);
}

// The owner serves attempt 0 of a forward but its answer is late, and the resent forward
// finds it in S or I. The requester must receive the line once.
void test_dr09_resent_forward(Env& env) {
    const uint32_t timeout = 150;
    ras_setup(env, timeout);
    Lines lines(900);
    for (int round = 0; round < 4; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = 1 + round, requester = 10 + round;
        own(env, owner, line, round % 2 == 0, WAIT);
        env.agent(owner).faults.delay_snoop(line, 0, timeout + 80);
        const int op = round < 2 ? REQ_READ_SHARED : REQ_READ_UNIQUE;
        const int handle = complete(env, requester, op, line, {}, WAIT);
        check(env, !poisoned(request_of(env, requester, handle).received), "poison after a "
              "resent forward");
        // the requester has its line before the timeout, the next request of the line
        // waits for the resent job to end
        complete(env, 33, REQ_READ_NOSNP, line, {}, WAIT);
        check(env, env.model.resends == round + 1, "%d resends after round %d",
              env.model.resends, round);
    }

    // attempt 0 is held in the mesh, attempt 1 is served first, and the NoCopy to attempt
    // 0 that follows is a duplicate
    for (int round = 0; round < 2; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = 5 + round, requester = 15 + round;
        own(env, owner, line, round == 0, WAIT);
        env.agent(owner).faults.hold[{line, 0}] = timeout + 60;
        const int duplicates = static_cast<int>(env.regs.counter(CNT_DUPLICATE_ANSWER));
        complete(env, requester, REQ_READ_SHARED, line, {}, WAIT);
        env.run(2 * timeout);
        check(env, static_cast<int>(env.regs.counter(CNT_DUPLICATE_ANSWER)) == duplicates + 1,
              "the NoCopy to attempt 0 after the served attempt 1 is not a duplicate");
        complete(env, 33, REQ_READ_NOSNP, line, {}, WAIT);
    }
    expect_registers(env, "after the resent forwards");
}

// directed: counterexamples of the message model that need a resend

void test_model_forward_resend_nocopy_first(Env& env) {
    const uint32_t timeout = 150;
    ras_setup(env, timeout);
    Lines lines(1000);
    for (int round = 0; round < 2; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = 1 + round, requester = 10 + round;
        own(env, owner, line, round == 1, WAIT);
        env.agent(owner).faults.hold[{line, 0}] = timeout + 40;
        env.agent(owner).faults.delay_snoop(line, 1, 100);
        const int before = env.model.forwards_no_copy;
        complete(env, requester, REQ_READ_SHARED, line, {}, WAIT);
        env.run(3 * timeout);
        check(env, env.model.resends == round + 1, "no resend in round %d", round);
        check(env, env.model.forwards_no_copy == before, "the NoCopy to attempt 0 settled the "
              "forward");
        check(env, env.model.dir_state(line) == DIR_S &&
                   env.model.dir_presence(line) == (agent_bit(owner) | agent_bit(requester)),
              "directory after the resent forward is not S with owner and requester");
        complete(env, 33, REQ_READ_NOSNP, line, {}, WAIT);
    }
    expect_registers(env, "at the end");
}

void test_model_recall_resend_nocopy(Env& env) {
    const uint32_t timeout = 150;
    ras_setup(env, timeout);
    Lines lines(1100);
    for (int round = 0; round < 2; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = 1 + round;
        own(env, owner, line, true, WAIT);
        env.agent(owner).faults.delay_snoop(line, 0, timeout + 60);
        const LineData expected = env.golden.get(line);
        const int handle = complete(env, 32 + round, REQ_READ_NOSNP, line, {}, WAIT);
        check(env, env.model.resends == round + 1, "no resend in round %d", round);
        check(env, request_of(env, 32 + round, handle).received.bytes == expected.bytes,
              "ReadNoSnp after a resent recall did not return the owner's data");
        complete(env, 34, REQ_READ_NOSNP, line, {}, WAIT);
    }
    expect_registers(env, "at the end");
}

void test_model_forward_repeat_shared(Env& env) {
    const uint32_t timeout = 150;
    ras_setup(env, timeout);
    Lines lines(1200);
    for (int round = 0; round < 2; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = 1 + round, requester = 10 + round;
        own(env, owner, line, false, WAIT);
        env.agent(owner).faults.delay_snoop(line, 0, timeout + 100);
        complete(env, requester, REQ_READ_SHARED, line, {}, WAIT);
        env.run(3 * timeout);
        check(env, env.model.resends == round + 1, "no resend in round %d", round);
        check(env, env.agent(owner).state(line) == Agent::S, "owner left S after the repeated "
              "forward");
        complete(env, 33, REQ_READ_NOSNP, line, {}, WAIT);
    }
    expect_registers(env, "at the end");
}

void test_model_late_answer_owner_reuse(Env& env) {
    const uint32_t timeout = 300;
    ras_setup(env, timeout);
    Lines lines(1300);
    for (int round = 0; round < 2; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = 1 + round, requester = 10 + round;
        own(env, owner, line, false, WAIT);
        env.agent(owner).faults.delay_snoop(line, 0, timeout + 40);
        env.agent(owner).faults.delay_snoop(line, 1, 150);
        complete(env, requester, REQ_READ_SHARED, line, {}, WAIT);
        const int upgrade = complete(env, requester, REQ_CLEAN_UNIQUE, line, {}, WAIT);
        check(env, env.model.resends == round + 1, "no resend in round %d", round);
        check(env, env.agent(owner).state(line) == Agent::I, "the old owner keeps a copy after "
              "the CleanUnique");
        check(env, request_of(env, requester, upgrade).status == STATUS_OK, "CleanUnique status "
              "%d", request_of(env, requester, upgrade).status);
        complete(env, 33, REQ_READ_NOSNP, line, {}, WAIT);
    }
    expect_registers(env, "at the end");
}

// directed: credits

// Start a job that quarantines `silent` after four timeouts, and fill the table with slow
// reads so that `silent` is retried meanwhile.
std::vector<std::pair<int, int>> fill_while_quarantining(Env& env, Lines& lines, int silent,
                                                         int& upgrade) {
    const uint64_t trigger = lines.fresh();
    share(env, {silent, 21}, trigger, WAIT);
    env.agent(silent).faults.lose_snoops(trigger, 0, LAST_ATTEMPT);
    upgrade = start(env, 20, REQ_READ_UNIQUE, trigger);
    std::vector<std::pair<int, int>> handles;
    for (int agent = 8; agent < 32; ++agent)
        if (agent != 20)
            for (int k = 0; k < 3; ++k)
                handles.push_back({agent, start(env, agent, REQ_READ_SHARED, lines.fresh())});
    env.run(100);
    return handles;
}

// An agent owed a credit is quarantined before a tracker frees. It is never granted, and
// every other retried request still completes.
void test_credit_to_quarantined(Env& env) {
    const uint32_t timeout = 100;
    ras_setup(env, timeout);
    Lines lines(1400);
    const int silent = 4;
    env.ddr.config.latency = 1500;
    int upgrade = -1;
    auto handles = fill_while_quarantining(env, lines, silent, upgrade);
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
    expect_registers(env, "after the quarantine");
}

// 56 reads at once fit only when no tracker is held for a credit.
void expect_full_table(Env& env, Lines& lines, const char* when) {
    const int retries = env.model.retries[CLASS_READ];
    std::vector<std::pair<int, int>> handles;
    for (int k = 0; k < TRACKERS - WB_RESERVE; ++k)
        handles.push_back({8 + k % 24, start(env, 8 + k % 24, REQ_READ_SHARED, lines.fresh())});
    for (auto [agent, handle] : handles) wait_done(env, agent, handle, 20000);
    check(env, env.model.retries[CLASS_READ] == retries, "%s: %d of %d reads retried", when,
          env.model.retries[CLASS_READ] - retries, TRACKERS - WB_RESERVE);
}

// A granted credit that the agent keeps holds a tracker until the agent is quarantined.
void test_quarantine_frees_held_credit(Env& env) {
    const uint32_t timeout = 1000;
    ras_setup(env, timeout);
    Lines lines(1500);
    const int silent = 4;
    env.agent(silent).faults.ignore_grants = true;
    env.ddr.config.latency = 600;
    int upgrade = -1;
    auto handles = fill_while_quarantining(env, lines, silent, upgrade);
    start(env, silent, REQ_READ_SHARED, lines.fresh());
    for (auto [agent, handle] : handles) wait_done(env, agent, handle, 20000);
    env.run_until([&] { return env.agent(silent).faults.grants_ignored > 0; }, 5000,
                  "a grant to the agent that keeps it");
    env.run_until([&] { return env.agent(silent).quarantined; }, 8 * timeout, "the quarantine");
    wait_done(env, 20, upgrade, 10000);
    env.run(200);
    expect_full_table(env, lines, "after the quarantine");
    env.ddr.config.latency = 40;
    env.quiesce();
    expect_registers(env, "after the reclaim");
}

// A granted credit that a live agent keeps is reclaimed by the watchdog, and spending it
// afterwards is credit misuse.
void test_watchdog_reclaims_held_credit(Env& env) {
    ras_setup(env, 0);
    const uint32_t period = 1500;
    reg_write(env, REG_WATCHDOG, period);
    Lines lines(1550);
    const int keeper = 4;
    env.agent(keeper).faults.ignore_grants = true;
    env.ddr.config.latency = 600;
    std::vector<std::pair<int, int>> handles;
    for (int agent = 8; agent < 32; ++agent)
        for (int k = 0; k < 3; ++k)
            handles.push_back({agent, start(env, agent, REQ_READ_SHARED, lines.fresh())});
    env.run(50);
    start(env, keeper, REQ_READ_SHARED, lines.fresh());
    env.run_until([&] { return env.agent(keeper).faults.grants_ignored > 0; }, 5000,
                  "a grant to the agent that keeps it");
    const uint64_t granted = env.now;
    for (auto [agent, handle] : handles) wait_done(env, agent, handle, 20000);

    // poll the status bit, which is not enabled at reset
    while (!(reg_read(env, REG_IRQ_STATUS) & (1u << IRQ_CREDIT_RECLAIM))) {
        if (env.now - granted > 2 * period + 200) {
            env.report.error("no credit reclaim %llu cycles after the grant",
                             static_cast<unsigned long long>(env.now - granted));
            throw TestAbort("reclaim");
        }
        env.run(20);
    }
    // the wait starts when the grant is queued, a few cycles before the agent sees it
    check(env, env.now - granted + 16 >= period, "credit reclaimed %llu cycles after the grant, "
          "before the watchdog period of %u", static_cast<unsigned long long>(env.now - granted),
          period);
    env.model.reclaim_credit(keeper, CLASS_READ);
    expect_full_table(env, lines, "after the reclaim");

    env.agent(keeper).faults.ignore_grants = false;
    env.agent(keeper).spend_ignored_grant(CLASS_READ);
    env.ddr.config.latency = 40;
    env.quiesce();
    check(env, env.model.credit_misuse == 1, "a credit spent after its reclaim was not misuse");
    expect_registers(env, "after the reclaim");
}

// Requests of a quarantined agent complete with an error and change nothing. After its
// release through the register it is served again.
void test_quarantined_requests(Env& env) {
    const uint32_t timeout = 100;
    ras_setup(env, timeout);
    Lines lines(1600);
    const int silent = 6;
    const uint64_t trigger = lines.fresh();
    share(env, {silent, 10}, trigger, WAIT);
    env.agent(silent).faults.lose_snoops(trigger, 0, LAST_ATTEMPT);
    complete(env, 9, REQ_READ_UNIQUE, trigger, {}, WAIT);
    check(env, env.agent(silent).quarantined, "the agent was not quarantined");
    env.run(200);

    const uint64_t line = lines.fresh();
    for (int op : {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_EVICT, REQ_WRITE_NOSNP}) {
        const int handle = complete(env, silent, op, line, {}, WAIT);
        const auto& request = request_of(env, silent, handle);
        check(env, request.status == STATUS_ERROR && request.last_rsp == RSP_COMP,
              "%s of a quarantined agent ended with %d status %d", req_op_name(op),
              request.last_rsp, request.status);
    }
    check(env, env.model.dir_state(line) == DIR_I, "a quarantined agent's request changed the "
          "directory");
    // one at a time, so the log takes the first
    env.agent(silent).send_bogus_srsp(SRSP_INV_ACK, 3, 0, line, false);
    env.run(20);
    env.agent(silent).send_bogus_srsp(SRSP_COMP_ACK, 3, 0, line, false);
    env.run(20);
    env.agent(silent).send_bogus_din(DIN_SNOOP, 3, 0, line, false);
    env.run(100);
    expect_registers(env, "requests and answers of a quarantined agent");

    release_agent(env, silent);
    expect_registers(env, "after the release");
    const int handle = complete(env, silent, REQ_READ_SHARED, line, {}, WAIT);
    check(env, request_of(env, silent, handle).status == STATUS_OK &&
                   request_of(env, silent, handle).got_data,
          "a released agent is not served");
}

// directed: watchdog and scrubber

void test_watchdog_withheld_beat(Env& env) {
    ras_setup(env, 0);
    const uint32_t period = 2000;
    reg_write(env, REG_WATCHDOG, period);
    Lines lines(1700);

    // a writeback whose second beat is held back, then released too late
    const uint64_t line = lines.fresh();
    own(env, 3, line, true, WAIT);
    env.agent(3).faults.write[line].beats = 1;
    const int handle = complete(env, 3, REQ_WRITEBACK_FULL, line, {}, WAIT);
    env.model.write_data_withheld(line);
    const auto& writeback = request_of(env, 3, handle);
    env.run(period / 2);
    check(env, !env.irq, "irq before the watchdog period");
    env.run_until([&] { return env.irq; }, 2 * period + 200, "the watchdog interrupt");
    check(env, env.now - writeback.accept_cycle >= period, "watchdog acted %llu cycles after "
          "the request, before its period of %u",
          static_cast<unsigned long long>(env.now - writeback.accept_cycle), period);
    check(env, env.now - writeback.done_cycle <= 2 * period + 16 + 40, "watchdog acted %llu "
          "cycles after the CompDBID", static_cast<unsigned long long>(env.now -
                                                                        writeback.done_cycle));
    for (auto& out : env.agent(3).din_out) {
        out.beats_to_send = BEATS;
        out.expected = false;
    }
    env.run(100);
    expect_registers(env, "after the watchdog on a writeback");
    const int read = complete(env, 8, REQ_READ_SHARED, line, {}, WAIT);
    check(env, poisoned(env.agent(8).request(read).received), "a writeback cut by the watchdog "
          "read back without poison");

    // a WriteNoSnp whose data never comes gets Comp with an error
    reg_write(env, REG_IRQ_STATUS, IRQ_BITS);
    const uint64_t other = lines.fresh();
    env.agent(33).faults.write[other].lose = true;
    const int write = start(env, 33, REQ_WRITE_NOSNP, other);
    env.run_until([&] { return request_of(env, 33, write).stage == Agent::WAIT_COMP; }, 2000,
                  "the DBID");
    env.model.write_data_withheld(other);
    wait_done(env, 33, write, 3 * period);
    check(env, request_of(env, 33, write).status == STATUS_ERROR, "WriteNoSnp cut by the "
          "watchdog completed with status %d", request_of(env, 33, write).status);
    expect_registers(env, "after the watchdog on a WriteNoSnp");
    const int check_read = complete(env, 34, REQ_READ_NOSNP, other, {}, WAIT);
    check(env, poisoned(request_of(env, 34, check_read).received), "a WriteNoSnp cut by the "
          "watchdog read back without poison");
    reg_write(env, REG_IRQ_STATUS, 1u << IRQ_WATCHDOG);
    expect_irq(env, "watchdog cleared");
}

// CompAck waits released by a quarantine or recovered by the watchdog

constexpr int ACK_HOLD = 1000000;  // CompAck delay that only the test ends

int read_holding_ack(Env& env, int agent, int op, uint64_t line) {
    Agent& requester = env.agent(agent);
    const int low = requester.ack_delay_min, high = requester.ack_delay_max;
    requester.ack_delay_min = requester.ack_delay_max = ACK_HOLD;
    const int handle = start(env, agent, op, line);
    env.run_until([&] { return requester.request(handle).got_data; }, WAIT,
                  "a read whose CompAck is withheld");
    requester.ack_delay_min = low;
    requester.ack_delay_max = high;
    return handle;
}

void send_ack(Env& env, int agent, int handle) {
    for (auto& out : env.agent(agent).srsp_out)
        if (out.handle == handle) out.ready_at = env.now;
}

// Reads from agents 16 on hold every line block with their CompAcks, so that the next
// read's tracker waits for its own CompAck.
std::vector<std::pair<int, int>> take_line_blocks(Env& env, Lines& lines) {
    std::vector<std::pair<int, int>> holders;
    for (int k = 0; k < LINE_BLOCKS; ++k) {
        const int agent = 16 + k;
        Agent& holder = env.agent(agent);
        holder.ack_delay_min = holder.ack_delay_max = ACK_HOLD;
        holders.push_back({agent, start(env, agent, REQ_READ_SHARED, lines.fresh())});
    }
    for (auto [agent, handle] : holders)
        env.run_until([&] { return request_of(env, agent, handle).got_data; }, WAIT,
                      "a read that holds a line block");
    std::set<int> blocks;
    for (auto [agent, handle] : holders) {
        env.agent(agent).ack_delay_min = 0;
        env.agent(agent).ack_delay_max = 2;
        const int home_id = request_of(env, agent, handle).home_id;
        check(env, is_line_block(home_id), "a read with its CompAck withheld got home ID %d "
              "while line blocks were free", home_id);
        blocks.insert(home_id);
    }
    check(env, static_cast<int>(blocks.size()) == LINE_BLOCKS, "%zu line blocks held, expected "
          "%d", blocks.size(), LINE_BLOCKS);
    return holders;
}

void expect_wait(Env& env, const Agent::Request& request, bool tracker_wait, const char* when) {
    if (tracker_wait)
        check(env, request.home_id >= 0 && request.home_id < TRACKERS, "%s: data carried home "
              "ID %d with every line block held, expected a tracker's", when, request.home_id);
    else
        check(env, is_line_block(request.home_id), "%s: data carried home ID %d, expected a "
              "line block's", when, request.home_id);
}

// The requester keeps the CompAck of a read back and is then quarantined by a snoop
// timeout on another line. The quarantine releases the wait, so the next request of the
// line is served before any watchdog period could have ended: a line granted E is a lost
// line and comes back poisoned, and a line the requester shared comes from memory. The
// withheld CompAck is sent while the requester is quarantined in the first round and
// after its release in the second.
void quarantine_releases(Env& env, uint32_t watchdog, bool tracker_wait) {
    const uint32_t timeout = 100;
    ras_setup(env, timeout);
    reg_write(env, REG_WATCHDOG, watchdog);
    Lines lines(1800 + (tracker_wait ? 8 : 0) + (watchdog ? 4 : 0));
    env.regs.set_dont_care(REG_RECOVERY_LOG, 0x007f0000u);
    uint32_t releases = 0;
    for (bool shared : {false, true}) {
        const char* when = shared ? "line held in S" : "line granted E";
        const int silent = shared ? 6 : 5, other = 12, upgrader = 13, reader = 14;
        const uint64_t line = lines.fresh(), trigger = lines.fresh();
        share(env, {silent, other}, trigger, WAIT);
        // two sharers, so the read hits S and its data comes from the home
        if (shared) share(env, {other, 15}, line, WAIT);

        std::vector<std::pair<int, int>> holders;
        if (tracker_wait) holders = take_line_blocks(env, lines);
        const int handle = read_holding_ack(env, silent, REQ_READ_SHARED, line);
        const auto& request = request_of(env, silent, handle);
        check(env, request.grant == (shared ? GRANT_S : GRANT_E), "%s: the read was granted %s",
              when, grant_name(request.grant));
        expect_wait(env, request, tracker_wait, when);
        for (auto [agent, held] : holders) send_ack(env, agent, held);

        env.agent(silent).faults.lose_snoops(trigger, 0, LAST_ATTEMPT);
        complete(env, upgrader, REQ_READ_UNIQUE, trigger, {}, 8 * timeout + 4000);
        check(env, env.agent(silent).quarantined, "%s: agent %d never lost its last attempt", when,
              silent);
        // the ReadUnique completes only once the home has quarantined the agent
        env.run(20);
        ++releases;
        const uint32_t released = reg_read(env, counter_offset(CNT_QUARANTINE_RELEASE));
        check(env, released == releases, "%s: QUARANTINE_RELEASE_COUNT reads %u, expected %u",
              when, released, releases);

        const int next = complete(env, reader, shared ? REQ_READ_UNIQUE : REQ_READ_SHARED, line,
                                  {}, WAIT);
        const auto& served = request_of(env, reader, next);
        check(env, poisoned(served.received) == !shared, "%s: the next request of the line got "
              "poison %d/%d", when, served.received.poison[0], served.received.poison[1]);
        if (watchdog)
            check(env, served.done_cycle < request.data_cycle + watchdog, "%s: the next request "
                  "completed %llu cycles after the withheld CompAck's data, not before the "
                  "watchdog period of %u", when,
                  static_cast<unsigned long long>(served.done_cycle - request.data_cycle),
                  watchdog);
        expect_registers(env, "after the quarantine and the next request");

        if (!shared) send_ack(env, silent, handle);
        release_agent(env, silent);
        if (shared) send_ack(env, silent, handle);
        env.run(100);
        check(env, env.agent(silent).done(handle), "%s: the withheld CompAck never left", when);
        if (watchdog)
            env.run_until([&] { return env.now > request.data_cycle + 2 * watchdog + 64; },
                          2 * watchdog + 200, "the end of the watchdog window");
        expect_registers(env, shared ? "after the CompAck of a released agent"
                                     : "after the CompAck of a quarantined agent");
    }
}

// The requester keeps the CompAck of a read back and is not quarantined. The watchdog
// recovers the wait and logs it, the next request of the line waits for that, and the
// CompAck that comes later is unexpected.
void watchdog_recovers(Env& env, bool tracker_wait) {
    ras_setup(env, 0);
    const uint32_t period = 600;
    reg_write(env, REG_WATCHDOG, period);
    Lines lines(1900 + (tracker_wait ? 8 : 0));
    const int requester = 5, other = 12, reader = 14;
    const uint64_t line = lines.fresh();
    share(env, {other, 15}, line, WAIT);

    std::vector<std::pair<int, int>> holders;
    if (tracker_wait) holders = take_line_blocks(env, lines);
    const int handle = read_holding_ack(env, requester, REQ_READ_SHARED, line);
    const auto& request = request_of(env, requester, handle);
    expect_wait(env, request, tracker_wait, "CompAck withheld");
    for (auto [agent, held] : holders) send_ack(env, agent, held);
    const uint64_t data_cycle = request.data_cycle;

    const int next = start(env, reader, REQ_READ_SHARED, line);
    env.run_until([&] { return env.now >= data_cycle + period - 150; }, period,
                  "the end of the first watchdog period");
    check(env, !env.agent(reader).done(next), "the next request of the line completed %llu "
          "cycles after the data whose CompAck is withheld, before the watchdog period of %u",
          static_cast<unsigned long long>(request_of(env, reader, next).done_cycle - data_cycle),
          period);
    check(env, reg_read(env, counter_offset(CNT_WATCHDOG)) == 0, "WATCHDOG_COUNT moved before "
          "the watchdog period");
    wait_done(env, reader, next, 2 * period + 400);
    const uint64_t served = request_of(env, reader, next).done_cycle - data_cycle;
    check(env, served + 16 >= period && served <= 2 * period + 16 + 200, "the next request "
          "completed %llu cycles after the data whose CompAck is withheld, outside the watchdog "
          "window of %u to %u", static_cast<unsigned long long>(served), period, 2 * period + 16);

    expect_registers(env, "after the watchdog recovery");
    const uint32_t count = reg_read(env, counter_offset(CNT_WATCHDOG));
    const uint32_t log = reg_read(env, REG_RECOVERY_LOG);
    check(env, count == 1, "WATCHDOG_COUNT reads %u after one recovery", count);
    check(env, (log & LOG_VALID) && ((log >> 1) & 3u) == RECOVERY_COMPACK &&
                   static_cast<int>((log >> 8) & 0x7f) == requester &&
                   static_cast<int>((log >> 16) & 0x7f) == request.home_id && !(log & LOG_OVERFLOW),
          "RECOVERY_LOG reads 0x%08x, expected CompAck overdue for agent %d and home ID %d", log,
          requester, request.home_id);
    check(env, reg_read(env, REG_IRQ_STATUS) & (1u << IRQ_WATCHDOG), "no watchdog interrupt "
          "status after the recovery");

    send_ack(env, requester, handle);
    env.run(100);
    check(env, env.agent(requester).done(handle), "the withheld CompAck never left");
    check(env, reg_read(env, counter_offset(CNT_UNEXPECTED_WRITE)) == 1, "a CompAck after the "
          "watchdog recovery was not counted as unexpected");
    expect_registers(env, "after the late CompAck");
    complete(env, 33, REQ_READ_NOSNP, line, {}, WAIT);
}

// A set lives in bank set[1:0], row set / 4.
constexpr int SCRUB_SET = 100;
constexpr uint32_t SCRUB_INTERVAL = 16;

void scrub_flip(Env& env, int bits) {
    env.check_irq = false;
    Lines lines(1800);
    for (int k = 0; k < 8; ++k) own(env, k, lines.fresh(), k % 2, WAIT);
    env.quiesce();

    // the flips land on the next reads of one row, which only the scrubber reads here
    const int bank = SCRUB_SET % DIR_BANKS, row = SCRUB_SET / DIR_BANKS;
    for (int bit = 0; bit < bits; ++bit)
        ram_flips.targets.push_back({RAM_DIR_BANK0 + bank, RAM_DIR_BANK0 + bank, row, 3 + 5 * bit});
    reg_write(env, REG_SCRUB_INTERVAL, SCRUB_INTERVAL);
    reg_write(env, REG_CTRL, 1);
    env.run_until([&] { return !ram_flips.applied.empty(); },
                  SCRUB_INTERVAL * (SCRUB_SET + 8) + 1000, "the scrubber's read of the row");
    env.run(SCRUB_INTERVAL * 8);
    reg_write(env, REG_CTRL, 0);
    check(env, ram_flips.applied.size() == static_cast<size_t>(bits), "%zu of %d flips applied "
          "to the row", ram_flips.applied.size(), bits);
    ram_flips.targets.clear();

    if (bits == 1) {
        env.regs.count(CNT_DIR_CE);
        env.regs.raise(IRQ_DIR_CE);
        env.regs.log(REG_DIR_ERR_LOG, static_cast<uint32_t>(SCRUB_SET) << 16);
    } else {
        env.regs.count(CNT_DIR_UE);
        env.regs.raise(IRQ_DIR_UE);
        env.regs.log(REG_DIR_ERR_LOG, 2u | (static_cast<uint32_t>(SCRUB_SET) << 16));

        // The scrubbed way is disabled and its set becomes a broadcast set, as after a
        // lookup. Which way holds bits 3 and 8 of the row is not specified, so the way
        // mask is compared with the way in the error log below.
        env.regs.enter_broadcast_set(SCRUB_SET, 0);
        env.regs.set_dont_care(REG_BCAST_SET0, 0x0000ffffu);
        env.model.mark_broadcast_set(SCRUB_SET);
    }
    env.regs.set_dont_care(REG_DIR_ERR_LOG, 0x0000fff0u);
    env.regs.set_dont_care(REG_SCRUB_STATUS, 0x800007ffu);
    expect_registers(env, "after the scrub");
    const uint32_t error_log = reg_read(env, REG_DIR_ERR_LOG);
    check(env, ((error_log >> 8) & 0xff) != 0, "syndrome zero in the log");
    if (bits == 2) {
        const uint32_t disabled = reg_read(env, REG_BCAST_SET0) & 0xffffu;
        const uint32_t way = (error_log >> 4) & 0xfu;
        check(env, disabled == 1u << way, "after the scrub BCAST_SET0 disables ways 0x%04x, "
              "expected only way %u named in DIR_ERR_LOG", disabled, way);
    }
    const uint32_t status = reg_read(env, REG_SCRUB_STATUS) & 0x7ffu;
    check(env, status > SCRUB_SET && status < SCRUB_SET + 64, "scrubber stopped at set %u",
          status);

    // a corrected row stays corrected, and the lines keep their owners
    reg_write(env, REG_CTRL, 1);
    env.run(SCRUB_INTERVAL * 200);
    reg_write(env, REG_CTRL, 0);
    expect_registers(env, "after more scrubbing");
    for (int k = 0; k < 8; ++k)
        complete(env, 20 + k, REQ_READ_SHARED, line_at((1800 + 41 * k) % SETS, 3), {}, WAIT);
}

void test_scrub_single_flip(Env& env) { scrub_flip(env, 1); }

void test_scrub_double_flip(Env& env) { scrub_flip(env, 2); }

// model self-check: the resend and quarantine rules on hand-made port sequences

class Bench {
public:
    Bench(uint32_t timeout, bool verbose) {
        // the errors of illegal sequences are expected, so they are printed only on request
        report.printed_limit = verbose ? 40 : 0;
        report.verbose = verbose;
        model.regs = &regs;
        regs.write(REG_SNOOP_TIMEOUT, timeout);
    }

    Report report;
    uint64_t now = 1;
    Golden golden{report};
    HomeModel model{report, golden, now};
    RasRegs regs;

    void at(uint64_t cycle) {
        while (now < cycle) {
            ++now;
            model.tick();
        }
    }
    void req(int op, int src, int txn, uint64_t line) {
        Req req;
        req.op = op;
        req.src = src;
        req.txn = txn;
        req.addr = addr_of(line);
        model.on_req(req, {});
    }
    void snp(int op, int dest, int owner, int attempt, uint64_t line, int fwd_agent = 0,
             int fwd_txn = 0) {
        model.on_snp({op, dest, owner, attempt, line, fwd_agent, fwd_txn});
    }
    void srsp(int op, int src, int owner, int attempt, uint64_t line) {
        model.on_srsp({op, src, owner, attempt}, line, true);
    }
    void data(int dest, int txn, int home_id, int grant, uint64_t line, bool from_home,
              bool poison = false) {
        DeliveryLine delivery{dest, txn, home_id, grant, golden.get(line)};
        delivery.data.poison = {poison, poison};
        if (from_home)
            model.on_dout(delivery);
        else
            model.on_forward_data(delivery, line);
    }
    void poison_write(uint64_t line) {
        MemWrite write;
        write.line = line;
        write.strb = full_mask();
        write.data.poison = {true, true};
        write.cycle = now;
        model.on_mem_write(write);
    }
    void rsp(int op, int dest, int txn, int home_id, int status = STATUS_OK) {
        Rsp rsp;
        rsp.op = op;
        rsp.dest = dest;
        rsp.txn = txn;
        rsp.home_id = home_id;
        rsp.status = status;
        model.on_rsp(rsp);
    }
    void write_data(int src, int home_id, uint64_t line, const LineData& data,
                    const LineMask& mask) {
        DinLine din;
        din.kind = DIN_WRITE;
        din.src = src;
        din.owner = home_id;
        din.data = data;
        din.mask = mask;
        model.on_din(din, line, true);
    }
    void mem_write(uint64_t line, const LineData& data, const LineMask& strb) {
        MemWrite write;
        write.line = line;
        write.data = data;
        write.strb = strb;
        write.cycle = now;
        model.on_mem_write(write);
    }

    // agent 1 takes the line in E
    void owned_by_one(uint64_t line) {
        req(REQ_READ_UNIQUE, 1, 2, line);
        at(now + 2);
        data(1, 2, 3, GRANT_E, line, true);
        at(now + 2);
        srsp(SRSP_COMP_ACK, 1, 3, 0, line);
        at(now + 2);
    }

    // agent 0 reads the owned line, the forward is resent at 112 after attempt 0 at 12
    void resent_forward(uint64_t line) {
        owned_by_one(line);
        at(10);
        req(REQ_READ_SHARED, 0, 1, line);
        at(12);
        snp(SNP_FWD_SHARED, 1, 7, 0, line, 0, 1);
        at(14);
        data(0, 1, 7, GRANT_S, line, false);
        at(16);
        srsp(SRSP_COMP_ACK, 0, 7, 0, line);
        at(112);
        snp(SNP_FWD_SHARED, 1, 7, 1, line, 0, 1);
    }

    // Agent 1 reads the line in E and keeps its CompAck back, and agent 2's ReadShared
    // waits behind it. The watchdog period is given, 0 for off.
    void compack_withheld(uint64_t line, uint32_t watchdog) {
        regs.write(REG_WATCHDOG, watchdog);
        req(REQ_READ_SHARED, 1, 2, line);
        at(now + 2);
        data(1, 2, 3, GRANT_E, line, true);
        at(now + 7);
        req(REQ_READ_SHARED, 2, 5, line);
    }

    // agent 2 is served by a forward from agent 1 with home ID 9
    void forwarded_read(uint64_t line, uint64_t cycle) {
        at(cycle);
        snp(SNP_FWD_SHARED, 1, 9, 0, line, 2, 5);
        at(cycle + 2);
        data(2, 5, 9, GRANT_S, line, false);
        at(cycle + 3);
        srsp(SRSP_FWD_DONE, 1, 9, 0, line);
        at(cycle + 4);
        srsp(SRSP_COMP_ACK, 2, 9, 0, line);
        at(cycle + 10);
    }

    // agent 32's ReadNoSnp recalls the owner four times
    void recall_to_silence(uint64_t line) {
        owned_by_one(line);
        at(10);
        req(REQ_READ_NOSNP, 32, 4, line);
        for (int attempt = 0; attempt <= LAST_ATTEMPT; ++attempt) {
            at(12 + 100 * static_cast<uint64_t>(attempt));
            snp(SNP_RECALL, 1, 9, attempt, line);
        }
        at(313);
        model.quarantine(1);
    }

    // agent 0's ReadShared forwards to agent 1 four times, and the last timeout expires
    // at 412
    void forward_to_silence(uint64_t line) {
        owned_by_one(line);
        at(10);
        req(REQ_READ_SHARED, 0, 1, line);
        for (int attempt = 0; attempt <= LAST_ATTEMPT; ++attempt) {
            at(12 + 100 * static_cast<uint64_t>(attempt));
            snp(SNP_FWD_SHARED, 1, 7, attempt, line, 0, 1);
        }
        at(313);
        model.quarantine(1);
    }

    // The forward of agent 0's ReadShared on `line` is at attempt 2 when the recall of
    // `other` finds agent 1 silent for the last time, and its attempt 3 leaves before the
    // home quarantines the agent at 422. The forward is lost by that quarantine, not by its
    // own timeouts.
    void forward_lost_elsewhere(uint64_t line, uint64_t other) {
        owned_by_one(line);
        owned_by_one(other);
        at(20);
        req(REQ_READ_NOSNP, 32, 4, other);
        at(22);
        snp(SNP_RECALL, 1, 9, 0, other);
        at(30);
        req(REQ_READ_SHARED, 0, 1, line);
        for (int attempt = 0; attempt <= LAST_ATTEMPT; ++attempt) {
            if (attempt > 0) {
                at(22 + 100 * static_cast<uint64_t>(attempt));
                snp(SNP_RECALL, 1, 9, attempt, other);
            }
            if (attempt == LAST_ATTEMPT) {
                at(now + 1);
                model.quarantine(1);
            }
            at(60 + 100 * static_cast<uint64_t>(attempt));
            snp(SNP_FWD_SHARED, 1, 7, attempt, line, 0, 1);
        }
    }

    // agent 1 owns the line and is quarantined, then agent 32 writes it with home ID 9
    void write_lost_line(uint64_t line, const LineData& data, const LineMask& mask,
                         int status = STATUS_OK) {
        owned_by_one(line);
        model.quarantine(1);
        at(10);
        req(REQ_WRITE_NOSNP, 32, 4, line);
        at(12);
        rsp(RSP_DBID, 32, 4, 9);
        at(14);
        write_data(32, 9, line, data, mask);
        at(16);
        rsp(RSP_COMP, 32, 4, 9, status);
        at(18);
    }

    // agent 32's atomic with home ID 9 recalls the owner four times, so agent 1 is
    // quarantined with the recall lost and the last timeout expires at 412. Agent 33's
    // atomic waits behind it on the line.
    void atomic_recall_to_silence(uint64_t line) {
        owned_by_one(line);
        at(10);
        req(REQ_ATOMIC, 32, 4, line);
        at(11);
        req(REQ_ATOMIC, 33, 6, line);
        for (int attempt = 0; attempt <= LAST_ATTEMPT; ++attempt) {
            at(12 + 100 * static_cast<uint64_t>(attempt));
            snp(SNP_RECALL, 1, 9, attempt, line);
        }
        at(313);
        model.quarantine(1);
    }

    // the head's answer and whole-line write, then the queued atomic's error and write
    void lost_atomic_ends(uint64_t line, uint64_t answer, uint64_t write, int status) {
        at(answer);
        rsp(RSP_AMO_RESULT, 32, 4, 9, status);
        at(write);
        poison_write(line);
        at(std::max(answer, write) + 20);
        rsp(RSP_AMO_RESULT, 33, 6, 9, STATUS_ERROR);
        at(now + 5);
        poison_write(line);
        at(now + 20);
    }

    // agent 32's WriteNoSnp with home ID 9 recalls the owner four times, so agent 1 is
    // quarantined with the recall lost and the last timeout expires at 412
    void write_recall_to_silence(uint64_t line, const LineData& data, const LineMask& mask) {
        owned_by_one(line);
        at(10);
        req(REQ_WRITE_NOSNP, 32, 4, line);
        at(12);
        rsp(RSP_DBID, 32, 4, 9);
        snp(SNP_RECALL, 1, 9, 0, line);
        at(14);
        write_data(32, 9, line, data, mask);
        for (int attempt = 1; attempt <= LAST_ATTEMPT; ++attempt) {
            at(12 + 100 * static_cast<uint64_t>(attempt));
            snp(SNP_RECALL, 1, 9, attempt, line);
        }
        at(313);
        model.quarantine(1);
    }
};

void test_model_selfcheck(Env& env) {
    const uint64_t line = line_at(5, 3);
    const LineMask first_beat = {0xffffffffu, 0x0000ffffu};
    LineData written;
    for (int i = 0; i < LINE_BYTES; ++i) written.bytes[i] = static_cast<uint8_t>(0x5a ^ (7 * i));
    // the memory image of the WriteNoSnp, whose poisoned beats hold other bytes
    auto memory = [&](bool poison0, bool poison1) {
        LineData data = written;
        data.poison = {poison0, poison1};
        for (int i = 0; i < LINE_BYTES; ++i)
            if (data.poison[i / BEAT_BYTES]) data.bytes[i] = static_cast<uint8_t>(~data.bytes[i]);
        return data;
    };
    auto lost_write_counted = [](Bench& b) {
        return b.regs.counter(CNT_LOST_LINE) == 1 && b.model.lost_lines == 1 &&
               b.regs.read(REG_RECOVERY_LOG) == RasRegs::recovery_log(RECOVERY_LOST_LINE, 1, 0);
    };
    auto recall_lost_counted = [&](Bench& b) {
        const LineData& value = b.golden.get(line);
        return b.regs.counter(CNT_QUARANTINE) == 1 && b.regs.quarantined(1) &&
               b.regs.counter(CNT_SNOOP_TIMEOUT) == 4 && b.regs.counter(CNT_RESEND) == 3 &&
               b.regs.counter(CNT_LOST_LINE) == 0 && b.model.lost_lines == 0 &&
               value.poison[0] && value.poison[1];
    };
    const uint64_t settle = HomeModel::QUARANTINE_SETTLE_BOUND;
    struct Case {
        const char* name;
        bool legal;
        std::function<void(Bench&)> steps;
        std::function<bool(Bench&)> counts;
    };
    const std::vector<Case> cases = {
        {"held NoCopy, then FwdDone", true,
         [&](Bench& b) {
             b.resent_forward(line);
             b.at(120);
             b.srsp(SRSP_NO_COPY, 1, 7, 0, line);
             b.at(130);
             b.srsp(SRSP_FWD_DONE, 1, 7, 1, line);
             b.at(140);
         },
         [](Bench& b) {
             return b.regs.counter(CNT_RESEND) == 1 && b.regs.counter(CNT_SNOOP_TIMEOUT) == 1 &&
                    b.regs.counter(CNT_DUPLICATE_ANSWER) == 0;
         }},
        {"held NoCopy keeps the job past two timeouts", true,
         [&](Bench& b) {
             b.resent_forward(line);
             b.at(120);
             b.srsp(SRSP_NO_COPY, 1, 7, 0, line);
             b.at(350);
             b.srsp(SRSP_FWD_DONE, 1, 7, 1, line);
             b.at(360);
         },
         [](Bench& b) {
             return b.regs.counter(CNT_SNOOP_TIMEOUT) == 3 && b.regs.counter(CNT_RESEND) == 1;
         }},
        {"home data at a timeout while NoCopy is held", false,
         [&](Bench& b) {
             b.resent_forward(line);
             b.at(120);
             b.srsp(SRSP_NO_COPY, 1, 7, 0, line);
             b.at(250);
             b.data(0, 1, 7, GRANT_S, line, true);
         },
         nullptr},
        {"home data while NoCopy is held", false,
         [&](Bench& b) {
             b.resent_forward(line);
             b.at(120);
             b.srsp(SRSP_NO_COPY, 1, 7, 0, line);
             b.at(125);
             b.data(0, 1, 7, GRANT_S, line, true);
         },
         nullptr},
        {"resend before the timeout", false,
         [&](Bench& b) {
             b.owned_by_one(line);
             b.at(10);
             b.req(REQ_READ_SHARED, 0, 1, line);
             b.at(12);
             b.snp(SNP_FWD_SHARED, 1, 7, 0, line, 0, 1);
             b.at(60);
             b.snp(SNP_FWD_SHARED, 1, 7, 1, line, 0, 1);
         },
         nullptr},
        {"late answer after the hold, duplicate inside it", true,
         [&](Bench& b) {
             b.resent_forward(line);
             b.at(118);
             b.srsp(SRSP_FWD_DONE, 1, 7, 0, line);
             b.at(420);
             b.req(REQ_READ_SHARED, 2, 5, line);
             b.at(426);
             b.data(2, 5, 9, GRANT_S, line, true);
             b.at(430);
             b.srsp(SRSP_COMP_ACK, 2, 9, 0, line);
             b.at(500);
             b.srsp(SRSP_NO_COPY, 1, 7, 1, line);
             b.at(510);
         },
         [](Bench& b) {
             return b.regs.counter(CNT_UNEXPECTED_ANSWER) == 1 &&
                    b.regs.counter(CNT_SNOOP_TIMEOUT) == 4 && b.model.late_answers_dropped == 1;
         }},
        {"next request served after two timeouts, attempt 1 unanswered", false,
         [&](Bench& b) {
             b.resent_forward(line);
             b.at(118);
             b.srsp(SRSP_FWD_DONE, 1, 7, 0, line);
             b.at(250);
             b.req(REQ_READ_SHARED, 2, 5, line);
             b.at(256);
             b.data(2, 5, 9, GRANT_S, line, true);
             b.at(260);
             b.srsp(SRSP_COMP_ACK, 2, 9, 0, line);
             b.at(300);
             b.srsp(SRSP_NO_COPY, 1, 7, 1, line);
             b.at(320);
         },
         nullptr},
        {"next request served during the hold", false,
         [&](Bench& b) {
             b.resent_forward(line);
             b.at(118);
             b.srsp(SRSP_FWD_DONE, 1, 7, 0, line);
             b.at(150);
             b.req(REQ_READ_SHARED, 2, 5, line);
             b.at(160);
             b.data(2, 5, 9, GRANT_S, line, true);
         },
         nullptr},
        {"duplicate answer inside the hold", true,
         [&](Bench& b) {
             b.resent_forward(line);
             b.at(118);
             b.srsp(SRSP_FWD_DONE, 1, 7, 0, line);
             b.at(150);
             b.srsp(SRSP_NO_COPY, 1, 7, 1, line);
             b.at(160);
         },
         [](Bench& b) {
             return b.regs.counter(CNT_DUPLICATE_ANSWER) == 1 &&
                    b.regs.counter(CNT_UNEXPECTED_ANSWER) == 0;
         }},
        {"quarantine, poisoned data after the last timeout", true,
         [&](Bench& b) {
             b.recall_to_silence(line);
             b.at(420);
             b.data(32, 4, 9, GRANT_I, line, true, true);
             b.at(430);
             b.poison_write(line);
             b.at(440);
         },
         [](Bench& b) {
             return b.regs.counter(CNT_QUARANTINE) == 1 && b.regs.quarantined(1) &&
                    b.regs.counter(CNT_SNOOP_TIMEOUT) == 4 && b.regs.counter(CNT_RESEND) == 3;
         }},
        {"quarantine, data before the last timeout", false,
         [&](Bench& b) {
             b.recall_to_silence(line);
             b.at(380);
             b.data(32, 4, 9, GRANT_I, line, true, true);
             b.at(390);
             b.poison_write(line);
         },
         nullptr},
        {"quarantine, data without poison", false,
         [&](Bench& b) {
             b.recall_to_silence(line);
             b.at(420);
             b.data(32, 4, 9, GRANT_I, line, true, false);
             b.at(430);
             b.poison_write(line);
         },
         nullptr},
        {"recall lost, memory written before the last timeout", false,
         [&](Bench& b) {
             b.recall_to_silence(line);
             b.at(400);
             b.poison_write(line);
             b.at(420);
             b.data(32, 4, 9, GRANT_I, line, true, true);
             b.at(440);
         },
         nullptr},
        {"forward lost, poisoned data and write after the last timeout", true,
         [&](Bench& b) {
             b.forward_to_silence(line);
             b.at(420);
             b.data(0, 1, 7, GRANT_S, line, true, true);
             b.at(424);
             b.srsp(SRSP_COMP_ACK, 0, 7, 0, line);
             b.at(430);
             b.poison_write(line);
             b.at(440);
         },
         [](Bench& b) {
             return b.regs.counter(CNT_QUARANTINE) == 1 && b.regs.quarantined(1) &&
                    b.regs.counter(CNT_SNOOP_TIMEOUT) == 4 && b.regs.counter(CNT_RESEND) == 3;
         }},
        {"forward lost, memory written before the last timeout", false,
         [&](Bench& b) {
             b.forward_to_silence(line);
             b.at(405);
             b.poison_write(line);
             b.at(420);
             b.data(0, 1, 7, GRANT_S, line, true, true);
             b.at(424);
             b.srsp(SRSP_COMP_ACK, 0, 7, 0, line);
             b.at(440);
         },
         nullptr},
        {"forward lost by another job's quarantine, served after it", true,
         [&](Bench& b) {
             const uint64_t other = line_at(6, 3);
             b.forward_lost_elsewhere(line, other);
             b.at(430);
             b.data(32, 4, 9, GRANT_I, other, true, true);
             b.poison_write(other);
             b.at(435);
             b.data(0, 1, 7, GRANT_S, line, true, true);
             b.at(438);
             b.srsp(SRSP_COMP_ACK, 0, 7, 0, line);
             b.at(442);
             b.poison_write(line);
             b.at(450);
         },
         [](Bench& b) {
             return b.regs.counter(CNT_QUARANTINE) == 1 && b.regs.quarantined(1) &&
                    b.regs.counter(CNT_RESEND) == 6;
         }},
        {"forward lost by another job's quarantine, data before it", false,
         [&](Bench& b) {
             const uint64_t other = line_at(6, 3);
             b.forward_lost_elsewhere(line, other);
             b.at(400);
             b.data(0, 1, 7, GRANT_S, line, true, true);
             b.at(404);
             b.srsp(SRSP_COMP_ACK, 0, 7, 0, line);
             b.at(430);
             b.data(32, 4, 9, GRANT_I, other, true, true);
             b.poison_write(other);
             b.at(442);
             b.poison_write(line);
             b.at(450);
         },
         nullptr},
        {"forward lost by another job's quarantine, memory written before it", false,
         [&](Bench& b) {
             const uint64_t other = line_at(6, 3);
             b.forward_lost_elsewhere(line, other);
             b.at(410);
             b.poison_write(line);
             b.at(430);
             b.data(32, 4, 9, GRANT_I, other, true, true);
             b.poison_write(other);
             b.at(435);
             b.data(0, 1, 7, GRANT_S, line, true, true);
             b.at(438);
             b.srsp(SRSP_COMP_ACK, 0, 7, 0, line);
             b.at(450);
         },
         nullptr},
        {"watchdog recovers a CompAck wait, the next request follows", true,
         [&](Bench& b) {
             b.compack_withheld(line, 200);
             b.forwarded_read(line, 260);
         },
         [](Bench& b) {
             return b.regs.counter(CNT_WATCHDOG) == 1 &&
                    b.regs.read(REG_RECOVERY_LOG) ==
                        RasRegs::recovery_log(RECOVERY_COMPACK, 1, 3) &&
                    b.model.compack_recovered(1, 3) && !b.model.compack_recovered(1, 3);
         }},
        {"watchdog recovers a CompAck wait at its deadline", true,
         [&](Bench& b) {
             b.compack_withheld(line, 200);
             b.at(430);
             b.forwarded_read(line, 440);
         },
         [](Bench& b) {
             return b.regs.counter(CNT_WATCHDOG) == 1 &&
                    b.regs.counter(CNT_QUARANTINE_RELEASE) == 0;
         }},
        {"next request before the watchdog period", false,
         [&](Bench& b) {
             b.compack_withheld(line, 200);
             b.forwarded_read(line, 100);
         },
         nullptr},
        {"next request while the CompAck wait holds, watchdog off", false,
         [&](Bench& b) {
             b.compack_withheld(line, 0);
             b.forwarded_read(line, 2000);
         },
         nullptr},
        {"quarantine releases a CompAck wait, the line is lost", true,
         [&](Bench& b) {
             b.compack_withheld(line, 0);
             b.at(20);
             b.model.quarantine(1);
             b.at(30);
             b.data(2, 5, 9, GRANT_E, line, true, true);
             b.poison_write(line);
             b.at(34);
             b.srsp(SRSP_COMP_ACK, 2, 9, 0, line);
             b.at(40);
         },
         [](Bench& b) {
             return b.regs.counter(CNT_QUARANTINE_RELEASE) == 1 &&
                    b.regs.counter(CNT_LOST_LINE) == 1 && b.regs.counter(CNT_WATCHDOG) == 0;
         }},
        {"quarantine before the data releases the wait when it starts", true,
         [&](Bench& b) {
             b.req(REQ_READ_SHARED, 1, 2, line);
             b.at(3);
             b.model.quarantine(1);
             b.at(5);
             b.data(1, 2, 3, GRANT_E, line, true);
             b.at(10);
             b.req(REQ_READ_SHARED, 2, 5, line);
             b.at(30);
             b.data(2, 5, 9, GRANT_E, line, true, true);
             b.poison_write(line);
             b.at(34);
             b.srsp(SRSP_COMP_ACK, 2, 9, 0, line);
             b.at(40);
         },
         [](Bench& b) {
             return b.regs.counter(CNT_QUARANTINE_RELEASE) == 1 &&
                    b.regs.counter(CNT_LOST_LINE) == 1;
         }},
        {"quarantine releases a CompAck wait, the data stays good", false,
         [&](Bench& b) {
             b.compack_withheld(line, 0);
             b.at(20);
             b.model.quarantine(1);
             b.at(30);
             b.data(2, 5, 9, GRANT_E, line, true, false);
             b.poison_write(line);
         },
         nullptr},
        {"snoop to a quarantined agent", false,
         [&](Bench& b) {
             b.recall_to_silence(line);
             b.at(420);
             b.data(32, 4, 9, GRANT_I, line, true, true);
             b.poison_write(line);
             b.at(430);
             b.req(REQ_READ_NOSNP, 33, 6, line);
             b.at(500);
             b.snp(SNP_RECALL, 1, 10, 0, line);
         },
         nullptr},
        {"WriteNoSnp of a lost line, first beat in full", true,
         [&](Bench& b) {
             b.write_lost_line(line, written, first_beat);
             b.mem_write(line, memory(false, true), full_mask());
             b.at(30);
         },
         [&](Bench& b) {
             const LineData& value = b.golden.get(line);
             return lost_write_counted(b) && !value.poison[0] && value.poison[1] &&
                    value.beat(0) == written.beat(0);
         }},
        {"WriteNoSnp of the whole lost line", true,
         [&](Bench& b) {
             b.write_lost_line(line, written, full_mask());
             b.mem_write(line, memory(false, false), full_mask());
             b.at(30);
         },
         [&](Bench& b) {
             const LineData& value = b.golden.get(line);
             return lost_write_counted(b) && !value.poison[0] && !value.poison[1] &&
                    value.bytes == written.bytes;
         }},
        {"WriteNoSnp of the whole lost line with a poisoned beat", true,
         [&](Bench& b) {
             b.write_lost_line(line, memory(true, false), full_mask());
             b.mem_write(line, memory(true, false), full_mask());
             b.at(30);
         },
         [&](Bench& b) {
             const LineData& value = b.golden.get(line);
             return lost_write_counted(b) && value.poison[0] && !value.poison[1] &&
                    value.beat(1) == written.beat(1);
         }},
        {"WriteNoSnp of a lost line with its own strobes only", false,
         [&](Bench& b) {
             b.write_lost_line(line, written, {0x00ff0000u, 0x0u});
             b.mem_write(line, memory(false, false), {0x00ff0000u, 0x0u});
             b.at(30);
         },
         nullptr},
        {"WriteNoSnp of a lost line without poison on a short beat", false,
         [&](Bench& b) {
             b.write_lost_line(line, written, first_beat);
             b.mem_write(line, memory(false, false), full_mask());
             b.at(30);
         },
         nullptr},
        {"WriteNoSnp of a lost line with poison on a full beat", false,
         [&](Bench& b) {
             b.write_lost_line(line, written, first_beat);
             b.mem_write(line, memory(true, true), full_mask());
             b.at(30);
         },
         nullptr},
        {"WriteNoSnp of a lost line with other bytes in a full beat", false,
         [&](Bench& b) {
             b.write_lost_line(line, written, first_beat);
             LineData data = memory(false, true);
             data.bytes[3] ^= 0x10;
             b.mem_write(line, data, full_mask());
             b.at(30);
         },
         nullptr},
        {"atomic whose recall is lost, poisoned answer, error behind it", true,
         [&](Bench& b) {
             b.atomic_recall_to_silence(line);
             b.lost_atomic_ends(line, 420, 425, STATUS_POISON);
         },
         [&](Bench& b) { return recall_lost_counted(b) && b.model.lost_atomics == 1; }},
        {"atomic whose recall is lost answered with status OK", false,
         [&](Bench& b) {
             b.atomic_recall_to_silence(line);
             b.lost_atomic_ends(line, 420, 425, STATUS_OK);
         },
         nullptr},
        {"atomic whose recall is lost answered with status error", false,
         [&](Bench& b) {
             b.atomic_recall_to_silence(line);
             b.lost_atomic_ends(line, 420, 425, STATUS_ERROR);
         },
         nullptr},
        {"atomic whose recall is lost answered before the last timeout", false,
         [&](Bench& b) {
             b.atomic_recall_to_silence(line);
             b.lost_atomic_ends(line, 400, 425, STATUS_POISON);
         },
         nullptr},
        {"atomic whose recall is lost answered past the settle bound", false,
         [&](Bench& b) {
             b.atomic_recall_to_silence(line);
             b.lost_atomic_ends(line, 413 + settle, 425, STATUS_POISON);
         },
         nullptr},
        {"atomic whose recall is lost writes memory past the settle bound", false,
         [&](Bench& b) {
             b.atomic_recall_to_silence(line);
             b.lost_atomic_ends(line, 420, 413 + settle, STATUS_POISON);
         },
         nullptr},
        {"atomic whose recall is lost writes the line without poison", false,
         [&](Bench& b) {
             b.atomic_recall_to_silence(line);
             b.at(420);
             b.rsp(RSP_AMO_RESULT, 32, 4, 9, STATUS_POISON);
             b.mem_write(line, written, full_mask());
             b.at(440);
             b.rsp(RSP_AMO_RESULT, 33, 6, 9, STATUS_ERROR);
             b.poison_write(line);
             b.at(460);
         },
         nullptr},
        {"atomic whose recall is lost writes nothing", false,
         [&](Bench& b) {
             b.atomic_recall_to_silence(line);
             b.at(420);
             b.rsp(RSP_AMO_RESULT, 32, 4, 9, STATUS_POISON);
             b.at(440);
             b.rsp(RSP_AMO_RESULT, 33, 6, 9, STATUS_ERROR);
             b.poison_write(line);
             b.at(460);
         },
         nullptr},
        {"recall lost, data and write at the settle bound", true,
         [&](Bench& b) {
             b.recall_to_silence(line);
             b.at(412 + settle);
             b.data(32, 4, 9, GRANT_I, line, true, true);
             b.poison_write(line);
             b.at(b.now + 20);
         },
         nullptr},
        {"recall lost, data past the settle bound", false,
         [&](Bench& b) {
             b.recall_to_silence(line);
             b.at(413 + settle);
             b.data(32, 4, 9, GRANT_I, line, true, true);
             b.poison_write(line);
             b.at(b.now + 20);
         },
         nullptr},
        {"recall lost, memory written past the settle bound", false,
         [&](Bench& b) {
             b.recall_to_silence(line);
             b.at(420);
             b.data(32, 4, 9, GRANT_I, line, true, true);
             b.at(413 + settle);
             b.poison_write(line);
             b.at(b.now + 20);
         },
         nullptr},
        {"forward lost, served from a memory read made after the quarantine", true,
         [&](Bench& b) {
             b.forward_to_silence(line);
             b.at(420);
             b.poison_write(line);
             b.model.on_mem_read(line, 1);
             b.at(480);
             b.model.on_mem_read_done(line, 1);
             b.at(480 + settle);
             b.data(0, 1, 7, GRANT_S, line, true, true);
             b.at(b.now + 4);
             b.srsp(SRSP_COMP_ACK, 0, 7, 0, line);
             b.at(b.now + 20);
         },
         nullptr},
        {"forward lost, data past the settle bound after its memory read", false,
         [&](Bench& b) {
             b.forward_to_silence(line);
             b.at(420);
             b.poison_write(line);
             b.model.on_mem_read(line, 1);
             b.at(480);
             b.model.on_mem_read_done(line, 1);
             b.at(481 + settle);
             b.data(0, 1, 7, GRANT_S, line, true, true);
             b.at(b.now + 4);
             b.srsp(SRSP_COMP_ACK, 0, 7, 0, line);
             b.at(b.now + 20);
         },
         nullptr},
        {"WriteNoSnp of a lost line completed with poison", false,
         [&](Bench& b) {
             b.write_lost_line(line, written, first_beat, STATUS_POISON);
             b.mem_write(line, memory(false, true), full_mask());
             b.at(30);
         },
         nullptr},
        {"WriteNoSnp whose recall is lost, part of the line", true,
         [&](Bench& b) {
             b.write_recall_to_silence(line, written, first_beat);
             b.at(420);
             b.rsp(RSP_COMP, 32, 4, 9, STATUS_POISON);
             b.at(430);
             b.mem_write(line, memory(true, true), full_mask());
             b.at(440);
         },
         recall_lost_counted},
        {"WriteNoSnp of the whole line whose recall is lost", true,
         [&](Bench& b) {
             b.write_recall_to_silence(line, written, full_mask());
             b.at(420);
             b.rsp(RSP_COMP, 32, 4, 9, STATUS_POISON);
             b.at(430);
             b.mem_write(line, memory(true, true), full_mask());
             b.at(440);
         },
         recall_lost_counted},
        {"WriteNoSnp whose recall is lost completed with status OK", false,
         [&](Bench& b) {
             b.write_recall_to_silence(line, written, full_mask());
             b.at(420);
             b.rsp(RSP_COMP, 32, 4, 9);
             b.at(430);
             b.mem_write(line, memory(true, true), full_mask());
             b.at(440);
         },
         nullptr},
        {"WriteNoSnp whose recall is lost completed before the last timeout", false,
         [&](Bench& b) {
             b.write_recall_to_silence(line, written, full_mask());
             b.at(380);
             b.rsp(RSP_COMP, 32, 4, 9, STATUS_POISON);
             b.at(430);
             b.mem_write(line, memory(true, true), full_mask());
             b.at(440);
         },
         nullptr},
        {"WriteNoSnp whose recall is lost writes memory before the last timeout", false,
         [&](Bench& b) {
             b.write_recall_to_silence(line, written, full_mask());
             b.at(400);
             b.mem_write(line, memory(true, true), full_mask());
             b.at(420);
             b.rsp(RSP_COMP, 32, 4, 9, STATUS_POISON);
             b.at(440);
         },
         nullptr},
        {"WriteNoSnp whose recall is lost with its own strobes only", false,
         [&](Bench& b) {
             b.write_recall_to_silence(line, written, first_beat);
             b.at(420);
             b.rsp(RSP_COMP, 32, 4, 9, STATUS_POISON);
             b.at(430);
             b.mem_write(line, memory(true, true), first_beat);
             b.at(440);
         },
         nullptr},
        {"WriteNoSnp whose recall is lost written as a lost line", false,
         [&](Bench& b) {
             b.write_recall_to_silence(line, written, first_beat);
             b.at(420);
             b.rsp(RSP_COMP, 32, 4, 9, STATUS_POISON);
             b.at(430);
             b.mem_write(line, memory(false, true), full_mask());
             b.at(440);
         },
         nullptr},
        {"WriteNoSnp of the whole line whose recall is lost written without poison", false,
         [&](Bench& b) {
             b.write_recall_to_silence(line, written, full_mask());
             b.at(420);
             b.rsp(RSP_COMP, 32, 4, 9, STATUS_POISON);
             b.at(430);
             b.mem_write(line, memory(false, false), full_mask());
             b.at(440);
         },
         nullptr},
    };
    for (const Case& test : cases) {
        Bench bench(100, env.report.verbose);
        test.steps(bench);
        if (test.legal) {
            bench.model.final_check();
            check(env, bench.report.errors == 0, "model self-check '%s': %d errors on a legal "
                  "sequence", test.name, bench.report.errors);
            check(env, bench.model.idle(), "model self-check '%s': the model is not idle",
                  test.name);
            if (test.counts)
                check(env, test.counts(bench), "model self-check '%s': counters differ",
                      test.name);
        } else {
            bench.model.final_check();
            check(env, bench.report.errors > 0, "model self-check '%s': an illegal sequence "
                  "passed", test.name);
        }
    }
}

}  // namespace

// The random error tests end with the registers, against the events the harness caused.
void check_error_registers(Env& env) {
    // which memory error is logged first depends on response timing the harness does not
    // follow, so only valid and overflow are compared
    env.regs.set_dont_care(REG_AXI_ERR_LOG, 0xeu);
    env.regs.set_dont_care(REG_AXI_ERR_LINE_LO, 0xffffffffu);
    env.regs.set_dont_care(REG_AXI_ERR_LINE_HI, 0x3ffu);
    expect_registers(env, "after random errors");
}

std::vector<TestCase> ras_tests() {
    return {
        {"ras_model_selfcheck", 1, 2000, test_model_selfcheck},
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
        {"ras_quarantine_frees_held_credit", 1, 80000, test_quarantine_frees_held_credit},
        {"ras_watchdog_reclaims_held_credit", 1, 80000, test_watchdog_reclaims_held_credit},
        {"review_late_answer_after_resend", 1, 60000, test_late_answer_after_resend},
        {"dr08_quarantine_lost_line", 1, 60000, test_dr08_lost_line},
        {"ras_forward_lost_by_other_job", 1, 60000,
         [](Env& env) { lost_by_other_job(env, true); }},
        {"ras_recall_lost_by_other_job", 1, 60000,
         [](Env& env) { lost_by_other_job(env, false); }},
        {"ras_lost_line_evict", 1, 60000,
         [](Env& env) { lost_line_request(env, REQ_EVICT); }},
        {"ras_lost_line_writeback", 1, 60000,
         [](Env& env) { lost_line_request(env, REQ_WRITEBACK_FULL); }},
        {"ras_lost_line_clean_unique", 1, 60000,
         [](Env& env) { lost_line_request(env, REQ_CLEAN_UNIQUE); }},
        {"ras_lost_line_write_nosnp_partial", 1, 60000,
         [](Env& env) { lost_line_write(env, {0x00ff0ff0u, 0x0u}, {}); }},
        {"ras_lost_line_write_nosnp_first_beat", 1, 60000,
         [](Env& env) { lost_line_write(env, {0xffffffffu, 0x0000ffffu}, {}); }},
        {"ras_lost_line_write_nosnp_second_beat", 1, 60000,
         [](Env& env) { lost_line_write(env, {0x80000001u, 0xffffffffu}, {}); }},
        {"ras_lost_line_write_nosnp_full", 1, 60000,
         [](Env& env) { lost_line_write(env, full_mask(), {}); }},
        {"ras_lost_line_write_nosnp_poisoned_beat", 1, 60000,
         [](Env& env) { lost_line_write(env, full_mask(), {false, true}); }},
        {"ras_write_nosnp_recall_lost_partial", 1, 60000,
         [](Env& env) { write_nosnp_recall_lost(env, {0x00ff0ff0u, 0x0u}); }},
        {"ras_write_nosnp_recall_lost_full", 1, 60000,
         [](Env& env) { write_nosnp_recall_lost(env, full_mask()); }},
        {"ras_atomic_recall_quarantined_int", 1, 60000,
         [](Env& env) { atomic_recall_quarantined(env, LOST_INT); }},
        {"ras_atomic_recall_quarantined_fp64", 1, 60000,
         [](Env& env) { atomic_recall_quarantined(env, LOST_FP64); }},
        {"ras_atomic_recall_quarantined_cas", 1, 60000,
         [](Env& env) { atomic_recall_quarantined(env, LOST_CAS); }},
        {"dr09_resent_forward_no_double_data", 1, 60000, test_dr09_resent_forward},
        {"test_model_forward_resend_nocopy_first", 1, 40000,
         test_model_forward_resend_nocopy_first},
        {"test_model_recall_resend_nocopy", 1, 40000, test_model_recall_resend_nocopy},
        {"test_model_forward_repeat_shared", 1, 40000, test_model_forward_repeat_shared},
        {"test_model_late_answer_owner_reuse", 1, 40000, test_model_late_answer_owner_reuse},
        {"ras_watchdog_withheld_beat", 1, 40000, test_watchdog_withheld_beat},
        {"lb3_quarantine_releases_block", 1, 40000,
         [](Env& env) { quarantine_releases(env, 0, false); }},
        {"lb3_quarantine_releases_tracker", 1, 40000,
         [](Env& env) { quarantine_releases(env, 0, true); }},
        {"lb3_quarantine_releases_block_watchdog", 1, 40000,
         [](Env& env) { quarantine_releases(env, 1000, false); }},
        {"lb3_quarantine_releases_tracker_watchdog", 1, 40000,
         [](Env& env) { quarantine_releases(env, 1000, true); }},
        {"lb6_watchdog_recovers_block", 1, 40000, [](Env& env) { watchdog_recovers(env, false); }},
        {"lb6_watchdog_recovers_tracker", 1, 40000,
         [](Env& env) { watchdog_recovers(env, true); }},
        {"ras_scrub_single_flip", 1, 60000, test_scrub_single_flip},
        {"ras_scrub_double_flip", 1, 60000, test_scrub_double_flip},
    };
}

}  // namespace lhn
