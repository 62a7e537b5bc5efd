// Victim engine and broadcast-set tests
#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>

#include "env.h"
#include "flip_plan.h"
#include "test_steps.h"
#include "tests.h"

namespace lhn {

namespace {

using steps::after;
using steps::amo;
using steps::check;
using steps::complete;
using steps::expect_reg;
using steps::expect_state;
using steps::expect_status;
using steps::hex;
using steps::line_in_set;
using steps::release_agent;
using steps::own;
using steps::reg_read;
using steps::reg_write;
using steps::start;
using steps::wait_done;

constexpr uint64_t WAIT = 8000;  // cycles a request may take in these tests

constexpr int HOLD = 1000000;  // answer delay that only a release ends
constexpr int BCAST_SET0 = 0x0a0;
constexpr int BCAST_MODE = 0x0c4;
constexpr uint32_t BCAST_MODE_ON = 1u << 0;
constexpr uint32_t BCAST_VALID = 1u << 31;

// Answers to snoops of a line wait until released, so the snooping tracker or victim
// entry stays busy.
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

int victim_snoops(const Agent& agent, uint64_t line) {
    int count = 0;
    for (const Snp& snp : agent.snoops_seen)
        if (snp.line == line && snp.owner >= TRACKERS) ++count;
    return count;
}

std::vector<uint64_t> set_lines(int set, int first, int count) {
    std::vector<uint64_t> lines;
    for (int k = first; k < first + count; ++k) lines.push_back(line_in_set(set, k));
    return lines;
}

// Line k of the set is owned by agent k, dirty when asked.
void fill_owned(Env& env, const std::vector<uint64_t>& lines, bool dirty) {
    for (size_t k = 0; k < lines.size(); ++k)
        own(env, static_cast<int>(k % 16), lines[k], dirty, WAIT);
}

// A forward to a held owner keeps the line's tracker, and so its way, busy. Owners are
// agents 0 to 15 as fill_owned left them, and requesters start at agent 16.
void make_busy(Env& env, const std::vector<uint64_t>& lines, const std::vector<size_t>& which) {
    std::vector<std::pair<int, int>> reads;
    int requester = 16;
    for (size_t k : which) {
        hold(env, lines[k]);
        env.agent(static_cast<int>(k % 16)).forward_delay_for_line[lines[k]] = 0;
        reads.push_back({requester, start(env, requester, REQ_READ_SHARED, lines[k])});
        ++requester;
    }
    for (auto [agent, handle] : reads)
        env.run_until([&] { return env.agent(agent).request(handle).got_data; }, 4000,
                      "a forward served while its owner's answer is held");
}

void release_all(Env& env, const std::vector<uint64_t>& lines) {
    for (uint64_t line : lines) release(env, line);
}

// The victim buffer is filled by one miss in each of eight full sets whose every line is
// owned by a held agent.
std::vector<uint64_t> fill_victim_buffer(Env& env, int first_set) {
    std::vector<uint64_t> held;
    for (int s = 0; s < VICTIMS; ++s) {
        const auto lines = set_lines(first_set + 7 * s, 0, WAYS);
        fill_owned(env, lines, s % 2 == 0);
        for (uint64_t line : lines) {
            hold(env, line);
            held.push_back(line);
        }
    }
    const int before = env.model.victims;
    std::vector<std::pair<int, int>> misses;
    for (int s = 0; s < VICTIMS; ++s)
        misses.push_back({20 + s, start(env, 20 + s, REQ_READ_SHARED,
                                        line_in_set(first_set + 7 * s, WAYS + 1))});
    for (auto [agent, handle] : misses) wait_done(env, agent, handle, WAIT);
    env.run_until([&] { return env.model.victims - before >= VICTIMS; }, 4000,
                  "eight victim entries to start");
    return held;
}

// directory rows for planted errors

void plan_flips(Env& env, int set, const std::vector<int>& entries) {
    FlipPlan plan;
    plan.ram = DIR_RAM_FIRST + set % DIR_BANKS;
    plan.addr = set / DIR_BANKS;
    plan.entries = entries;
    flip_plans.clock = &env.now;
    flip_plans.plans.push_back(plan);
    env.model.mark_broadcast_set(set);
    env.check_irq = false;
}

// The read that carries the planted bits is made by a ReadNoSnp of a line of the set
// that has no entry, which also makes none.
void trigger_flips(Env& env, int set, int agent, int index) {
    const size_t done_before = flip_plans.finished.size();
    complete(env, agent, REQ_READ_NOSNP, line_in_set(set, index), {}, WAIT);
    auto started = [&] {
        return flip_plans.finished.size() > done_before ||
               (!flip_plans.plans.empty() && flip_plans.plans.front().next > 0);
    };
    env.run_until(started, 2000, "the planted directory flips to be read");
    env.run(8);
    if (flip_plans.finished.size() == done_before) {
        env.report.error("the RAM model applied one planned flip per read, so the bits meant "
                         "for one read of set %d were not all flipped", set);
        throw TestAbort("flips");
    }
    const FlipPlan& plan = flip_plans.finished.back();
    const int entry_bits = (plan.width - DIR_PLRU_BITS) / WAYS;
    check(env, entry_bits * WAYS + DIR_PLRU_BITS == plan.width,
          "directory row of %d bits is not 16 entries and a %d-bit pLRU field", plan.width,
          DIR_PLRU_BITS);
    check(env, plan.one_read(), "the RAM model applied one planned flip per read, so the %zu "
          "bits meant for one read of set %d were spread over several reads",
          plan.bits.size(), set);
    env.report.info("set %d: %zu bits flipped in one read of %d bits", set, plan.bits.size(),
                    plan.width);
}

std::vector<int> all_entries() {
    std::vector<int> entries;
    for (int way = 0; way < WAYS; ++way) entries.push_back(way);
    return entries;
}

// DR-03 and the pipeline model's victim carry: a request for V follows the miss that
// evicts V by one to four cycles. Every other way of the set is busy, so V is the
// only victim the miss can take.
void victim_behind(Env& env, int first_set, bool shared_victim, const std::vector<int>& ops) {
    env.random_arbitration = false;
    for (int round = 0; round < 8; ++round) {
        const int set = first_set + 11 * round;
        const int delay = 1 + round % 4;
        const auto lines = set_lines(set, 0, WAYS);
        const size_t v = static_cast<size_t>(round * 5 % WAYS);
        fill_owned(env, lines, true);
        const uint64_t victim = lines[v];
        const int owner = static_cast<int>(v % 16);
        if (shared_victim) {
            complete(env, 30, REQ_READ_SHARED, victim, {}, WAIT);
            complete(env, 31, REQ_READ_SHARED, victim, {}, WAIT);
        }
        std::vector<size_t> others;
        for (size_t k = 0; k < lines.size(); ++k)
            if (k != v) others.push_back(k);
        make_busy(env, lines, others);

        const int op = ops[round % ops.size()];
        const int requester = op == REQ_READ_NOSNP || op == REQ_WRITE_NOSNP ? 32
                              : op == REQ_CLEAN_UNIQUE && shared_victim ? 30
                                                                        : (owner + 1) % 16;
        IssueOptions behind = after(env, delay);
        if (op == REQ_WRITE_NOSNP) {
            behind.given_data = true;
            for (auto& byte : behind.data.bytes) byte = static_cast<uint8_t>(env.rng.next());
            behind.mask = {0x00ff00ffu, 0xf000000fu};
        }
        const int miss = start(env, 31, REQ_READ_UNIQUE, line_in_set(set, WAYS + round));
        const int request = start(env, requester, op, victim, behind);
        wait_done(env, 31, miss, WAIT);
        wait_done(env, requester, request, WAIT);
        const uint64_t gap = env.agent(requester).request(request).accept_cycle -
                             env.agent(31).request(miss).accept_cycle;
        env.report.info("round %d: %s of V accepted %llu cycles after the miss", round,
                        req_op_name(op), static_cast<unsigned long long>(gap));
        check(env, gap >= 1 && gap <= 4, "stimulus: the request for V came %llu cycles behind "
              "the miss, not one to four", static_cast<unsigned long long>(gap));

        int snooped = 0;
        for (int agent = 0; agent < COHERENT_AGENTS; ++agent)
            snooped += victim_snoops(env.agent(agent), victim);
        check(env, snooped >= 1, "round %d: V was never snooped by a victim entry", round);
        check(env, victim_snoops(env.agent(owner), victim) <= 1,
              "round %d: V's owner was snooped %d times by victim entries", round,
              victim_snoops(env.agent(owner), victim));
        release_all(env, lines);
        env.quiesce();
        complete(env, 33, REQ_READ_NOSNP, victim, {}, WAIT);
    }
}

void test_dr03_evict_with_request_behind(Env& env) {
    victim_behind(env, 40, false,
                  {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_NOSNP, REQ_WRITE_NOSNP});
}

void test_model_victim_behind_eviction(Env& env) {
    victim_behind(env, 45, true, {REQ_CLEAN_UNIQUE, REQ_READ_SHARED});
}

// Three lookups of one set in consecutive cycles: a miss that evicts V or B, then B, then
// V. Whichever was evicted, its own lookup must find it in the victim buffer.
void test_model_victim_bypass_chain(Env& env) {
    env.random_arbitration = false;
    for (int round = 0; round < 6; ++round) {
        const int set = 400 + 13 * round;
        const auto lines = set_lines(set, 0, WAYS);
        fill_owned(env, lines, true);
        std::vector<size_t> others;
        for (size_t k = 2; k < lines.size(); ++k) others.push_back(k);
        make_busy(env, lines, others);

        const int miss = start(env, 2, REQ_READ_SHARED, line_in_set(set, WAYS + round));
        const int second = start(env, 30, REQ_READ_SHARED, lines[1], after(env, 1));
        const int third = start(env, 31, round % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED,
                                lines[0], after(env, 2));
        wait_done(env, 2, miss, WAIT);
        wait_done(env, 30, second, WAIT);
        wait_done(env, 31, third, WAIT);
        const int evicted = victim_snoops(env.agent(0), lines[0]) +
                            victim_snoops(env.agent(1), lines[1]);
        // when B goes first, its second lookup misses and may evict V as well
        check(env, evicted >= 1, "round %d: neither V nor B was evicted", round);
        release_all(env, lines);
        env.quiesce();
    }
}

// A victim whose owner holds the line dirty with one beat poisoned writes it with WUSER
// set on that beat, and a later read gets the poison on that beat only.
void test_victim_keeps_poison(Env& env) {
    for (int round = 0; round < 4; ++round) {
        const int set = 1100 + 9 * round;
        const auto lines = set_lines(set, 0, WAYS);
        fill_owned(env, lines, round % 2 == 0);
        const uint64_t victim = lines[5];
        const int beat = round % 2;
        env.agent(5).poison_copy(victim, beat);
        std::vector<size_t> others;
        for (size_t k = 0; k < lines.size(); ++k)
            if (k != 5) others.push_back(k);
        make_busy(env, lines, others);

        complete(env, 31, REQ_READ_UNIQUE, line_in_set(set, WAYS + round), {}, WAIT);
        env.run_until([&] { return victim_snoops(env.agent(5), victim) > 0; }, 2000,
                      "the victim's recall");
        release_all(env, lines);
        env.quiesce();
        const int read = complete(env, 33, REQ_READ_NOSNP, victim, {}, WAIT);
        const LineData& data = env.agent(33).request(read).received;
        check(env, data.poison[beat] && !data.poison[1 - beat], "round %d: read after the "
              "victim has poison %d/%d, expected beat %d only", round, data.poison[0],
              data.poison[1], beat);
    }
}

// DR-06: misses that need a victim while the buffer is full replay and take the entries
// as they free, the oldest replay first.
void test_dr06_victim_buffer_full(Env& env) {
    // The recalls are held for several thousand cycles to keep every victim entry busy.
    // Timeouts are disabled so that the holding agents are not resent to or quarantined.
    const size_t writes = env.apb.log.size();
    env.apb_write(REG_SNOOP_TIMEOUT, 0);
    env.run_until([&] { return env.apb.log.size() > writes; }, 64, "the SNOOP_TIMEOUT write");
    env.regs.write(REG_SNOOP_TIMEOUT, 0);

    const auto first = set_lines(600, 0, WAYS);
    const auto second = set_lines(601, 0, WAYS);
    for (size_t k = 0; k < WAYS; ++k) {
        own(env, static_cast<int>(16 + k), first[k], k % 3 == 0, WAIT);
        own(env, static_cast<int>(16 + k), second[k], k % 3 == 1, WAIT);
    }
    // the older miss's own victim must stay busy too, or its entry frees at once
    for (uint64_t line : first) hold(env, line);
    const auto held = fill_victim_buffer(env, 700);

    const int older = start(env, 1, REQ_READ_UNIQUE, line_in_set(600, WAYS + 2));
    env.run(100);
    const int younger = start(env, 2, REQ_READ_SHARED, line_in_set(601, WAYS + 2));
    env.run(400);
    check(env, !env.agent(1).done(older) && !env.agent(2).done(younger),
          "a miss completed while every victim entry was busy");

    // one entry frees: it is held for the older replay
    release_all(env, set_lines(700, 0, WAYS));
    wait_done(env, 1, older, WAIT);
    env.run(300);
    check(env, !env.agent(2).done(younger), "the younger replay completed with one victim "
          "entry freed, which was held for the older one");
    release_all(env, set_lines(707, 0, WAYS));
    wait_done(env, 2, younger, WAIT);
    release_all(env, first);
    release_all(env, held);
    env.quiesce();
}

void test_model_full_victim_replay(Env& env) {
    const auto lines = set_lines(620, 0, WAYS);
    for (size_t k = 0; k < WAYS; ++k)
        own(env, static_cast<int>(16 + k), lines[k], k % 2 == 0, WAIT);
    const auto held = fill_victim_buffer(env, 720);
    const int miss = start(env, 3, REQ_READ_SHARED, line_in_set(620, WAYS + 1));
    env.run(300);
    check(env, !env.agent(3).done(miss), "the miss completed while every victim entry was busy");
    const uint64_t freed = env.now;
    release_all(env, set_lines(720, 0, WAYS));
    wait_done(env, 3, miss, WAIT);
    env.report.info("the replayed miss completed %llu cycles after one victim entry was "
                    "released", static_cast<unsigned long long>(env.now - freed));
    release_all(env, held);
    env.quiesce();
}

// Busy-way replay whose trackers retire while it is still in the pipeline.
void test_model_replay_free_in_flight(Env& env) {
    for (int round = 0; round < 10; ++round) {
        const int set = 800 + 9 * round;
        const auto lines = set_lines(set, 0, WAYS);
        fill_owned(env, lines, round % 2 == 0);
        std::vector<size_t> every;
        for (size_t k = 0; k < lines.size(); ++k) every.push_back(k);
        make_busy(env, lines, every);
        const int miss = start(env, 0, REQ_READ_SHARED, line_in_set(set, WAYS + round));
        env.run_until([&] { return env.agent(0).accepted(miss); }, 2000, "the miss accepted");
        env.run(static_cast<uint64_t>(round));
        release_all(env, lines);
        wait_done(env, 0, miss, WAIT);
        env.quiesce();
    }
}

// The entry freed for the oldest full-buffer replay is not needed by it, because an Evict
// left an invalid way in its set, so it must go to the younger replay.
void test_model_reservation_released(Env& env) {
    const auto first = set_lines(640, 0, WAYS);
    const auto second = set_lines(641, 0, WAYS);
    for (size_t k = 0; k < WAYS; ++k) {
        own(env, static_cast<int>(16 + k), first[k], false, WAIT);
        own(env, static_cast<int>(16 + k), second[k], true, WAIT);
    }
    const auto held = fill_victim_buffer(env, 740);
    const int older = start(env, 1, REQ_READ_SHARED, line_in_set(640, WAYS + 3));
    env.run(60);
    const int younger = start(env, 2, REQ_READ_SHARED, line_in_set(641, WAYS + 3));
    env.run(200);
    complete(env, 16, REQ_EVICT, first[0], {}, WAIT);
    env.run(100);
    release_all(env, set_lines(740, 0, WAYS));
    wait_done(env, 1, older, WAIT);
    wait_done(env, 2, younger, WAIT);
    release_all(env, held);
    env.quiesce();
}

// The owner writes V back while a miss in V's set evicts it, with the writeback
// accepted from two cycles before the miss to five after.
void test_victim_dirty_owner_writeback_in_flight(Env& env) {
    env.random_arbitration = false;
    int met = 0;
    const int offsets[] = {-2, -1, 0, 1, 2, 3, 4, 5};
    for (int round = 0; round < 16; ++round) {
        const int set = 1000 + 7 * round;
        const int offset = offsets[round % 8];
        const auto lines = set_lines(set, 0, WAYS);
        fill_owned(env, lines, true);
        const uint64_t victim = lines[0];
        if (round >= 8) env.agent(0).store(victim, 40, {0x5a});
        std::vector<size_t> others;
        for (size_t k = 1; k < lines.size(); ++k) others.push_back(k);
        make_busy(env, lines, others);

        const int op = round >= 8 ? REQ_WRITEBACK_PARTIAL : REQ_WRITEBACK_FULL;
        int writeback = -1, miss = -1;
        if (offset < 0) {
            writeback = start(env, 0, op, victim);
            miss = start(env, 31, REQ_READ_SHARED, line_in_set(set, WAYS + 1),
                         after(env, static_cast<uint64_t>(-offset)));
        } else {
            miss = start(env, 31, REQ_READ_SHARED, line_in_set(set, WAYS + 1));
            writeback = start(env, 0, op, victim, after(env, static_cast<uint64_t>(offset)));
        }
        env.run(300);
        release_all(env, lines);
        wait_done(env, 0, writeback, WAIT);
        wait_done(env, 31, miss, WAIT);
        if (victim_snoops(env.agent(0), victim) > 0 &&
            env.agent(0).request(writeback).last_rsp == RSP_COMP)
            ++met;
        env.quiesce();
        complete(env, 33, REQ_READ_NOSNP, victim, {}, WAIT);
    }
    env.report.info("%d of 16 writebacks met the victim's recall", met);
    check(env, met > 0, "no writeback met the victim's recall, so the case was not reached");
}

// A stream of misses to one set while the victim buffer is full.
void test_victim_buffer_full_same_set_stream(Env& env) {
    const int set = 660;
    const auto lines = set_lines(set, 0, WAYS);
    for (size_t k = 0; k < WAYS; ++k)
        own(env, static_cast<int>(16 + k), lines[k], k % 2 == 1, WAIT);
    const auto held = fill_victim_buffer(env, 760);

    std::vector<std::pair<int, int>> stream;
    for (int k = 0; k < 24; ++k) {
        const int agent = k % 12;
        const int op = k % 3 == 0 ? REQ_READ_UNIQUE : REQ_READ_SHARED;
        stream.push_back({agent, start(env, agent, op, line_in_set(set, WAYS + k),
                                       after(env, static_cast<uint64_t>(2 * k)))});
    }
    env.run(400);
    release_all(env, held);
    for (auto [agent, handle] : stream) wait_done(env, agent, handle, 20000);
    for (int k = 0; k < WAYS + 24; ++k)
        complete(env, 34, REQ_READ_NOSNP, line_in_set(set, k), {}, WAIT);
    env.quiesce();
}

// A directory eviction meets an atomic that waits on the evicted line.
void test_victim_evicts_waiting_atomic(Env& env) {
    env.random_arbitration = false;
    for (int round = 0; round < 4; ++round) {
        const int set = 1200 + 5 * round;
        const auto lines = set_lines(set, 0, WAYS);
        fill_owned(env, lines, true);
        const uint64_t victim = lines[3];
        std::vector<size_t> others;
        for (size_t k = 0; k < lines.size(); ++k)
            if (k != 3) others.push_back(k);
        make_busy(env, lines, others);

        IssueOptions atomic = after(env, 1 + round % 4);
        atomic.amo_op = AMO_ADD;
        atomic.operand = 1;
        atomic.offset = 8;
        const int miss = start(env, 31, REQ_READ_SHARED, line_in_set(set, WAYS + 1));
        const int handle = start(env, 32, REQ_ATOMIC, victim, atomic);
        wait_done(env, 31, miss, WAIT);
        wait_done(env, 32, handle, WAIT);
        const auto& request = env.agent(32).request(handle);
        check(env, request.status == STATUS_OK, "round %d: atomic on the evicted line "
              "completed with status %d", round, request.status);
        check(env, request.last_rsp == RSP_AMO_RESULT, "round %d: atomic completed with %s, "
              "not AtomicResult", round, rsp_op_name(request.last_rsp));
        release_all(env, lines);
        env.quiesce();

        // read the line back so that it leaves the line cache before memory is compared
        complete(env, 33, REQ_READ_NOSNP, victim, {}, WAIT);
        env.quiesce();
        check(env, !env.model.line_cached(victim), "round %d: line 0x%llx still in the line "
              "cache after a read", round, static_cast<unsigned long long>(victim));
    }
}

// an atomic that reads its line twice

constexpr int AXI_SLVERR = 2;
constexpr int AXI_DECERR = 3;
constexpr int VICTIM_ANSWER = 200;  // cycles the owner takes to answer the victim's recall
constexpr int SLOW_READ = 700;      // memory latency of a first read that outlasts the victim

// The memory reads of one line as the memory model takes them. The read numbered
// `failing` (1 for the first) gets the forced error response, armed when its address is
// taken, and with `slow_first` only the line's first read gets the long latency.
class LineReads {
public:
    struct Read {
        uint64_t serial = 0;
        uint64_t issue = 0;
        uint64_t done = 0;
        bool error = false;
    };

