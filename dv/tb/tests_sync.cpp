// Barrier and queue-lock requests at the top level
#include <algorithm>
#include <cstdio>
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
using steps::expect_ok;
using steps::expect_parked;
using steps::expect_registers;
using steps::expect_sync;
using steps::flush_atomic_lines;
using steps::hex;
using steps::own;
using steps::reg_read;
using steps::reg_write;
using steps::release_agent;
using steps::share;
using steps::start;
using steps::sync_cancel;
using steps::sync_op;
using steps::wait_done;

constexpr uint64_t WAIT = 8000;
constexpr uint64_t SETTLE = 100;  // cycles after which a request that has no answer is parked
constexpr uint32_t TIMEOUT = 100;
constexpr int LAST_ATTEMPT = 3;
constexpr uint64_t DONE = 1ull << 63;
constexpr uint64_t GENERATION = 1ull << 32;
// plain stores and reads of sync words go through agents that never park
constexpr int SETTER = 33;
constexpr int READER = 34;

struct Lines {
    int next = 0;
    int base_set;
    explicit Lines(int base) : base_set(base) {}
    uint64_t fresh() {
        const int n = next++;
        return steps::line_in_set((base_set + n * 7) % SETS, 11 + n / SETS);
    }
};

uint64_t address(uint64_t line, int offset) { return addr_of(line) + static_cast<uint64_t>(offset); }

int sync_start(Env& env, int agent, uint64_t line, int op, int offset, uint32_t participants = 0,
               uint64_t delay = 0) {
    IssueOptions options = sync_op(op, offset, participants);
    options.not_before = env.now + delay;
    return start(env, agent, REQ_SYNC, line, options);
}

const Agent::Request& answer(Env& env, int agent, int handle) {
    wait_done(env, agent, handle, WAIT);
    return env.agent(agent).request(handle);
}

const Agent::Request& sync_now(Env& env, int agent, uint64_t line, int op, int offset,
                               uint32_t participants = 0) {
    return answer(env, agent, sync_start(env, agent, line, op, offset, participants));
}

int park(Env& env, int agent, uint64_t line, int op, int offset, uint32_t participants = 0) {
    const int handle = sync_start(env, agent, line, op, offset, participants);
    env.run(SETTLE);
    char what[80];
    std::snprintf(what, sizeof what, "the request of agent %d on word 0x%llx", agent,
                  hex(address(line, offset)));
    expect_parked(env, agent, handle, what);
    return handle;
}

void set_word(Env& env, uint64_t line, int offset, uint64_t value) {
    const int handle = complete(env, SETTER, REQ_ATOMIC, line,
                                amo(AMO_CODE_SWAP, true, false, offset, value), WAIT);
    expect_ok(env, env.agent(SETTER).request(handle), "swap into a sync word");
}

uint64_t word_now(Env& env, uint64_t line, int offset) {
    const int handle = complete(env, READER, REQ_READ_NOSNP, line, {}, WAIT);
    const LineData& data = env.agent(READER).request(handle).received;
    uint64_t value = 0;
    for (int i = 7; i >= 0; --i) value = (value << 8) | data.bytes[offset + i];
    return value;
}

void expect_word(Env& env, uint64_t line, int offset, uint64_t expected, const char* when) {
    const uint64_t seen = word_now(env, line, offset);
    check(env, seen == expected, "%s: word 0x%llx holds 0x%llx, expected 0x%llx", when,
          hex(address(line, offset)), hex(seen), hex(expected));
}

// a plain store of the whole word by a coherent agent, which keeps the line dirty
void store_word(Env& env, int agent, uint64_t line, int offset, uint64_t value) {
    own(env, agent, line, false, WAIT);
    std::vector<uint8_t> bytes(8);
    for (int i = 0; i < 8; ++i) bytes[i] = static_cast<uint8_t>(value >> (8 * i));
    env.agent(agent).store(line, offset, bytes);
}

uint64_t lock_of(int agent) { return static_cast<uint64_t>(agent) + 1; }

void expect_done(Env& env, int agent, int handle, uint64_t found, const char* what) {
    expect_sync(env, answer(env, agent, handle), STATUS_OK, true, found, what);
}

// The agent loses every attempt of an invalidation on a line of its own, so the home
// quarantines it one timeout after the harness does.
void quarantine(Env& env, Lines& lines, int agent) {
    const uint64_t trigger = lines.fresh();
    share(env, {agent, 30}, trigger, WAIT);
    env.agent(agent).faults.lose_snoops(trigger, 0, LAST_ATTEMPT);
    complete(env, 31, REQ_READ_UNIQUE, trigger, {}, WAIT);
    env.run(200);
    check(env, env.agent(agent).quarantined, "agent %d was not quarantined", agent);
}

void ras_setup(Env& env) {
    env.check_irq = false;
    reg_write(env, REG_SNOOP_TIMEOUT, TIMEOUT);
}

