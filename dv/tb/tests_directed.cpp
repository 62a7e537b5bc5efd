// Sync forwarding and snoop answer cases shared by the lhn36 and lhn128 suites
#include <cstdio>
#include <string>
#include <vector>

#include "amo_ref.h"
#include "env.h"
#include "test_steps.h"
#include "tests.h"

namespace lhn {

namespace {

using namespace steps;

constexpr uint64_t WAIT = 20000;
constexpr uint64_t SETTLE = 100;  // cycles after which a Sync request without an answer is parked
constexpr uint64_t DONE = 1ull << 63;
constexpr int WORD = 8;            // byte offset of the word under test

// lhn128 moves every agent above 63, so the upper bits of the agent fields are used
int agent_id(int agent) { return COHERENT_AGENTS > 64 ? agent + 64 : agent; }

constexpr int SETTER = COHERENT_AGENTS;
constexpr int READER = COHERENT_AGENTS + 1;

uint64_t lock_of(int agent) { return static_cast<uint64_t>(agent) + 1; }

uint64_t word_of(const LineData& data, int offset) {
    uint64_t value = 0;
    for (int i = 7; i >= 0; --i) value = (value << 8) | data.bytes[offset + i];
    return value;
}

const Agent::Request& answer(Env& env, int agent, int handle) {
    wait_done(env, agent, handle, WAIT);
    return env.agent(agent).request(handle);
}

int issue_at(Env& env, int agent, int op, uint64_t line, IssueOptions options, uint64_t cycle) {
    options.not_before = cycle;
    return start(env, agent, op, line, options);
}

// the whole line written with zeros by a non-coherent requester
void zero_line(Env& env, uint64_t line) {
    IssueOptions options = partial_write(env, 0xffffffffu, 0xffffffffu);
    options.data = LineData{};
    complete(env, SETTER, REQ_WRITE_NOSNP, line, options, WAIT);
}

void expect_word(Env& env, uint64_t line, int offset, uint64_t expected, const char* when) {
    const uint64_t seen = word_of(read_line(env, line, READER, WAIT), offset);
    check(env, seen == expected, "%s: word 0x%llx holds 0x%llx, expected 0x%llx", when,
          hex(addr_of(line) + static_cast<uint64_t>(offset)), hex(seen), hex(expected));
}

// A LockRelease that finds a free lock without waiters writes nothing, so the fetch-or
// right behind it on the cached line must start from the word as it was.
void test_release_error_keeps_word(Env& env) {
    Lines lines;
    lines.base_set = 310;
    const int releaser = agent_id(1), other = agent_id(2);
    for (int gap = 1; gap <= 4; ++gap) {
        const uint64_t line = lines.fresh();
        zero_line(env, line);
        const int install = complete(env, SETTER, REQ_ATOMIC, line,
                                     amo(AMO_CODE_ADD, true, false, 0, 0), WAIT);
        expect_ok(env, env.agent(SETTER).request(install), "fetch-add that installs the line");
        check(env, env.model.line_cached(line), "gap %d: line 0x%llx is not in the line cache",
              gap, hex(line));

        const uint64_t first = env.now + 8;
        const int release = issue_at(env, releaser, REQ_SYNC, line,
                                     sync_op(SYNC_LOCK_RELEASE, WORD), first);
        const int fetch = issue_at(env, other, REQ_ATOMIC, line,
                                   amo(AMO_CODE_OR, true, false, WORD, 0), first + gap);
        char what[120];
        std::snprintf(what, sizeof what, "gap %d: LockRelease of a free lock without waiters",
                      gap);
        expect_sync(env, answer(env, releaser, release), STATUS_ERROR, false, 0, what);
        const Agent::Request& fetched = answer(env, other, fetch);
        std::snprintf(what, sizeof what, "gap %d: fetch-or behind the release", gap);
        expect_ok(env, fetched, what);
        check(env, fetched.result == 0, "%s returned 0x%llx, expected 0", what,
              hex(fetched.result));
        expect_word(env, line, WORD, 0, what);
        check(env, word_of(env.ddr.read_line(line), WORD) == 0,
              "gap %d: memory holds 0x%llx in the word after the flush", gap,
              hex(word_of(env.ddr.read_line(line), WORD)));
    }
    expect_registers(env, "after the release errors");
    flush_atomic_lines(env);
}

// Another agent's LockRelease fails on a held lock with a waiter, and the holder's own
// release follows `gap` cycles later. It must hand the lock to the waiter.
void test_release_error_then_handover(Env& env) {
    Lines lines;
    lines.base_set = 610;
    const int holder = agent_id(1), waiter = agent_id(5), stranger = agent_id(16);
    for (int gap = 1; gap <= 5; ++gap) {
        const uint64_t line = lines.fresh();
        zero_line(env, line);
        char what[120];

        const int acquire = complete(env, holder, REQ_SYNC, line,
                                     sync_op(SYNC_LOCK_ACQUIRE, WORD), WAIT);
        std::snprintf(what, sizeof what, "gap %d: LockAcquire of the free lock", gap);
        expect_sync(env, env.agent(holder).request(acquire), STATUS_OK, true, 0, what);
        const int parked = start(env, waiter, REQ_SYNC, line, sync_op(SYNC_LOCK_ACQUIRE, WORD));
        env.run(SETTLE);
        std::snprintf(what, sizeof what, "gap %d: LockAcquire of agent %d", gap, waiter);
        expect_parked(env, waiter, parked, what);

        const uint64_t first = env.now + 8;
        const int wrong = issue_at(env, stranger, REQ_SYNC, line,
                                   sync_op(SYNC_LOCK_RELEASE, WORD), first);
        const int right = issue_at(env, holder, REQ_SYNC, line,
                                   sync_op(SYNC_LOCK_RELEASE, WORD), first + gap);
        std::snprintf(what, sizeof what, "gap %d: LockRelease of agent %d, not the holder", gap,
                      stranger);
        expect_sync(env, answer(env, stranger, wrong), STATUS_ERROR, false, 0, what);
        std::snprintf(what, sizeof what, "gap %d: LockRelease of the holder", gap);
        expect_sync(env, answer(env, holder, right), STATUS_OK, true, lock_of(holder), what);
        std::snprintf(what, sizeof what, "gap %d: handover to agent %d", gap, waiter);
        expect_sync(env, answer(env, waiter, parked), STATUS_OK, true, lock_of(holder), what);
        expect_word(env, line, WORD, lock_of(waiter), what);

        const int last = complete(env, waiter, REQ_SYNC, line, sync_op(SYNC_LOCK_RELEASE, WORD),
                                  WAIT);
        std::snprintf(what, sizeof what, "gap %d: LockRelease of the new holder", gap);
        expect_sync(env, env.agent(waiter).request(last), STATUS_OK, true, lock_of(waiter), what);
        expect_word(env, line, WORD, 0, what);
    }
    expect_registers(env, "after the handovers");
    flush_atomic_lines(env);
}

// A dirty owner's recall data spends 110 cycles in the mesh, its NoCopy to the resend
// is held, and an agent that the job never snooped answers attempt 0. That answer is
// unexpected and must not settle the recall.
enum class Stray { INV_ACK, DATA };

void stray_round(Env& env, uint64_t line, bool atomic, Stray stray) {
    const int owner = agent_id(3), requester = agent_id(20), outsider = agent_id(30);
    own(env, owner, line, false, WAIT);
    const uint64_t dirty = env.rng.next() | 1;
    std::vector<uint8_t> bytes(8);
    for (int i = 0; i < 8; ++i) bytes[i] = static_cast<uint8_t>(dirty >> (8 * i));
    env.agent(owner).store(line, WORD, bytes);
    env.agent(owner).snoop_delay_for_line[line] = 0;
    env.agent(owner).faults.delay_snoop(line, 0, 110);

    const uint32_t unexpected = env.regs.counter(CNT_UNEXPECTED_ANSWER);
    const uint32_t duplicates = env.regs.counter(CNT_DUPLICATE_ANSWER);
    reg_write(env, REG_ANSWER_ERR_LOG, LOG_VALID);
    const uint64_t operand = 0x1234;
    const uint64_t issued = env.now;
    const int handle = atomic ? start(env, requester, REQ_ATOMIC, line,
                                      amo(AMO_CODE_ADD, true, false, WORD, operand))
                              : start(env, requester, REQ_READ_NOSNP, line);

    // the stray answer goes 8 cycles after the resend reached the owner
    Agent& snooped = env.agent(owner);
    env.run_until([&] {
        for (const auto& arrival : snooped.snoops_received)
            if (arrival.cycle >= issued && arrival.snp.line == line && arrival.snp.attempt == 1)
                return true;
        return false;
    }, 400, "the resent recall");
    int home_id = -1;
    for (const auto& arrival : snooped.snoops_received)
        if (arrival.cycle >= issued && arrival.snp.line == line && arrival.snp.attempt == 0)
            home_id = arrival.snp.owner;
    check(env, home_id >= 0, "no attempt 0 of the recall reached agent %d", owner);
    env.run(8);
    check(env, !env.agent(requester).done(handle), "the request of agent %d ended before the "
          "stray answer", requester);
    if (stray == Stray::INV_ACK)
        env.agent(outsider).send_bogus_srsp(SRSP_INV_ACK, home_id, 0, line, false);
    else
        env.agent(outsider).send_bogus_din(DIN_SNOOP, home_id, 0, line, false);

    const Agent::Request& done = answer(env, requester, handle);
    env.quiesce();
    const char* what = atomic ? "fetch-add after the stray answer" : "ReadNoSnp after the "
                                                                     "stray answer";
    if (atomic) {
        expect_ok(env, done, what);
        check(env, done.result == dirty, "%s returned 0x%llx, expected the owner's word 0x%llx",
              what, hex(done.result), hex(dirty));
        expect_word(env, line, WORD, dirty + operand, what);
    } else {
        check(env, done.got_data && word_of(done.received, WORD) == dirty,
              "%s read 0x%llx, expected the owner's word 0x%llx", what,
              hex(word_of(done.received, WORD)), hex(dirty));
    }
    const uint64_t in_memory = word_of(env.ddr.read_line(line), WORD);
    const uint64_t expected = atomic ? dirty + operand : dirty;
    check(env, in_memory == expected, "%s: memory holds 0x%llx, expected 0x%llx", what,
          hex(in_memory), hex(expected));

    const uint32_t beats = stray == Stray::DATA ? BEATS : 1;
    check(env, env.regs.counter(CNT_UNEXPECTED_ANSWER) == unexpected + beats &&
               env.regs.counter(CNT_DUPLICATE_ANSWER) == duplicates,
          "%s: the model counts %u unexpected and %u duplicate answers, expected %u and 0", what,
          env.regs.counter(CNT_UNEXPECTED_ANSWER) - unexpected,
          env.regs.counter(CNT_DUPLICATE_ANSWER) - duplicates, beats);
    // the second beat of a stray data pair sets the overflow bit
    const int message = stray == Stray::DATA ? MSG_SNOOP_DATA : MSG_SNOOP_RESPONSE;
    const int op = stray == Stray::DATA ? static_cast<int>(DIN_SNOOP) : SRSP_INV_ACK;
    const uint32_t overflow = stray == Stray::DATA ? LOG_OVERFLOW : 0;
    check(env, env.regs.read(REG_ANSWER_ERR_LOG) ==
                   (RasRegs::answer_log(ANSWER_UNEXPECTED, message, op, outsider, home_id, 0) |
                    overflow),
          "%s: the model logs 0x%08x for the stray answer", what,
          env.regs.read(REG_ANSWER_ERR_LOG));
    expect_registers(env, what);
}

void test_stray_answer_unexpected(Env& env) {
    env.check_irq = false;
    reg_write(env, REG_SNOOP_TIMEOUT, 60);
    Lines lines;
    lines.base_set = 910;
    stray_round(env, lines.fresh(), false, Stray::INV_ACK);
    stray_round(env, lines.fresh(), true, Stray::INV_ACK);
    stray_round(env, lines.fresh(), false, Stray::DATA);
    stray_round(env, lines.fresh(), true, Stray::DATA);
    flush_atomic_lines(env);
}

// An InvAck to attempt 0 that is slower than two timeouts keeps the home ID of its job,
// so the next job of that ID cannot take it for its own answer.
void test_slow_ack_not_reused(Env& env) {
    env.check_irq = false;
    const uint64_t timeout = 40;
    reg_write(env, REG_SNOOP_TIMEOUT, static_cast<uint32_t>(timeout));
    Lines lines;
    lines.base_set = 1210;
    const int slow = agent_id(5), quick = agent_id(6), taker = agent_id(7);
    const uint64_t x = lines.fresh();
    std::vector<uint64_t> ys;
    for (int k = 0; k < 12; ++k) ys.push_back(lines.fresh());
    share(env, {slow, quick}, x, WAIT);
    for (uint64_t y : ys) share(env, {slow, quick}, y, WAIT);

    for (int agent : {slow, quick}) {
        env.agent(agent).snoop_delay_for_line[x] = 0;
        for (uint64_t y : ys) env.agent(agent).snoop_delay_for_line[y] = 0;
    }
    env.agent(slow).faults.delay_snoop(x, 0, 130);
    // Only attempt 0 of a Y invalidation is held. Holding every attempt queues about 48
    // answers of the slow agent on the port at once, and many then miss the timeout of
    // attempt 3.
    for (uint64_t y : ys) env.agent(slow).faults.hold[{y, 0}] = 150;

    const uint32_t duplicates = env.regs.counter(CNT_DUPLICATE_ANSWER);
    const uint32_t unexpected = env.regs.counter(CNT_UNEXPECTED_ANSWER);
    const int upgrade = start(env, taker, REQ_READ_UNIQUE, x);
    wait_done(env, taker, upgrade, WAIT);
    expect_state(env, taker, x, Agent::E);
    check(env, env.regs.counter(CNT_DUPLICATE_ANSWER) == duplicates + 1 &&
               env.regs.counter(CNT_UNEXPECTED_ANSWER) == unexpected,
          "the model counts %u duplicate and %u unexpected answers for the slow InvAck, "
          "expected 1 and 0", env.regs.counter(CNT_DUPLICATE_ANSWER) - duplicates,
          env.regs.counter(CNT_UNEXPECTED_ANSWER) - unexpected);

    env.run(10);
    const uint64_t issued = env.now;
    std::vector<std::pair<int, int>> handles;
    for (int k = 0; k < 12; ++k) {
        const int agent = agent_id(8 + k);
        handles.push_back({agent, start(env, agent, REQ_READ_UNIQUE, ys[k])});
    }
    for (auto [agent, handle] : handles) wait_done(env, agent, handle, WAIT);
    env.quiesce();

    // each Y line reaches its requester only after the slow agent's own answer for it
    for (int k = 0; k < 12; ++k) {
        const auto [agent, handle] = handles[k];
        uint64_t answered = 0;
        for (const auto& sent : env.agent(slow).answers_sent)
            if (sent.cycle >= issued && sent.line == ys[k] && sent.srsp.op != SRSP_COMP_ACK) {
                answered = sent.cycle;
                break;
            }
        const Agent::Request& request = env.agent(agent).request(handle);
        check(env, answered != 0, "agent %d never answered the invalidation of Y%d", slow, k);
        check(env, request.got_data && request.data_cycle > answered,
              "agent %d got Y%d at cycle %llu, agent %d answered for it at %llu", agent, k,
              static_cast<unsigned long long>(request.data_cycle), slow,
              static_cast<unsigned long long>(answered));
        expect_state(env, agent, ys[k], Agent::E);
        expect_state(env, slow, ys[k], Agent::I);
    }
    expect_registers(env, "after the Y lines");
}

}  // namespace

std::vector<TestCase> directed_tests(const std::string& prefix) {
    return {
        {prefix + "sync_release_error_keeps_word", 1, 100000, test_release_error_keeps_word},
        {prefix + "sync_release_error_then_handover", 1, 100000,
         test_release_error_then_handover},
        {prefix + "snoop_stray_answer_unexpected", 1, 100000, test_stray_answer_unexpected},
        {prefix + "review_slow_ack_not_reused", 1, 100000, test_slow_ack_not_reused},
    };
}

}  // namespace lhn