    LineReads(Env& env, uint64_t line, int failing, int resp, bool slow_first)
        : env_(env),
          line_(line),
          previous_read_(env.ddr.on_read),
          previous_done_(env.ddr.on_read_done),
          previous_error_(env.ddr.on_read_error),
          latency_(env.ddr.config.latency) {
        if (slow_first) env_.ddr.config.latency = SLOW_READ;
        env_.ddr.on_read = [this, failing, resp](uint64_t read_line) {
            if (read_line == line_) {
                reads.push_back({env_.ddr.newest_read(), env_.now});
                if (static_cast<int>(reads.size()) == failing)
                    env_.ddr.force_read_error(line_, resp, 3);
                env_.ddr.config.latency = latency_;
            }
            if (previous_read_) previous_read_(read_line);
        };
        env_.ddr.on_read_done = [this](uint64_t read_line) {
            if (Read* read = current(read_line)) read->done = env_.now;
            if (previous_done_) previous_done_(read_line);
        };
        env_.ddr.on_read_error = [this](uint64_t read_line, int beats, int response) {
            if (Read* read = current(read_line)) read->error = true;
            if (previous_error_) previous_error_(read_line, beats, response);
        };
    }
    ~LineReads() {
        env_.ddr.on_read = previous_read_;
        env_.ddr.on_read_done = previous_done_;
        env_.ddr.on_read_error = previous_error_;
        env_.ddr.config.latency = latency_;
    }