// Agents park on lock words held by the last agent until `count` entries are taken.
// Returns the (agent, handle) of every waiter, in park order.
std::vector<std::pair<int, int>> fill_table(Env& env, Lines& lines, int count,
                                            std::vector<uint64_t>& words) {
    const int holder = 31;
    std::vector<std::pair<int, int>> waiters;
    while (static_cast<int>(waiters.size()) < count) {
        const uint64_t line = lines.fresh();
        words.push_back(line);
        set_word(env, line, 0, 0);
        expect_sync(env, sync_now(env, holder, line, SYNC_LOCK_ACQUIRE, 0), STATUS_OK, true, 0,
                    "LockAcquire of the holder");
        for (int agent = 0; agent < holder && static_cast<int>(waiters.size()) < count; ++agent)
            waiters.push_back({agent, sync_start(env, agent, line, SYNC_LOCK_ACQUIRE, 0)});
        env.run(SETTLE);
    }
    for (auto [agent, handle] : waiters) expect_parked(env, agent, handle, "a filling waiter");
    // requests issued in one cycle are accepted, and park, in the port's order
    std::stable_sort(waiters.begin(), waiters.end(), [&](const auto& a, const auto& b) {
        return env.agent(a.first).request(a.second).accept_cycle <
               env.agent(b.first).request(b.second).accept_cycle;
    });
    return waiters;
}

// rows of the outcome table

void test_sync_lock_rows(Env& env) {
    Lines lines(1900);
    const uint64_t line = lines.fresh();
    set_word(env, line, 0, 0);

    expect_sync(env, sync_now(env, 1, line, SYNC_LOCK_ACQUIRE, 0), STATUS_OK, true, 0,
                "LockAcquire of a free lock");
    const int first = park(env, 2, line, SYNC_LOCK_ACQUIRE, 0);
    const int second = park(env, 3, line, SYNC_LOCK_ACQUIRE, 0);
    expect_sync(env, sync_now(env, 4, line, SYNC_LOCK_RELEASE, 0), STATUS_ERROR, false, 0,
                "LockRelease of a lock held by another agent");

    // the holder releases to its waiters in park order
    expect_sync(env, sync_now(env, 1, line, SYNC_LOCK_RELEASE, 0), STATUS_OK, true, lock_of(1),
                "LockRelease with waiters");
    expect_done(env, 2, first, lock_of(1), "handover to the first waiter");
    expect_parked(env, 3, second, "the second waiter");
    expect_sync(env, sync_now(env, 2, line, SYNC_LOCK_RELEASE, 0), STATUS_OK, true, lock_of(2),
                "LockRelease of the first waiter");
    expect_done(env, 3, second, lock_of(1), "handover to the second waiter");
    expect_sync(env, sync_now(env, 3, line, SYNC_LOCK_RELEASE, 0), STATUS_OK, true, lock_of(3),
                "LockRelease without waiters");
    expect_sync(env, sync_now(env, 4, line, SYNC_LOCK_RELEASE, 0), STATUS_ERROR, false, 0,
                "LockRelease of a free lock without waiters");
    expect_word(env, line, 0, 0, "after the last release");

    // the holder's own LockAcquire parks behind its lock, and only a cancel ends it
    expect_sync(env, sync_now(env, 5, line, SYNC_LOCK_ACQUIRE, 0), STATUS_OK, true, 0,
                "LockAcquire of a free lock");
    const int self = park(env, 5, line, SYNC_LOCK_ACQUIRE, 0);
    sync_cancel(env, false, address(line, 0));
    expect_sync(env, answer(env, 5, self), STATUS_ERROR, false, 0,
                "the holder's own waiter, cancelled");
    expect_sync(env, sync_now(env, 5, line, SYNC_LOCK_RELEASE, 0), STATUS_OK, true, lock_of(5),
                "LockRelease of the holder");
    expect_registers(env, "after the lock rows");
    flush_atomic_lines(env);
}

// A plain store that frees a lock leaves its waiters parked until the next LockAcquire
// or LockRelease hands the lock on.
void test_sync_store_frees_lock(Env& env) {
    Lines lines(1910);
    const uint64_t line = lines.fresh();
    set_word(env, line, 0, 0);
    expect_sync(env, sync_now(env, 1, line, SYNC_LOCK_ACQUIRE, 0), STATUS_OK, true, 0,
                "LockAcquire of a free lock");
    const int first = park(env, 2, line, SYNC_LOCK_ACQUIRE, 0);
    const int second = park(env, 3, line, SYNC_LOCK_ACQUIRE, 0);

    store_word(env, 5, line, 0, 0);
    env.run(500);
    expect_parked(env, 2, first, "the head waiter after the store");
    expect_parked(env, 3, second, "the second waiter after the store");

    // LockAcquire on a free lock with waiters hands it on, then parks
    const int acquirer = sync_start(env, 4, line, SYNC_LOCK_ACQUIRE, 0);
    expect_done(env, 2, first, lock_of(1), "handover by a LockAcquire");
    env.run(SETTLE);
    expect_parked(env, 4, acquirer, "the LockAcquire behind the waiters");
    expect_parked(env, 3, second, "the second waiter");

    // LockRelease on a free lock with waiters is a release error and hands it on
    store_word(env, 5, line, 0, 0);
    env.run(500);
    expect_parked(env, 3, second, "the second waiter after the second store");
    expect_sync(env, sync_now(env, 6, line, SYNC_LOCK_RELEASE, 0), STATUS_ERROR, false, 0,
                "LockRelease of a free lock with waiters");
    expect_done(env, 3, second, lock_of(1), "handover by a LockRelease with an error");
    expect_sync(env, sync_now(env, 3, line, SYNC_LOCK_RELEASE, 0), STATUS_OK, true, lock_of(3),
                "LockRelease of the second waiter");
    expect_done(env, 4, acquirer, 0, "handover to the LockAcquire that found the lock free");
    expect_sync(env, sync_now(env, 4, line, SYNC_LOCK_RELEASE, 0), STATUS_OK, true, lock_of(4),
                "the last LockRelease");
    expect_word(env, line, 0, 0, "after the last release");
    expect_registers(env, "after the stores");
    flush_atomic_lines(env);
}

void test_sync_barrier_rows(Env& env) {
    Lines lines(1920);
    const uint64_t line = lines.fresh();
    const int offset = 8;
    set_word(env, line, offset, 0);

    expect_sync(env, sync_now(env, 1, line, SYNC_BARRIER_ARRIVE, offset, 0), STATUS_ERROR, false,
                0, "BarrierArrive with N zero");
    const int first = park(env, 1, line, SYNC_BARRIER_ARRIVE, offset, 3);
    const int second = park(env, 2, line, SYNC_BARRIER_ARRIVE, offset, 3);
    expect_sync(env, sync_now(env, 3, line, SYNC_BARRIER_ARRIVE, offset, 3), STATUS_OK, true, 2,
                "the completing BarrierArrive");
    expect_done(env, 1, first, 0, "the first barrier waiter");
    expect_done(env, 2, second, 1, "the second barrier waiter");
    const auto& woken_first = env.agent(1).request(first);
    const auto& woken_second = env.agent(2).request(second);
    check(env, woken_first.done_cycle < woken_second.done_cycle,
          "barrier waiters answered at cycles %llu and %llu, not in park order",
          hex(woken_first.done_cycle), hex(woken_second.done_cycle));

    // the next generation
    const int next = park(env, 4, line, SYNC_BARRIER_ARRIVE, offset, 3);
    store_word(env, 6, line, offset, GENERATION | 5);
    expect_sync(env, sync_now(env, 7, line, SYNC_BARRIER_ARRIVE, offset, 3), STATUS_ERROR, false,
                0, "BarrierArrive that finds the count at N or above");
    env.run(SETTLE);
    expect_parked(env, 4, next, "the waiter of the next generation");
    store_word(env, 6, line, offset, GENERATION | 1);
    const int late = park(env, 8, line, SYNC_BARRIER_ARRIVE, offset, 3);
    expect_sync(env, sync_now(env, 9, line, SYNC_BARRIER_ARRIVE, offset, 3), STATUS_OK, true,
                GENERATION | 2, "completion of the next generation");
    expect_done(env, 4, next, GENERATION, "the waiter parked on count 0 of generation 1");
    expect_done(env, 8, late, GENERATION | 1, "the waiter parked after the store");
    expect_word(env, line, offset, 0, "after two completions");
    expect_registers(env, "after the barrier rows");
    flush_atomic_lines(env);
}

// answer cases

void test_sync_table_full(Env& env) {
    Lines lines(1930);
    std::vector<uint64_t> words;
    const auto waiters = fill_table(env, lines, SYNC_WAITERS, words);
    expect_registers(env, "with the table full");

    const uint64_t lock = words.back();
    expect_sync(env, sync_now(env, 31, lock, SYNC_LOCK_ACQUIRE, 0), STATUS_OK, false, lock_of(31),
                "LockAcquire with the table full");
    const uint64_t barrier = lines.fresh();
    set_word(env, barrier, 16, 0);
    expect_sync(env, sync_now(env, 31, barrier, SYNC_BARRIER_ARRIVE, 16, 4), STATUS_OK, false, 0,
                "BarrierArrive with the table full");
    expect_sync(env, sync_now(env, 30, barrier, SYNC_BARRIER_ARRIVE, 16, 4), STATUS_OK, false, 1,
                "second BarrierArrive with the table full");
    expect_word(env, barrier, 16, 2, "after two arrivals that were not queued");

    // a release frees an entry once its handover has left
    expect_sync(env, sync_now(env, 31, words.front(), SYNC_LOCK_RELEASE, 0), STATUS_OK, true,
                lock_of(31), "LockRelease with the table full");
    expect_done(env, waiters.front().first, waiters.front().second, lock_of(31),
                "handover with the table full");
    env.run(SETTLE);
    const int again = park(env, 31, barrier, SYNC_BARRIER_ARRIVE, 16, 4);
    expect_registers(env, "after an entry was freed and taken again");
    reg_write(env, REG_SYNC_OCCUPANCY, 0);
    expect_registers(env, "after SYNC_OCCUPANCY was written");

    sync_cancel(env, true);
    for (size_t i = 1; i < waiters.size(); ++i)
        expect_sync(env, answer(env, waiters[i].first, waiters[i].second), STATUS_ERROR, false, 0,
                    "a waiter cancelled with every word");
    expect_sync(env, answer(env, 31, again), STATUS_ERROR, false, 0, "the barrier waiter");
    expect_registers(env, "after the cancel");
    for (uint64_t line : words) set_word(env, line, 0, 0);
    flush_atomic_lines(env);
}