    std::vector<Read> reads;

private:
    Read* current(uint64_t read_line) {
        if (read_line != line_) return nullptr;
        for (Read& read : reads)
            if (read.serial == env_.ddr.current_read()) return &read;
        return nullptr;
    }

    Env& env_;
    uint64_t line_;
    std::function<void(uint64_t)> previous_read_;
    std::function<void(uint64_t)> previous_done_;
    std::function<void(uint64_t, int, int)> previous_error_;
    int latency_;
};

uint64_t word_at(const LineData& data, int offset) {
    uint64_t value = 0;
    for (int i = 7; i >= 0; --i) value = (value << 8) | data.bytes[offset + i];
    return value;
}

// A head atomic on a line that a miss evicts at the same time reads memory before its
// lookup finds the line in the victim buffer. Once the victim entry has written the
// owner's dirty line back, the atomic looks up again and reads the line a second time,
// and only that read counts. Read `failing` of the two returns an error. When the first
// one fails the atomic succeeds and installs the line, and when the second one fails it
// completes with status error and the line is written back poisoned in both beats. With
// `slow_first` the first read outlasts the victim entry, so the second read has to wait
// for it.
void victim_replay_read_error(Env& env, int failing, bool slow_first) {
    env.random_arbitration = false;
    env.check_irq = false;
    const int offset = 8;
    for (int round = 0; round < 2; ++round) {
        const int resp = round == 0 ? AXI_SLVERR : AXI_DECERR;
        const int set = 1300 + 20 * (2 * failing + (slow_first ? 1 : 0)) + 5 * round;
        const auto lines = set_lines(set, 0, WAYS);
        fill_owned(env, lines, true);
        const uint64_t victim = lines[3];
        std::vector<size_t> others;
        for (size_t k = 0; k < lines.size(); ++k)
            if (k != 3) others.push_back(k);
        make_busy(env, lines, others);
        env.agent(3).snoop_delay_for_line[victim] = VICTIM_ANSWER;
        const LineData before = env.golden.get(victim);
        const int recalls = victim_snoops(env.agent(3), victim);
        char what[120];
        std::snprintf(what, sizeof what, "round %d (read %d of 2 answered %s%s)", round, failing,
                      resp == AXI_SLVERR ? "SLVERR" : "DECERR",
                      slow_first ? ", the first one slow" : "");

        int handle = -1;
        std::vector<LineReads::Read> reads;
        {
            LineReads watch(env, victim, failing, resp, slow_first);
            const int miss = start(env, 31, REQ_READ_SHARED, line_in_set(set, WAYS + 1));
            IssueOptions options = amo(AMO_ADD, true, false, offset, 0x1111);
            options.not_before = env.now + 2;
            handle = start(env, 32, REQ_ATOMIC, victim, options);
            wait_done(env, 31, miss, WAIT);
            wait_done(env, 32, handle, WAIT);
            reads = watch.reads;
        }
        env.agent(3).snoop_delay_for_line.erase(victim);
        const auto& request = env.agent(32).request(handle);
        check(env, victim_snoops(env.agent(3), victim) > recalls,
              "%s: the miss did not evict the atomic's line", what);
        check(env, reads.size() == 2, "%s: %zu memory reads of the line, expected two, so the "
              "atomic's lookup did not meet the victim entry", what, reads.size());
        if (reads.size() == 2) {
            env.report.info("%s: first read issued at %llu and ended at %llu, second issued at "
                            "%llu and ended at %llu", what, hex(reads[0].issue),
                            hex(reads[0].done), hex(reads[1].issue), hex(reads[1].done));
            check(env, reads[0].done && reads[1].issue > reads[0].done, "%s: the second read "
                  "left at cycle %llu, the first one issued at %llu ended at %llu", what,
                  hex(reads[1].issue), hex(reads[0].issue), hex(reads[0].done));
            check(env, reads[failing - 1].error && !reads[2 - failing].error, "%s: the errors "
                  "went to the reads as %d/%d", what, reads[0].error, reads[1].error);
        }

        // the second read decides
        const bool second_failed = reads.size() == 2 && reads[1].error;
        if (second_failed) {
            expect_status(env, request, STATUS_ERROR, what);
        } else {
            expect_status(env, request, STATUS_OK, what);
            check(env, request.result == word_at(before, offset), "%s: the atomic returned "
                  "0x%llx, the word held 0x%llx", what, hex(request.result),
                  hex(word_at(before, offset)));
        }
        check(env, env.model.line_cached(victim) == !second_failed, "%s: the line is %s the "
              "line cache", what, env.model.line_cached(victim) ? "in" : "not in");

        release_all(env, lines);
        env.quiesce();
        const int read = complete(env, 33, REQ_READ_NOSNP, victim, {}, WAIT);
        env.quiesce();
        const LineData& received = env.agent(33).request(read).received;
        const LineData memory = env.ddr.read_line(victim);
        for (int beat = 0; beat < BEATS; ++beat) {
            check(env, received.poison[beat] == second_failed, "%s: the line read back with "
                  "poison %d in beat %d", what, received.poison[beat], beat);
            check(env, memory.poison[beat] == second_failed, "%s: memory holds beat %d with "
                  "poison %d", what, beat, memory.poison[beat]);
        }
    }
}

// quarantined owners and sharers

constexpr int LAST_ATTEMPT = 3;
constexpr int ACK_HOLD = 100000;  // CompAck delay that only a release ends

// The requesters read every way but the victim's and keep their CompAcks back. Their
// trackers then hold the ways without a snoop that could time out, which a held snoop
// answer would do once the timeout is short.
void hold_other_ways(Env& env, const std::vector<uint64_t>& lines, size_t victim,
                     const std::vector<int>& requesters) {
    size_t next = 0;
    for (size_t k = 0; k < lines.size(); ++k) {
        if (k == victim) continue;
        const int requester = requesters.at(next++);
        Agent& agent = env.agent(requester);
        const int low = agent.ack_delay_min, high = agent.ack_delay_max;
        agent.ack_delay_min = agent.ack_delay_max = ACK_HOLD;
        const int handle = start(env, requester, REQ_READ_SHARED, lines[k]);
        env.run_until([&] { return agent.request(handle).got_data; }, 4000,
                      "a read that holds its way");
        agent.ack_delay_min = low;
        agent.ack_delay_max = high;
    }
}

std::vector<int> agents_from(int first, int count, int skip = -1) {
    std::vector<int> agents;
    for (int agent = first; static_cast<int>(agents.size()) < count; ++agent)
        if (agent != skip) agents.push_back(agent);
    return agents;
}

// The silent agent shares a line with another and loses every attempt of the
// invalidation that the requester's ReadUnique sends it.
void quarantine_by_invalidation(Env& env, int silent, uint64_t line, int other, int requester,
                                uint32_t timeout) {
    complete(env, silent, REQ_READ_SHARED, line, {}, WAIT);
    complete(env, other, REQ_READ_SHARED, line, {}, WAIT);
    env.agent(silent).faults.lose_snoops(line, 0, LAST_ATTEMPT);
    const int handle = start(env, requester, REQ_READ_UNIQUE, line);
    wait_done(env, requester, handle, 8 * timeout + 4000);
    check(env, env.agent(silent).quarantined, "agent %d never lost its last attempt", silent);
    // the home quarantines one timeout after the harness does
    env.run(2 * timeout);
}


bool wait_for(Env& env, const std::function<bool()>& done, uint64_t limit) {
    for (uint64_t cycles = 0; cycles < limit && !done(); ++cycles) env.run(1);
    return done();
}

struct RasCounts {
    uint32_t lost_lines = 0;
    uint32_t quarantines = 0;
};

RasCounts read_counts(Env& env) {
    RasCounts counts;
    counts.lost_lines = reg_read(env, counter_offset(CNT_LOST_LINE));
    counts.quarantines = reg_read(env, counter_offset(CNT_QUARANTINE));
    return counts;
}

void expect_counts(Env& env, const RasCounts& before, uint32_t lost_lines, uint32_t quarantines,
                   const char* when) {
    const RasCounts after = read_counts(env);
    check(env, after.lost_lines - before.lost_lines == lost_lines,
          "%s: LOST_LINE_COUNT rose by %u, expected %u", when,
          after.lost_lines - before.lost_lines, lost_lines);
    check(env, after.quarantines - before.quarantines == quarantines,
          "%s: QUARANTINE_COUNT rose by %u, expected %u", when,
          after.quarantines - before.quarantines, quarantines);
    env.run(40);
    for (int offset : {counter_offset(CNT_LOST_LINE), counter_offset(CNT_QUARANTINE),
                       counter_offset(CNT_RESEND), counter_offset(CNT_SNOOP_TIMEOUT),
                       REG_QUARANTINE0, REG_REQ_ERR_LOG, REG_RECOVERY_LOG})
        expect_reg(env, offset, when);
}

void expect_poisoned_write(Env& env, const std::vector<MemWrite>& writes, const char* when) {
    check(env, writes.size() == 1, "%s: %zu memory writes of the victim line, expected one",
          when, writes.size());
    if (writes.empty()) return;
    const MemWrite& write = writes.front();
    check(env, write.strb == full_mask() && write.data.poison[0] && write.data.poison[1],
          "%s: memory write with strobes %08x %08x and WUSER %d %d, expected all 64 strobes and "
          "WUSER on both beats", when, write.strb[0], write.strb[1], write.data.poison[0],
          write.data.poison[1]);
}

void expect_read_back(Env& env, uint64_t line, bool poison, const char* when) {
    const int read = complete(env, 33, REQ_READ_NOSNP, line, {}, WAIT);
    const LineData& data = env.agent(33).request(read).received;
    check(env, data.poison[0] == poison && data.poison[1] == poison,
          "%s: a read of line 0x%llx has poison %d/%d, expected %d on both beats", when,
          static_cast<unsigned long long>(line), data.poison[0], data.poison[1], poison);
}

// An S victim invalidates only the sharers that are not quarantined. An O victim whose
// owner was quarantined before the entry is made is a lost line, and one whose recall
// quarantines its owner is lost with its job. Both write the whole line poisoned.
void test_victim_quarantined_owner(Env& env) {
    const uint32_t timeout = 100;
    env.check_irq = false;
    reg_write(env, REG_SNOOP_TIMEOUT, timeout);
    auto writes = std::make_shared<std::map<uint64_t, std::vector<MemWrite>>>();
    const auto to_model = env.ddr.on_write;
    env.ddr.on_write = [writes, to_model](const MemWrite& write) {
        (*writes)[write.line].push_back(write);
        to_model(write);
    };

    // an S victim with a quarantined sharer
    {
        const char* when = "S victim with a quarantined sharer";
        const auto lines = set_lines(320, 0, WAYS);
        fill_owned(env, lines, true);
        const size_t way = 3;
        const uint64_t victim = lines[way];
        // the sharer is not one of the owners, whose lines would be lost with it
        const int silent = 30;
        complete(env, silent, REQ_READ_SHARED, victim, {}, WAIT);
        complete(env, 25, REQ_READ_SHARED, victim, {}, WAIT);
        quarantine_by_invalidation(env, silent, line_in_set(321, 0), 22, 23, timeout);
        const RasCounts before = read_counts(env);
        const size_t written = (*writes)[victim].size();
        hold_other_ways(env, lines, way, agents_from(16, WAYS - 1, silent));

        std::vector<size_t> marks;
        for (auto& agent : env.agents) marks.push_back(agent->snoops_seen.size());
        auto invalidated = [&] {
            AgentSet set = 0;
            for (int agent = 0; agent < AGENTS; ++agent) {
                const auto& snoops = env.agent(agent).snoops_seen;
                for (size_t i = marks[agent]; i < snoops.size(); ++i)
                    if (snoops[i].line == victim && snoops[i].owner >= TRACKERS)
                        set |= agent_bit(agent);
            }
            return set;
        };
        const AgentSet expected = agent_bit(static_cast<int>(way)) | agent_bit(25);
        complete(env, 0, REQ_READ_UNIQUE, line_in_set(320, WAYS), {}, WAIT);
        wait_for(env, [&] { return (invalidated() & expected) == expected; }, 2000);
        release_all(env, lines);
        env.quiesce();

        check(env, invalidated() == expected, "%s: victim snoops went to %s, expected %s", when,
              agent_list(invalidated()).c_str(), agent_list(expected).c_str());
        check(env, (*writes)[victim].size() == written, "%s: %zu memory writes of the victim "
              "line, expected none", when, (*writes)[victim].size() - written);
        expect_counts(env, before, 0, 0, when);
        expect_read_back(env, victim, false, when);
        release_agent(env, silent);
        reg_write(env, REG_REQ_ERR_LOG, LOG_VALID);
    }

    // owner quarantined before the entry is made
    {
        const char* when = "owner quarantined before the victim";
        const auto lines = set_lines(300, 0, WAYS);
        fill_owned(env, lines, true);
        const int owner = 6;
        const uint64_t victim = lines[owner];
        quarantine_by_invalidation(env, owner, line_in_set(301, 0), 20, 21, timeout);
        const RasCounts before = read_counts(env);
        hold_other_ways(env, lines, owner, agents_from(16, WAYS - 1));
        complete(env, 31, REQ_READ_UNIQUE, line_in_set(300, WAYS), {}, WAIT);
        check(env, wait_for(env, [&] { return !(*writes)[victim].empty(); }, 2000),
              "%s: no memory write of the lost line", when);
        release_all(env, lines);
        env.quiesce();

        expect_poisoned_write(env, (*writes)[victim], when);
        int recalls = 0;
        for (int agent = 0; agent < COHERENT_AGENTS; ++agent)
            recalls += victim_snoops(env.agent(agent), victim);
        check(env, recalls == 0, "%s: %d victim snoops of the lost line, expected none", when,
              recalls);
        const uint32_t log = reg_read(env, REG_RECOVERY_LOG);
        const int home_id = static_cast<int>((log >> 16) & 0x7f);
        check(env, (log & LOG_VALID) && ((log >> 1) & 3u) == RECOVERY_LOST_LINE &&
                       static_cast<int>((log >> 8) & 0x7f) == owner && home_id >= TRACKERS &&
                       home_id < OWNERS,
              "%s: RECOVERY_LOG reads 0x%08x, expected a lost line of agent %d under a victim "
              "home ID", when, log, owner);
        env.regs.set_dont_care(REG_RECOVERY_LOG, 0x007f0000u);
        expect_counts(env, before, 1, 0, when);
        expect_read_back(env, victim, true, when);

        release_agent(env, owner);
        reg_write(env, REG_RECOVERY_LOG, LOG_VALID);
        reg_write(env, REG_REQ_ERR_LOG, LOG_VALID);
        env.regs.set_dont_care(REG_RECOVERY_LOG, 0);
    }

    // the victim's own recall quarantines the owner
    {
        const char* when = "recall that quarantined its owner";
        const auto lines = set_lines(310, 0, WAYS);
        fill_owned(env, lines, true);
        const int owner = 9;
        const uint64_t victim = lines[owner];
        const RasCounts before = read_counts(env);
        hold_other_ways(env, lines, owner, agents_from(16, WAYS - 1));
        env.agent(owner).faults.lose_snoops(victim, 0, LAST_ATTEMPT);
        complete(env, 31, REQ_READ_UNIQUE, line_in_set(310, WAYS), {}, WAIT);
        check(env, wait_for(env, [&] { return env.agent(owner).quarantined; },
                            8 * timeout + 2000),
              "%s: the owner never lost the last attempt of the recall", when);
        check(env, wait_for(env, [&] { return !(*writes)[victim].empty(); },
                            4 * timeout + 2000),
              "%s: no memory write of the lost line", when);
        release_all(env, lines);
        env.quiesce();

        expect_poisoned_write(env, (*writes)[victim], when);
        check(env, env.agent(owner).faults.snoops_lost == 4, "%s: the owner lost %d snoops, "
              "expected the four attempts of the recall", when,
              env.agent(owner).faults.snoops_lost);
        const uint32_t log = reg_read(env, REG_REQ_ERR_LOG);
        const int home_id = static_cast<int>((log >> 16) & 0xff);
        check(env, (log & LOG_VALID) && ((log >> 1) & 7u) == REQ_ERR_AGENT_QUARANTINED &&
                       static_cast<int>((log >> 8) & 0x7f) == owner && home_id >= TRACKERS &&
                       home_id < OWNERS,
              "%s: REQ_ERR_LOG reads 0x%08x, expected agent %d quarantined by a victim home ID",
              when, log, owner);
        expect_counts(env, before, 0, 1, when);
        expect_read_back(env, victim, true, when);

        release_agent(env, owner);
        reg_write(env, REG_REQ_ERR_LOG, LOG_VALID);
    }

    env.ddr.on_write = to_model;
}

// broadcast sets

// in a set whose entries are all uncorrectable, writebacks and non-coherent requests
// snoop their own requester, whose dirty copy is the only current one.
void test_r4_broadcast_includes_requester(Env& env) {
    const int set = 1500;
    const uint64_t written = line_in_set(set, 0);
    const uint64_t read_own = line_in_set(set, 1);
    const uint64_t merged = line_in_set(set, 2);
    own(env, 0, written, true, WAIT);
    own(env, 1, read_own, true, WAIT);
    own(env, 2, merged, true, WAIT);

    plan_flips(env, set, all_entries());
    trigger_flips(env, set, 34, 5);

    const int writeback = complete(env, 0, REQ_WRITEBACK_FULL, written, {}, WAIT);
    int own_snoops = 0;
    for (const Snp& snp : env.agent(0).snoops_seen)
        if (snp.line == written && snp.owner < TRACKERS) ++own_snoops;
    check(env, own_snoops == 1, "the writeback's requester was snooped %d times by its own "
          "broadcast, expected once", own_snoops);
    check(env, env.agent(0).request(writeback).last_rsp == RSP_COMP,
          "the writeback got %s after its requester gave its data to the broadcast",
          rsp_op_name(env.agent(0).request(writeback).last_rsp));

    complete(env, 1, REQ_READ_NOSNP, read_own, {}, WAIT);
    check(env, env.agent(1).state(read_own) == Agent::I, "ReadNoSnp left its requester's own "
          "dirty copy in place");

    IssueOptions write;
    write.given_data = true;
    for (auto& byte : write.data.bytes) byte = static_cast<uint8_t>(env.rng.next());
    write.mask = {0x0000ffffu, 0x00000000u};
    complete(env, 32, REQ_WRITE_NOSNP, merged, write, WAIT);

    complete(env, 33, REQ_READ_NOSNP, written, {}, WAIT);
    complete(env, 33, REQ_READ_NOSNP, read_own, {}, WAIT);
    complete(env, 33, REQ_READ_NOSNP, merged, {}, WAIT);
    env.report.info("%d broadcasts, %d with the requester", env.model.broadcasts,
                    env.model.broadcasts_with_requester);
    check(env, env.model.broadcasts_with_requester >= 3, "%d broadcasts included their "
          "requester, expected at least 3", env.model.broadcasts_with_requester);
}

// An atomic in a broadcast set whose requester holds the line dirty: the broadcast
// recalls the requester's own copy, and the operation runs on its dirty bytes.
void test_r4_broadcast_atomic_own_dirty(Env& env) {
    const int set = 1510;
    const uint64_t line = line_in_set(set, 0);
    const int requester = 3;
    own(env, requester, line, true, WAIT);

    plan_flips(env, set, all_entries());
    trigger_flips(env, set, 34, 5);

    const int broadcasts_before = env.model.broadcasts_with_requester;
    const size_t snoops_before = env.agent(requester).snoops_seen.size();
    IssueOptions add;
    add.amo_op = AMO_ADD;
    add.operand = 0x1234;
    add.offset = 8;
    add.amo_size64 = true;
    const int handle = complete(env, requester, REQ_ATOMIC, line, add, WAIT);
    const Agent::Request& request = env.agent(requester).request(handle);
    check(env, request.status == STATUS_OK, "the atomic completed with status %d", request.status);
    check(env, request.last_rsp == RSP_AMO_RESULT, "the atomic completed with %s",
          rsp_op_name(request.last_rsp));

    int own_recalls = 0;
    const auto& snoops = env.agent(requester).snoops_seen;
    for (size_t k = snoops_before; k < snoops.size(); ++k)
        if (snoops[k].line == line && snoops[k].owner < TRACKERS) ++own_recalls;
    check(env, own_recalls == 1, "the atomic's requester was snooped %d times by its own "
          "broadcast, expected once", own_recalls);
    expect_state(env, requester, line, Agent::I);
    check(env, env.model.broadcasts_with_requester > broadcasts_before,
          "the atomic's broadcast did not include its requester");

    // the model checks that the read sees the dirty bytes with the sum in place
    complete(env, 33, REQ_READ_NOSNP, line, {}, WAIT);
}

// Traffic on one set, with two bits flipped in one entry of its row while it runs.
void test_dir_two_bit_flip_with_traffic(Env& env) {
    const int set = 1600;
    static std::vector<uint64_t> footprint;
    footprint = set_lines(set, 0, WAYS + 8);
    for (int k = 0; k < WAYS; ++k) {
        if (k % 3 == 0) {
            complete(env, k, REQ_READ_SHARED, footprint[k], {}, WAIT);
            complete(env, k + 16, REQ_READ_SHARED, footprint[k], {}, WAIT);
        } else {
            own(env, k, footprint[k], k % 3 == 1, WAIT);
        }
    }
    for (int index = 0; index < AGENTS; ++index) {
        Traffic& traffic = env.agent(index).traffic;
        traffic.enabled = true;
        traffic.lines = &footprint;
        traffic.rate = index < COHERENT_AGENTS ? 0.02 : 0.01;
        traffic.max_outstanding = 2;
    }
    env.run(2000);
    plan_flips(env, set, {static_cast<int>(env.rng.range(0, WAYS - 1))});
    env.run_until([] { return flip_plans.plans.empty(); }, 4000, "the planted flips to be read");
    const FlipPlan& plan = flip_plans.finished.back();
    check(env, plan.one_read(), "the RAM model applied one planned flip per read, so no "
          "two-bit error was made");
    env.run(8000);
    env.quiesce(100000);
    env.report.info("%d broadcasts in the set, %d victims", env.model.broadcasts_per_set[set],
                    env.model.victims);
    check(env, env.model.broadcasts_per_set[set] > 0, "no lookup of the set broadcast after "
          "its entry was lost");
}

// An uncorrectable entry appears while forwards, recalls, invalidations and a crossing
// writeback are in flight in its set.
void test_dir_uncorrectable_in_flight(Env& env) {
    const int set = 1700;
    const auto lines = set_lines(set, 0, WAYS);
    for (int k = 0; k < WAYS; ++k) {
        if (k >= 8 && k < 12) {
            complete(env, k, REQ_READ_SHARED, lines[k], {}, WAIT);
            complete(env, k + 4, REQ_READ_SHARED, lines[k], {}, WAIT);
        } else {
            own(env, k, lines[k], k < 14, WAIT);
        }
    }
    for (uint64_t line : lines) hold(env, line);

    std::vector<std::pair<int, int>> flight;
    for (int k = 0; k < 4; ++k) flight.push_back({16 + k, start(env, 16 + k, REQ_READ_SHARED,
                                                                lines[k])});
    for (int k = 4; k < 8; ++k) flight.push_back({28 + k, start(env, 28 + k, REQ_READ_NOSNP,
                                                                lines[k])});
    for (int k = 8; k < 12; ++k) flight.push_back({12 + k, start(env, 12 + k, REQ_READ_UNIQUE,
                                                                 lines[k])});
    for (int k = 12; k < 14; ++k) {
        flight.push_back({12 + k, start(env, 12 + k, REQ_READ_UNIQUE, lines[k])});
        env.run(20);
        flight.push_back({k, start(env, k, REQ_WRITEBACK_FULL, lines[k])});
    }
    env.run(100);

    plan_flips(env, set, {2, 7, 12});
    trigger_flips(env, set, 32, WAYS + 1);
    env.run(50);
    release_all(env, lines);
    for (auto [agent, handle] : flight) wait_done(env, agent, handle, 20000);
    env.quiesce();

    for (int k = 0; k < WAYS; ++k) complete(env, 33, REQ_READ_NOSNP, lines[k], {}, WAIT);
    for (int k = 0; k < WAYS; ++k) {
        complete(env, 30, REQ_READ_UNIQUE, lines[k], {}, WAIT);
        env.agent(30).store_random(lines[k]);
        complete(env, 30, REQ_WRITEBACK_FULL, lines[k], {}, WAIT);
    }
    env.report.info("%d broadcasts in the set", env.model.broadcasts_per_set[set]);
}

// The ninth broadcast set puts the whole directory in broadcast mode, and software leaves
// it by clearing the table and BCAST_MODE after a flush. The ninth set's way was never
// entered in the table, so that set stays a broadcast set.
void test_global_broadcast_mode(Env& env) {
    const int first = 1800;
    std::vector<int> sets;
    for (int k = 0; k < 9; ++k) sets.push_back(first + 3 * k);
    for (int k = 0; k < 9; ++k) {
        own(env, k, line_in_set(sets[k], 0), true, WAIT);
        plan_flips(env, sets[k], {k % WAYS});
        trigger_flips(env, sets[k], 32 + k % 4, 4);
    }
    env.model.set_global_broadcast(true);

    env.apb.read_data.clear();
    env.apb_read(BCAST_MODE);
    for (int k = 0; k < 8; ++k) env.apb_read(BCAST_SET0 + 4 * k);
    env.run(40);
    check(env, env.apb.read_data.size() == 9, "%zu of 9 APB reads done",
          env.apb.read_data.size());
    if (env.apb.read_data.size() == 9) {
        check(env, env.apb.read_data[0] & BCAST_MODE_ON, "BCAST_MODE reads 0x%08x after the "
              "ninth broadcast set", env.apb.read_data[0]);
        for (int k = 0; k < 8; ++k) {
            const uint32_t entry = env.apb.read_data[1 + k];
            const uint32_t mask = entry & 0xffffu;
            check(env, (entry & BCAST_VALID) &&
                           static_cast<int>((entry >> 16) & (SETS - 1)) == sets[k] &&
                           mask != 0 && (mask & (mask - 1)) == 0,
                  "BCAST_SET%d reads 0x%08x, expected valid, set %d and one disabled way", k,
                  entry, sets[k]);
        }
    }

    // a miss in a set with no error broadcasts
    const int plain = 1900;
    complete(env, 20, REQ_READ_UNIQUE, line_in_set(plain, 0), {}, WAIT);
    check(env, env.model.broadcasts_per_set[plain] == 1, "a miss in set %d made %d broadcasts "
          "in broadcast mode, expected 1", plain, env.model.broadcasts_per_set[plain]);

    // flush, clear the table, wait for the rewrites, then leave the mode
    for (int k = 0; k < 9; ++k)
        complete(env, k, REQ_WRITEBACK_FULL, line_in_set(sets[k], 0), {}, WAIT);
    complete(env, 20, REQ_EVICT, line_in_set(plain, 0), {}, WAIT);
    env.quiesce();
    for (int k = 0; k < 8; ++k) env.apb_write(BCAST_SET0 + 4 * k, 0);
    env.run(40);
    env.apb.read_data.clear();
    for (int k = 0; k < 8; ++k) env.apb_read(BCAST_SET0 + 4 * k);
    env.run(200);
    bool cleared = env.apb.read_data.size() == 8;
    for (uint32_t entry : env.apb.read_data) cleared = cleared && !(entry & BCAST_VALID);
    check(env, cleared, "the broadcast-set table still holds valid entries 200 cycles after "
          "software cleared it");
    env.apb_write(BCAST_MODE, BCAST_MODE_ON);
    env.apb.read_data.clear();
    env.apb_read(BCAST_MODE);
    env.run(40);
    for (int k = 0; k < 8; ++k) env.model.clear_broadcast_set(sets[k]);
    env.model.set_global_broadcast(false);
    check(env, env.apb.read_data.size() == 1 && !(env.apb.read_data[0] & BCAST_MODE_ON),
          "broadcast mode still set after software cleared it");

    const int quiet = 1950;
    const int before = env.model.broadcasts;
    complete(env, 21, REQ_READ_UNIQUE, line_in_set(quiet, 0), {}, WAIT);
    complete(env, 22, REQ_READ_SHARED, line_in_set(sets[0], 1), {}, WAIT);
    check(env, env.model.broadcasts == before, "a lookup broadcast after broadcast mode and the "
          "table were cleared");
    complete(env, 23, REQ_READ_SHARED, line_in_set(sets[8], 2), {}, WAIT);
    check(env, env.model.broadcasts_per_set[sets[8]] >= 1, "the ninth set, whose way never "
          "entered the table, did not broadcast");
}

// random traffic with more lines than ways in some sets

void victim_random(Env& env, uint64_t cycles, bool backpressure, bool errors) {
    static std::vector<uint64_t> lines;
    static std::vector<uint64_t> hot;
    lines.clear();
    hot.clear();
    for (int s = 0; s < 12; ++s)
        for (int k = 0; k < 20 + 4 * (s % 5); ++k) lines.push_back(line_in_set(90 + 31 * s, k));
    for (int s = 0; s < 24; ++s)
        for (int k = 0; k < 8; ++k) lines.push_back(line_in_set(500 + 17 * s, k));
    for (int k = 0; k < 16; ++k) hot.push_back(lines[(k * 131) % lines.size()]);

    for (auto& agent : env.agents) {
        agent->snoop_delay_max = 10;
        agent->forward_delay_max = 8;
        agent->ack_delay_max = 4;
    }
    if (backpressure) {
        env.set_backpressure(0.004, 8);
        env.set_axi_stalls(0.3);
        env.ddr.config.jitter = 40;
    }
    if (errors) {
        env.ddr.config.read_error = 0.02;
        env.ddr.config.write_error = 0.02;
        env.check_irq = false;
    }
    for (int index = 0; index < AGENTS; ++index) {
        Traffic& traffic = env.agent(index).traffic;
        traffic.enabled = true;
        traffic.lines = &lines;
        traffic.hot = &hot;
        traffic.hot_share = 0.2;
        traffic.rate = index < COHERENT_AGENTS ? 0.1 : 0.05;
        traffic.max_outstanding = 4;
        traffic.capacity = 40;
    }
    env.run(cycles);
    env.quiesce(100000);
    env.report.info("%d victims (%d with dirty data, %d ahead of a waiting request, %d crossing "
                    "an Evict), %d stale writebacks, %d forwards without copy",
                    env.model.victims, env.model.victims_dirty, env.model.victims_before_request,
                    env.model.victim_crossings, env.model.stale_writebacks,
                    env.model.forwards_no_copy);
    check(env, env.model.victims > 100, "only %d victims, the footprint did not overfill its "
          "sets", env.model.victims);
}

}  // namespace

std::vector<TestCase> victim_tests() {
    std::vector<TestCase> list = {
        {"dr03_evict_with_request_behind", 1, 150000, test_dr03_evict_with_request_behind},
        {"dr06_victim_buffer_full", 1, 100000, test_dr06_victim_buffer_full},
        {"r4_broadcast_includes_requester", 1, 40000, test_r4_broadcast_includes_requester},
        {"r4_broadcast_atomic_own_dirty", 1, 40000, test_r4_broadcast_atomic_own_dirty},
        {"test_model_victim_behind_eviction", 1, 150000, test_model_victim_behind_eviction},
        {"test_model_victim_bypass_chain", 1, 120000, test_model_victim_bypass_chain},
        {"test_model_full_victim_replay", 1, 100000, test_model_full_victim_replay},
        {"test_model_replay_free_in_flight", 1, 150000, test_model_replay_free_in_flight},
        {"test_model_reservation_released", 1, 100000, test_model_reservation_released},
        {"victim_dirty_owner_writeback_in_flight", 1, 250000,
         test_victim_dirty_owner_writeback_in_flight},
        {"victim_buffer_full_same_set_stream", 1, 120000, test_victim_buffer_full_same_set_stream},
        {"victim_keeps_poison", 1, 60000, test_victim_keeps_poison},
        {"victim_quarantined_owner", 1, 150000, test_victim_quarantined_owner},
        {"dir_two_bit_flip_with_traffic", 1, 150000, test_dir_two_bit_flip_with_traffic},
        {"dir_uncorrectable_in_flight", 1, 100000, test_dir_uncorrectable_in_flight},
        {"global_broadcast_mode", 1, 100000, test_global_broadcast_mode},
        {"victim_evicts_waiting_atomic", 1, 100000, test_victim_evicts_waiting_atomic},
        {"atomic_victim_replay_first_read_error", 1, 100000,
         [](Env& env) { victim_replay_read_error(env, 1, false); }},
        {"atomic_victim_replay_second_read_error", 1, 100000,
         [](Env& env) { victim_replay_read_error(env, 2, false); }},
        {"atomic_victim_replay_slow_first_read_error", 1, 100000,
         [](Env& env) { victim_replay_read_error(env, 1, true); }},
        {"atomic_victim_replay_slow_second_read_error", 1, 100000,
         [](Env& env) { victim_replay_read_error(env, 2, true); }},
    };
    for (uint64_t seed : {1, 2, 3})
        list.push_back({"random_victim." + std::to_string(seed), seed, 400000,
                        [](Env& env) { victim_random(env, 60000, false, false); }});
    for (uint64_t seed : {1, 2})
        list.push_back({"random_victim_backpressure." + std::to_string(seed), seed, 500000,
                        [](Env& env) { victim_random(env, 60000, true, false); }});
    list.push_back({"random_victim_errors.1", 1, 500000,
                    [](Env& env) { victim_random(env, 50000, true, true); }});
    return list;
}

}  // namespace lhn