void test_sync_cancel(Env& env) {
    Lines lines(1940);
    const uint64_t first = lines.fresh(), second = lines.fresh(), barrier = lines.fresh();
    for (uint64_t line : {first, second}) {
        set_word(env, line, 0, 0);
        expect_sync(env, sync_now(env, 10, line, SYNC_LOCK_ACQUIRE, 0), STATUS_OK, true, 0,
                    "LockAcquire of the holder");
    }
    set_word(env, barrier, 24, 0);
    const int a = park(env, 1, first, SYNC_LOCK_ACQUIRE, 0);
    const int b = park(env, 2, first, SYNC_LOCK_ACQUIRE, 0);
    const int c = park(env, 3, second, SYNC_LOCK_ACQUIRE, 0);
    const int d = park(env, 4, barrier, SYNC_BARRIER_ARRIVE, 24, 4);
    const int e = park(env, 5, barrier, SYNC_BARRIER_ARRIVE, 24, 4);

    sync_cancel(env, false, address(first, 0));
    expect_sync(env, answer(env, 1, a), STATUS_ERROR, false, 0, "first waiter of the word");
    expect_sync(env, answer(env, 2, b), STATUS_ERROR, false, 0, "second waiter of the word");
    env.run(SETTLE);
    expect_parked(env, 3, c, "a waiter of another lock");
    expect_parked(env, 4, d, "a barrier waiter");
    const int later = park(env, 6, first, SYNC_LOCK_ACQUIRE, 0);
    expect_registers(env, "after the cancel of one word");

    sync_cancel(env, true);
    for (auto [agent, handle] : {std::pair{3, c}, {4, d}, {5, e}, {6, later}})
        expect_sync(env, answer(env, agent, handle), STATUS_ERROR, false, 0,
                    "a waiter cancelled with every word");
    expect_sync(env, sync_now(env, 10, first, SYNC_LOCK_RELEASE, 0), STATUS_OK, true, lock_of(10),
                "LockRelease after the cancel");
    expect_sync(env, sync_now(env, 10, second, SYNC_LOCK_RELEASE, 0), STATUS_OK, true,
                lock_of(10), "LockRelease after the cancel of every word");
    expect_word(env, barrier, 24, 2, "the barrier count after its cancel");
    expect_registers(env, "after the cancel of every word");
    flush_atomic_lines(env);
}

// Reset drops the waiters, and the agents drop their requests with it. A request in the
// first cycle after reset meets an empty table.
void test_sync_reset(Env& env) {
    Lines lines(1950);
    const uint64_t line = lines.fresh();
    set_word(env, line, 0, 0);
    expect_sync(env, sync_now(env, 1, line, SYNC_LOCK_ACQUIRE, 0), STATUS_OK, true, 0,
                "LockAcquire before reset");
    park(env, 2, line, SYNC_LOCK_ACQUIRE, 0);
    park(env, 3, line, SYNC_LOCK_ACQUIRE, 0);

    env.reset_dut(8, false);
    const int first = sync_start(env, 4, line, SYNC_BARRIER_ARRIVE, 0, 1);
    const auto& request = answer(env, 4, first);
    check(env, request.last_rsp == RSP_AMO_RESULT, "the first request after reset ended with %s",
          rsp_op_name(request.last_rsp));
    set_word(env, line, 0, 0);
    expect_sync(env, sync_now(env, 5, line, SYNC_LOCK_ACQUIRE, 0), STATUS_OK, true, 0,
                "LockAcquire after reset");
    expect_sync(env, sync_now(env, 5, line, SYNC_LOCK_RELEASE, 0), STATUS_OK, true, lock_of(5),
                "LockRelease after reset, with no waiter left");
    env.run(500);
    expect_registers(env, "after reset");
    flush_atomic_lines(env);
}

void test_sync_registers(Env& env) {
    Lines lines(1960);
    const uint64_t line = lines.fresh();
    set_word(env, line, 0, 0);
    set_word(env, line, 8, 0);
    expect_sync(env, sync_now(env, 1, line, SYNC_LOCK_RELEASE, 0), STATUS_ERROR, false, 0,
                "a release error");
    expect_registers(env, "after one error");
    expect_sync(env, sync_now(env, 2, line, SYNC_BARRIER_ARRIVE, 8, 0), STATUS_ERROR, false, 0,
                "BarrierArrive with N zero");
    expect_registers(env, "after a second error, which replaces the first");
    reg_write(env, REG_SYNC_ERR_LOG, LOG_OVERFLOW);
    expect_registers(env, "after the overflow bit was cleared");
    reg_write(env, REG_SYNC_ERR_LOG, LOG_VALID);
    expect_registers(env, "after the log was cleared");

    expect_sync(env, sync_now(env, 1, line, SYNC_LOCK_ACQUIRE, 0), STATUS_OK, true, 0,
                "LockAcquire");
    const int a = park(env, 2, line, SYNC_LOCK_ACQUIRE, 0);
    const int b = park(env, 3, line, SYNC_LOCK_ACQUIRE, 0);
    const int c = park(env, 4, line, SYNC_BARRIER_ARRIVE, 8, 2);
    expect_registers(env, "with three waiters");
    sync_cancel(env, false, address(line, 0));
    answer(env, 2, a);
    answer(env, 3, b);
    expect_registers(env, "after two waiters were cancelled");
    reg_write(env, REG_SYNC_OCCUPANCY, 0xffffffffu);
    expect_registers(env, "after SYNC_OCCUPANCY was written");
    expect_sync(env, sync_now(env, 5, line, SYNC_BARRIER_ARRIVE, 8, 2), STATUS_OK, true, 1,
                "the completing arrival");
    expect_done(env, 4, c, 0, "the barrier waiter");
    for (int k = CNT_SYNC_PARK; k <= CNT_SYNC_POISON; ++k) reg_write(env, counter_offset(k), 0);
    expect_registers(env, "after the counters were cleared");
    expect_sync(env, sync_now(env, 1, line, SYNC_LOCK_RELEASE, 0), STATUS_OK, true, lock_of(1),
                "LockRelease");
    flush_atomic_lines(env);
}

// Malformed requests are answered with status error and touch neither the word nor the
// table, and they are not logged.
void test_sync_malformed_requests(Env& env) {
    Lines lines(1970);
    const uint64_t line = lines.fresh();
    set_word(env, line, 0, 0);
    expect_sync(env, sync_now(env, 1, line, SYNC_LOCK_ACQUIRE, 0), STATUS_OK, true, 0,
                "LockAcquire");
    const int waiter = park(env, 2, line, SYNC_LOCK_ACQUIRE, 0);

    std::vector<IssueOptions> bad;
    for (int op = 3; op <= 15; ++op) bad.push_back(sync_op(op, 0, 2));
    IssueOptions narrow = sync_op(SYNC_LOCK_RELEASE, 0);
    narrow.amo_size64 = false;
    bad.push_back(narrow);
    bad.push_back(sync_op(SYNC_LOCK_RELEASE, 4));
    bad.push_back(sync_op(SYNC_BARRIER_ARRIVE, 1, 1));
    IssueOptions posted = sync_op(SYNC_LOCK_RELEASE, 0);
    posted.posted = true;
    bad.push_back(posted);
    for (const IssueOptions& options : bad) {
        const auto& request = answer(env, 1, start(env, 1, REQ_SYNC, line, options));
        char what[80];
        std::snprintf(what, sizeof what, "a Sync request with amo_op %d, size64 %d, posted %d, "
                      "offset %d", options.amo_op, options.amo_size64, options.posted,
                      options.offset);
        expect_sync(env, request, STATUS_ERROR, false, 0, what);
    }
    env.run(SETTLE);
    expect_parked(env, 2, waiter, "the waiter after the malformed requests");
    expect_registers(env, "after the malformed requests");
    expect_sync(env, sync_now(env, 1, line, SYNC_LOCK_RELEASE, 0), STATUS_OK, true, lock_of(1),
                "LockRelease after the malformed requests");
    expect_done(env, 2, waiter, lock_of(1), "handover after the malformed requests");
    expect_sync(env, sync_now(env, 2, line, SYNC_LOCK_RELEASE, 0), STATUS_OK, true, lock_of(2),
                "the last LockRelease");
    flush_atomic_lines(env);
}

// design review cases

// SY-1: the head LockAcquire recalls dirty bytes of another word and parks, with the
// line cache full, and the next read must see those bytes.
void test_sy1_parked_head_dirty_line(Env& env) {
    Lines lines(1980);
    const uint64_t line = lines.fresh();
    set_word(env, line, 0, 0);
    expect_sync(env, sync_now(env, 1, line, SYNC_LOCK_ACQUIRE, 0), STATUS_OK, true, 0,
                "LockAcquire of the holder");
    own(env, 5, line, false, WAIT);
    std::vector<uint8_t> bytes = {0x11, 0x22, 0x33, 0x44, 0x55, 0x66, 0x77, 0x88};
    env.agent(5).store(line, 40, bytes);

    for (int i = 0; i < 16; ++i) {
        const uint64_t other = lines.fresh();
        const int handle = complete(env, 32, REQ_ATOMIC, other,
                                    amo(AMO_CODE_ADD, true, false, 0, 1), WAIT);
        expect_ok(env, env.agent(32).request(handle), "an atomic that fills the line cache");
    }
    const int waiter = park(env, 2, line, SYNC_LOCK_ACQUIRE, 0);
    const int read = complete(env, READER, REQ_READ_NOSNP, line, {}, WAIT);
    const LineData& data = env.agent(READER).request(read).received;
    bool same = true;
    for (int i = 0; i < 8; ++i) same = same && data.bytes[40 + i] == bytes[i];
    check(env, same, "the read after the parked LockAcquire lost the recalled bytes");
    expect_parked(env, 2, waiter, "the head LockAcquire");
    expect_sync(env, sync_now(env, 1, line, SYNC_LOCK_RELEASE, 0), STATUS_OK, true, lock_of(1),
                "LockRelease");
    expect_done(env, 2, waiter, lock_of(1), "handover to the head LockAcquire");
    expect_sync(env, sync_now(env, 2, line, SYNC_LOCK_RELEASE, 0), STATUS_OK, true, lock_of(2),
                "the last LockRelease");
    expect_registers(env, "after the parked head");
    flush_atomic_lines(env);
}

// SY-2: two parks on two words with one free entry, from requests issued together
void test_sy2_back_to_back_parks(Env& env) {
    Lines lines(1990);
    std::vector<uint64_t> words;
    fill_table(env, lines, SYNC_WAITERS - 1, words);
    const uint64_t x = lines.fresh(), y = lines.fresh();
    for (uint64_t line : {x, y}) {
        set_word(env, line, 0, 0);
        expect_sync(env, sync_now(env, 30, line, SYNC_LOCK_ACQUIRE, 0), STATUS_OK, true, 0,
                    "LockAcquire of the holder");
    }
    const int on_x = sync_start(env, 28, x, SYNC_LOCK_ACQUIRE, 0);
    const int on_y = sync_start(env, 29, y, SYNC_LOCK_ACQUIRE, 0);
    env.run(2 * SETTLE);
    const bool x_parked = !env.agent(28).done(on_x);
    const bool y_parked = !env.agent(29).done(on_y);
    check(env, x_parked != y_parked, "with one free entry, %d of two LockAcquires parked",
          x_parked + y_parked);
    if (!x_parked)
        expect_sync(env, env.agent(28).request(on_x), STATUS_OK, false, lock_of(30),
                    "the LockAcquire that found the table full");
    if (!y_parked)
        expect_sync(env, env.agent(29).request(on_y), STATUS_OK, false, lock_of(30),
                    "the LockAcquire that found the table full");
    expect_registers(env, "with the last entry taken");
    sync_cancel(env, true);
    env.run(SETTLE);
    for (uint64_t line : {x, y})
        expect_sync(env, sync_now(env, 30, line, SYNC_LOCK_RELEASE, 0), STATUS_OK, true,
                    lock_of(30), "LockRelease after the cancel");
    for (uint64_t line : words) set_word(env, line, 0, 0);
    expect_registers(env, "after the cancel");
    flush_atomic_lines(env);
}

// SY-2: a cancel of the word written 0 to 23 cycles after the holder's LockRelease, so
// it takes effect on either side of the handover. The head waiter is handed the lock or
// cancelled, and either is correct.
void test_sy2_cancel_around_handover(Env& env) {
    Lines lines(2000);
    int handed = 0, cancelled = 0;
    for (int delay = 0; delay < 24; ++delay) {
        const uint64_t line = lines.fresh();
        set_word(env, line, 0, 0);
        const int holder = 10;
        expect_sync(env, sync_now(env, holder, line, SYNC_LOCK_ACQUIRE, 0), STATUS_OK, true, 0,
                    "LockAcquire of the holder");
        const int head = park(env, 11, line, SYNC_LOCK_ACQUIRE, 0);
        const int next = park(env, 12, line, SYNC_LOCK_ACQUIRE, 0);
        reg_write(env, REG_SYNC_CANCEL_LO, static_cast<uint32_t>(address(line, 0)) & ~7u);
        reg_write(env, REG_SYNC_CANCEL_HI, static_cast<uint32_t>(address(line, 0) >> 32));
        const int release = sync_start(env, holder, line, SYNC_LOCK_RELEASE, 0);
        env.run(static_cast<uint64_t>(delay));
        reg_write(env, REG_SYNC_CANCEL, 1);
        env.model.sync_cancel(false, address(line, 0));
        expect_sync(env, answer(env, holder, release), STATUS_OK, true, lock_of(holder),
                    "LockRelease beside the cancel");
        expect_sync(env, answer(env, 12, next), STATUS_ERROR, false, 0, "the second waiter");
        const auto& first = answer(env, 11, head);
        if (first.status == STATUS_OK) {
            ++handed;
            expect_sync(env, first, STATUS_OK, true, lock_of(holder), "the head waiter");
            expect_sync(env, sync_now(env, 11, line, SYNC_LOCK_RELEASE, 0), STATUS_OK, true,
                        lock_of(11), "LockRelease of the head waiter");
        } else {
            ++cancelled;
            expect_sync(env, first, STATUS_ERROR, false, 0, "the head waiter");
        }
        expect_word(env, line, 0, 0, "after the handover and the cancel");
    }
    env.report.info("head waiter handed the lock %d times and cancelled %d times", handed,
                    cancelled);
    expect_registers(env, "after the cancels");
    flush_atomic_lines(env);
}

// SY-3: a LockRelease and a final BarrierArrive on a poisoned word answer every waiter
// of the word with status poisoned.
void test_sy3_poisoned_word(Env& env) {
    Lines lines(2010);
    const uint64_t lock = lines.fresh(), barrier = lines.fresh();
    set_word(env, lock, 0, 0);
    set_word(env, barrier, 40, 0);
    expect_sync(env, sync_now(env, 1, lock, SYNC_LOCK_ACQUIRE, 0), STATUS_OK, true, 0,
                "LockAcquire of the holder");
    const int a = park(env, 2, lock, SYNC_LOCK_ACQUIRE, 0);
    const int b = park(env, 3, lock, SYNC_LOCK_ACQUIRE, 0);
    const int c = park(env, 4, barrier, SYNC_BARRIER_ARRIVE, 40, 3);
    const int d = park(env, 6, barrier, SYNC_BARRIER_ARRIVE, 40, 3);

    // the owner writes the beat back poisoned, so memory holds it poisoned
    for (auto [line, beat] : {std::pair{lock, 0}, {barrier, 1}}) {
        own(env, 8, line, false, WAIT);
        env.agent(8).poison_copy(line, beat);
        complete(env, 8, REQ_WRITEBACK_FULL, line, {}, WAIT);
    }
    env.run(SETTLE);
    expect_parked(env, 2, a, "a lock waiter after the poison");

    expect_sync(env, sync_now(env, 1, lock, SYNC_LOCK_RELEASE, 0), STATUS_ERROR, false, 0,
                "LockRelease on a poisoned word");
    expect_sync(env, answer(env, 2, a), STATUS_POISON, false, 0, "first lock waiter");
    expect_sync(env, answer(env, 3, b), STATUS_POISON, false, 0, "second lock waiter");
    expect_sync(env, sync_now(env, 9, barrier, SYNC_BARRIER_ARRIVE, 40, 3), STATUS_ERROR, false,
                0, "the final BarrierArrive on a poisoned word");
    expect_sync(env, answer(env, 4, c), STATUS_POISON, false, 0, "first barrier waiter");
    expect_sync(env, answer(env, 6, d), STATUS_POISON, false, 0, "second barrier waiter");
    expect_registers(env, "after the poisoned words");
    flush_atomic_lines(env);
}

// SY-3: the same on words whose reserved bits a plain store has set
void test_sy3_malformed_word(Env& env) {
    Lines lines(2020);
    const uint64_t lock = lines.fresh(), barrier = lines.fresh();
    set_word(env, lock, 0, 0);
    set_word(env, barrier, 40, 0);
    expect_sync(env, sync_now(env, 1, lock, SYNC_LOCK_ACQUIRE, 0), STATUS_OK, true, 0,
                "LockAcquire of the holder");
    const int a = park(env, 2, lock, SYNC_LOCK_ACQUIRE, 0);
    const int b = park(env, 3, lock, SYNC_LOCK_ACQUIRE, 0);
    const int c = park(env, 4, barrier, SYNC_BARRIER_ARRIVE, 40, 3);
    const int d = park(env, 6, barrier, SYNC_BARRIER_ARRIVE, 40, 3);

    store_word(env, 8, lock, 0, 0x100 | lock_of(1));
    store_word(env, 8, barrier, 40, (1ull << 40) | 2);
    env.run(SETTLE);
    expect_parked(env, 2, a, "a lock waiter after the store");

    expect_sync(env, sync_now(env, 1, lock, SYNC_LOCK_RELEASE, 0), STATUS_ERROR, false, 0,
                "LockRelease on a malformed word");
    expect_sync(env, answer(env, 2, a), STATUS_POISON, false, 0, "first lock waiter");
    expect_sync(env, answer(env, 3, b), STATUS_POISON, false, 0, "second lock waiter");
    expect_sync(env, sync_now(env, 9, barrier, SYNC_BARRIER_ARRIVE, 40, 3), STATUS_ERROR, false,
                0, "the final BarrierArrive on a malformed word");
    expect_sync(env, answer(env, 4, c), STATUS_POISON, false, 0, "first barrier waiter");
    expect_sync(env, answer(env, 6, d), STATUS_POISON, false, 0, "second barrier waiter");
    expect_word(env, lock, 0, 0x100 | lock_of(1), "the malformed lock word");
    expect_registers(env, "after the malformed words");
    flush_atomic_lines(env);
}

// SY-4: the holder of a lock with waiters is quarantined
void test_sy4_holder_quarantined(Env& env) {
    ras_setup(env);
    Lines lines(2030);
    const uint64_t line = lines.fresh();
    const int holder = 12;
    set_word(env, line, 0, 0);
    expect_sync(env, sync_now(env, holder, line, SYNC_LOCK_ACQUIRE, 0), STATUS_OK, true, 0,
                "LockAcquire of the holder");
    const int a = park(env, 13, line, SYNC_LOCK_ACQUIRE, 0);
    const int b = park(env, 14, line, SYNC_LOCK_ACQUIRE, 0);
    quarantine(env, lines, holder);
    expect_sync(env, answer(env, 13, a), STATUS_POISON, false, 0, "first waiter of the holder");
    expect_sync(env, answer(env, 14, b), STATUS_POISON, false, 0, "second waiter of the holder");
    expect_sync(env, sync_now(env, 15, line, SYNC_LOCK_ACQUIRE, 0), STATUS_POISON, false, 0,
                "LockAcquire of a lock held by a quarantined agent");

    const auto& refused = answer(env, holder, sync_start(env, holder, line, SYNC_LOCK_RELEASE, 0));
    check(env, refused.last_rsp == RSP_COMP && refused.status == STATUS_ERROR,
          "a Sync request of the quarantined agent ended with %s status %d",
          rsp_op_name(refused.last_rsp), refused.status);
    expect_sync(env, sync_now(env, 16, line, SYNC_LOCK_RELEASE, 0), STATUS_OK, true,
                lock_of(holder), "LockRelease from another agent");
    expect_sync(env, sync_now(env, 15, line, SYNC_LOCK_ACQUIRE, 0), STATUS_OK, true, 0,
                "LockAcquire after the release");
    expect_sync(env, sync_now(env, 15, line, SYNC_LOCK_RELEASE, 0), STATUS_OK, true, lock_of(15),
                "LockRelease");
    expect_registers(env, "after the holder's quarantine");
    release_agent(env, holder);
    flush_atomic_lines(env);
}

// SY-4: the new holder, handed the lock by a release, is quarantined while another
// waiter is left on the lock
void test_sy4_new_holder_quarantined(Env& env) {
    ras_setup(env);
    Lines lines(2040);
    const uint64_t line = lines.fresh();
    set_word(env, line, 0, 0);
    expect_sync(env, sync_now(env, 12, line, SYNC_LOCK_ACQUIRE, 0), STATUS_OK, true, 0,
                "LockAcquire of the holder");
    const int handed = park(env, 13, line, SYNC_LOCK_ACQUIRE, 0);
    const int left = park(env, 14, line, SYNC_LOCK_ACQUIRE, 0);
    expect_sync(env, sync_now(env, 12, line, SYNC_LOCK_RELEASE, 0), STATUS_OK, true, lock_of(12),
                "LockRelease of the holder");
    expect_done(env, 13, handed, lock_of(12), "handover to the new holder");
    quarantine(env, lines, 13);
    expect_sync(env, answer(env, 14, left), STATUS_POISON, false, 0,
                "the waiter left on the new holder's lock");
    expect_sync(env, sync_now(env, 15, line, SYNC_LOCK_ACQUIRE, 0), STATUS_POISON, false, 0,
                "LockAcquire of the new holder's lock");
    expect_sync(env, sync_now(env, 16, line, SYNC_LOCK_RELEASE, 0), STATUS_OK, true, lock_of(13),
                "LockRelease from another agent");
    expect_word(env, line, 0, 0, "after the release");
    expect_registers(env, "after the new holder's quarantine");
    release_agent(env, 13);
    flush_atomic_lines(env);
}

// SY-4: a LockAcquire chained behind a read that holds its line is quarantined on its
// way, and is answered with an error when it executes
void test_sy4_chained_requester(Env& env) {
    ras_setup(env);
    Lines lines(2050);
    const uint64_t line = lines.fresh();
    const int holder = 12, chained = 13, reader = 20;
    set_word(env, line, 0, 0);
    expect_sync(env, sync_now(env, holder, line, SYNC_LOCK_ACQUIRE, 0), STATUS_OK, true, 0,
                "LockAcquire of the holder");

    Agent& held = env.agent(reader);
    held.ack_delay_min = held.ack_delay_max = 1000000;
    const int read = start(env, reader, REQ_READ_SHARED, line);
    env.run_until([&] { return held.request(read).got_data; }, WAIT, "a read that keeps its CompAck");
    held.ack_delay_min = 0;
    held.ack_delay_max = 2;
    const int waiting = sync_start(env, chained, line, SYNC_LOCK_ACQUIRE, 0);
    env.run(SETTLE);
    check(env, env.agent(chained).accepted(waiting), "the chained LockAcquire was not accepted");
    quarantine(env, lines, chained);
    for (auto& out : held.srsp_out)
        if (out.handle == read) out.ready_at = env.now;
    expect_sync(env, answer(env, chained, waiting), STATUS_ERROR, false, 0,
                "the LockAcquire of an agent quarantined on its way");
    expect_sync(env, sync_now(env, holder, line, SYNC_LOCK_RELEASE, 0), STATUS_OK, true,
                lock_of(holder), "LockRelease of the holder");
    expect_registers(env, "after the chained request");
    release_agent(env, chained);
    flush_atomic_lines(env);
}

}  // namespace

void add_sync_tests(std::vector<TestCase>& list) {
    const std::vector<TestCase> tests = {
        {"sync_lock_rows", 1, 60000, test_sync_lock_rows},
        {"sync_store_frees_lock", 1, 60000, test_sync_store_frees_lock},
        {"sync_barrier_rows", 1, 60000, test_sync_barrier_rows},
        {"sync_table_full", 1, 150000, test_sync_table_full},
        {"sync_cancel_words", 1, 60000, test_sync_cancel},
        {"sync_reset_waiters", 1, 60000, test_sync_reset},
        {"sync_registers", 1, 60000, test_sync_registers},
        {"sync_malformed_requests", 1, 60000, test_sync_malformed_requests},
        {"sy1_parked_head_dirty_line", 1, 80000, test_sy1_parked_head_dirty_line},
        {"sy2_back_to_back_parks", 1, 150000, test_sy2_back_to_back_parks},
        {"sy2_cancel_around_handover", 1, 150000, test_sy2_cancel_around_handover},
        {"sy3_poisoned_word", 1, 60000, test_sy3_poisoned_word},
        {"sy3_malformed_word", 1, 60000, test_sy3_malformed_word},
        {"sy4_holder_quarantined", 1, 80000, test_sy4_holder_quarantined},
        {"sy4_new_holder_quarantined", 1, 80000, test_sy4_new_holder_quarantined},
        {"sy4_chained_requester", 1, 80000, test_sy4_chained_requester},
    };
    list.insert(list.end(), tests.begin(), tests.end());
}

}  // namespace lhn
