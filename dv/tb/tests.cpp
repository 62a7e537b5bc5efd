#include "tests.h"

#include <algorithm>
#include <cstdio>
#include <memory>
#include <set>

#include "env.h"
#include "flip_plan.h"
#include "ram_flip.h"
#include "test_steps.h"
#include "tracker_profile.h"

namespace lhn {

namespace {

using State = Agent::State;
using steps::after;
using steps::check;
using steps::complete;
using steps::expect_rows;
using steps::expect_state;
using steps::line_in_set;
using steps::Lines;
using steps::own;
using steps::partial_write;
using steps::share;
using steps::start;
using steps::wait_done;

constexpr double THROUGHPUT_TARGET = 0.45;

// random traffic

struct Footprint {
    std::vector<uint64_t> lines;
    std::vector<uint64_t> hot;
};

Footprint make_footprint(int sets, int per_set, int hot, int first_set = 0) {
    Footprint footprint;
    for (int s = 0; s < sets; ++s) {
        const int set = (first_set + s * 29) % SETS;
        for (int k = 0; k < per_set; ++k) footprint.lines.push_back(line_in_set(set, k));
    }
    for (int k = 0; k < hot && k < static_cast<int>(footprint.lines.size()); ++k)
        footprint.hot.push_back(footprint.lines[(k * 7919) % footprint.lines.size()]);
    return footprint;
}

struct TrafficShape {
    double coherent_rate = 0.1;
    double noncoherent_rate = 0.05;
    int max_outstanding = 4;
    int capacity = 24;
    double hot_share = 0.2;
    int first_agent = 0;
    int last_coherent = COHERENT_AGENTS - 1;
    bool noncoherent = true;
};

void start_traffic(Env& env, const Footprint& footprint, const TrafficShape& shape) {
    for (int index = shape.first_agent; index < AGENTS; ++index) {
        Traffic& traffic = env.agent(index).traffic;
        const bool coherent = index < COHERENT_AGENTS;
        if (coherent && index > shape.last_coherent) continue;
        if (!coherent && !shape.noncoherent) continue;
        traffic.enabled = true;
        traffic.lines = &footprint.lines;
        traffic.hot = &footprint.hot;
        traffic.hot_share = shape.hot_share;
        traffic.rate = coherent ? shape.coherent_rate : shape.noncoherent_rate;
        traffic.max_outstanding = shape.max_outstanding;
        traffic.capacity = shape.capacity;
    }
}

void stop_traffic(Env& env) {
    for (auto& agent : env.agents) agent->traffic.enabled = false;
}

void answer_delays(Env& env, int snoop_max, int forward_max) {
    for (auto& agent : env.agents) {
        agent->snoop_delay_max = snoop_max;
        agent->forward_delay_max = forward_max;
        agent->ack_delay_max = 4;
    }
}

void print_stats(Env& env) {
    int retries = 0, completed = 0;
    for (auto& agent : env.agents) {
        retries += agent->retries;
        completed += agent->completed;
    }
    env.report.info("%d requests completed, %d retries (read %d, writeback %d), grants %d/%d, "
                    "%llu snoops, %llu data-out lines, %d forwards without copy, %d stale "
                    "writebacks, memory reads %d writes %d, most AXI reads in flight %d, writes %d",
                    completed, retries, env.model.retries[CLASS_READ],
                    env.model.retries[CLASS_WRITEBACK], env.model.grants[CLASS_READ],
                    env.model.grants[CLASS_WRITEBACK],
                    static_cast<unsigned long long>(env.snoop_count),
                    static_cast<unsigned long long>(env.dout_lines), env.model.forwards_no_copy,
                    env.model.stale_writebacks, env.ddr.reads_done, env.ddr.writes_done,
                    env.ddr.max_reads_outstanding, env.ddr.max_writes_outstanding);
    env.report.info("req_ready low in %llu cycles after init",
                    static_cast<unsigned long long>(env.req_ready_low_after_init));
}

// directed: reset and initialization

void test_reset_init(Env& env) {
    Lines lines;
    for (int round = 0; round < 2; ++round) {
        env.reset_dut(6 + round * 5, false);

        // an access on every input in the first cycle after reset; only APB may answer
        const uint64_t line = lines.fresh();
        const int read = start(env, 0, REQ_READ_SHARED, line);
        env.agent(34).send_bogus_srsp(SRSP_COMP_ACK, 3, 0, line, false);
        env.agent(35).send_bogus_din(DIN_SNOOP, 3, 0, line, false);
        const size_t apb_first = env.apb.log.size();
        env.apb_read(REG_ID);
        env.apb_read(REG_GEOMETRY);
        env.apb_read(REG_ID);
        const int apb_before = env.apb.done;

        env.run(8);
        check(env, env.apb.done - apb_before == 3, "APB: %d of 3 reads completed in the first "
              "8 cycles after reset", env.apb.done - apb_before);
        // the first read's setup phase falls in the reset synchronizer's cycles, which
        // still return the reset values
        for (size_t i = apb_first; i < env.apb.log.size(); ++i)
            check(env, env.apb.log[i].data == env.regs.read(env.apb.log[i].addr),
                  "APB read of 0x%03x after reset returned 0x%08x, expected 0x%08x",
                  env.apb.log[i].addr, env.apb.log[i].data, env.regs.read(env.apb.log[i].addr));
        check(env, env.apb.slverr == 0, "APB: PSLVERR on a read after reset");
        check(env, !env.init_done, "inputs ready within 8 cycles of reset");

        env.wait_init();
        const uint64_t waited = env.init_done_cycle - env.reset_release_cycle;
        check(env, waited >= static_cast<uint64_t>(SETS / 4), "init walk took %llu cycles",
              static_cast<unsigned long long>(waited));
        env.report.info("inputs ready %llu cycles after reset",
                        static_cast<unsigned long long>(waited));
        wait_done(env, 0, read);
        check(env, env.agent(0).request(read).accept_cycle >= env.init_done_cycle,
              "request accepted before the init walk ended");
        env.quiesce();
    }
}

// directed: protocol table rows

void test_rows_read_shared(Env& env) {
    Lines lines;
    const uint64_t a = lines.fresh();
    complete(env, 0, REQ_READ_SHARED, a);
    expect_state(env, 0, a, Agent::E);

    complete(env, 1, REQ_READ_SHARED, a);  // clean owner forwards
    expect_state(env, 0, a, Agent::S);
    expect_state(env, 1, a, Agent::S);

    complete(env, 2, REQ_READ_SHARED, a);
    env.agent(2).forget(a);
    complete(env, 2, REQ_READ_SHARED, a);  // silent drop, still in the presence set
    expect_state(env, 2, a, Agent::S);

    const uint64_t b = lines.fresh();
    own(env, 3, b, true);
    complete(env, 4, REQ_READ_SHARED, b);  // dirty owner forwards, dirty copy home
    expect_state(env, 3, b, Agent::S);
    expect_state(env, 4, b, Agent::S);
    complete(env, 33, REQ_READ_NOSNP, b);

    const uint64_t c = lines.fresh();
    own(env, 5, c, false);
    env.agent(5).forget(c);
    complete(env, 5, REQ_READ_SHARED, c);  // owner lost its copy
    expect_state(env, 5, c, Agent::E);

    const uint64_t d = lines.fresh();
    own(env, 6, d, false);
    const int evict = start(env, 6, REQ_EVICT, d, after(env, 300));
    const int before = env.model.forwards_no_copy;
    complete(env, 7, REQ_READ_SHARED, d);  // forward finds no copy
    expect_state(env, 7, d, Agent::S);
    check(env, env.model.forwards_no_copy == before + 1, "forward was not answered with NoCopy");
    wait_done(env, 6, evict);

    expect_rows(env, {"ReadShared/I", "ReadShared/O/other", "ReadShared/S/R-not-in-P",
                      "ReadShared/S/R-in-P", "ReadShared/O/R"});
}

void test_rows_read_unique(Env& env) {
    Lines lines;
    const uint64_t a = lines.fresh();
    complete(env, 0, REQ_READ_UNIQUE, a);
    expect_state(env, 0, a, Agent::E);

    const uint64_t b = lines.fresh();
    share(env, {1, 2, 3}, b);
    complete(env, 4, REQ_READ_UNIQUE, b);  // invalidate three sharers
    for (int agent : {1, 2, 3}) expect_state(env, agent, b, Agent::I);
    expect_state(env, 4, b, Agent::E);

    const uint64_t c = lines.fresh();
    share(env, {5, 6}, c);
    complete(env, 5, REQ_READ_UNIQUE, c);  // upgrade with another sharer
    expect_state(env, 5, c, Agent::E);

    const uint64_t d = lines.fresh();
    share(env, {7, 8}, d);
    complete(env, 8, REQ_EVICT, d);
    complete(env, 7, REQ_READ_UNIQUE, d);  // sole sharer
    expect_state(env, 7, d, Agent::E);

    const uint64_t e = lines.fresh();
    own(env, 9, e, false);
    complete(env, 10, REQ_READ_UNIQUE, e);  // clean owner
    expect_state(env, 9, e, Agent::I);
    expect_state(env, 10, e, Agent::E);
    env.agent(10).store_random(e);
    complete(env, 11, REQ_READ_UNIQUE, e);  // dirty owner
    expect_state(env, 11, e, Agent::E);

    const uint64_t f = lines.fresh();
    own(env, 12, f, false);
    env.agent(12).forget(f);
    complete(env, 12, REQ_READ_UNIQUE, f);  // owner lost its copy

    const uint64_t g = lines.fresh();
    own(env, 13, g, false);
    const int evict = start(env, 13, REQ_EVICT, g, after(env, 300));
    complete(env, 14, REQ_READ_UNIQUE, g);  // forward-unique finds no copy
    expect_state(env, 14, g, Agent::E);
    wait_done(env, 13, evict);

    expect_rows(env, {"ReadUnique/I", "ReadUnique/S/R-not-in-P/others",
                      "ReadUnique/S/R-in-P/others", "ReadUnique/S/R-in-P/alone",
                      "ReadUnique/O/other", "ReadUnique/O/R"});
}

void test_rows_clean_unique(Env& env) {
    Lines lines;
    const uint64_t a = lines.fresh();
    share(env, {0, 1, 2}, a);
    complete(env, 0, REQ_CLEAN_UNIQUE, a);
    expect_state(env, 0, a, Agent::E);
    expect_state(env, 1, a, Agent::I);
    expect_state(env, 2, a, Agent::I);

    const uint64_t b = lines.fresh();
    share(env, {3, 4}, b);
    complete(env, 4, REQ_EVICT, b);
    complete(env, 3, REQ_CLEAN_UNIQUE, b);  // sole sharer
    expect_state(env, 3, b, Agent::E);

    const uint64_t c = lines.fresh();
    share(env, {5, 6}, c);
    complete(env, 7, REQ_CLEAN_UNIQUE, c);  // from a non-sharer
    expect_state(env, 7, c, Agent::E);
    expect_state(env, 5, c, Agent::I);

    const uint64_t d = lines.fresh();
    complete(env, 8, REQ_CLEAN_UNIQUE, d);  // no copy anywhere
    expect_state(env, 8, d, Agent::E);

    const uint64_t e = lines.fresh();
    own(env, 9, e, true);
    complete(env, 10, REQ_CLEAN_UNIQUE, e);  // dirty owner elsewhere
    expect_state(env, 10, e, Agent::E);

    const uint64_t f = lines.fresh();
    own(env, 11, f, false);
    const int h = complete(env, 11, REQ_CLEAN_UNIQUE, f);  // requester already owns it
    check(env, env.agent(11).request(h).last_rsp == RSP_COMP, "CleanUnique by the owner did not "
          "complete with a dataless Comp");
    expect_state(env, 11, f, Agent::E);

    expect_rows(env, {"CleanUnique/S/R-in-P/others", "CleanUnique/S/R-in-P/alone",
                      "CleanUnique/S/R-not-in-P/others", "CleanUnique/I", "CleanUnique/O/other",
                      "CleanUnique/O/R"});
}

void test_rows_writeback(Env& env) {
    Lines lines;
    const uint64_t a = lines.fresh();
    own(env, 0, a, true);
    complete(env, 0, REQ_WRITEBACK_FULL, a);
    complete(env, 32, REQ_READ_NOSNP, a);

    const uint64_t b = lines.fresh();
    own(env, 1, b, false);
    env.agent(1).store(b, 5, {0x11, 0x22, 0x33});
    env.agent(1).store(b, 50, {0x44});
    complete(env, 1, REQ_WRITEBACK_PARTIAL, b);
    complete(env, 32, REQ_READ_NOSNP, b);

    const uint64_t c = lines.fresh();
    share(env, {2, 3}, c);
    const int stale = complete(env, 2, REQ_WRITEBACK_FULL, c);  // writeback of a shared line
    check(env, env.agent(2).request(stale).last_rsp == RSP_COMP, "stale writeback got no plain "
          "Comp");

    const uint64_t d = lines.fresh();
    own(env, 4, d, true);
    const int read = start(env, 5, REQ_READ_UNIQUE, d);
    env.run_until([&] { return env.agent(5).accepted(read); }, 2000, "ReadUnique accepted");
    const int crossing = start(env, 4, REQ_WRITEBACK_PARTIAL, d);
    wait_done(env, 5, read);
    wait_done(env, 4, crossing);
    check(env, env.agent(4).request(crossing).last_rsp == RSP_COMP,
          "writeback behind a forward-unique got CompDBID");

    const uint64_t e = lines.fresh();
    share(env, {6, 7}, e);
    complete(env, 6, REQ_EVICT, e);
    complete(env, 13, REQ_EVICT, e);  // not in the presence set
    complete(env, 7, REQ_EVICT, e);
    const uint64_t f = lines.fresh();
    own(env, 8, f, false);
    complete(env, 8, REQ_EVICT, f);
    complete(env, 9, REQ_EVICT, lines.fresh());
    complete(env, 32, REQ_READ_NOSNP, e);
    complete(env, 32, REQ_READ_NOSNP, f);

    expect_rows(env, {"WriteBackFull/O", "WriteBackPartial/O", "WriteBackFull/S/stale",
                      "WriteBackPartial/O/stale", "Evict/S/R-in-P", "Evict/S/R-not-in-P",
                      "Evict/O/R-in-P", "Evict/I/R-not-in-P"});
}

void test_rows_noncoherent(Env& env) {
    Lines lines;
    const uint64_t a = lines.fresh();
    complete(env, 32, REQ_READ_NOSNP, a);

    const uint64_t b = lines.fresh();
    share(env, {0, 1}, b);
    complete(env, 32, REQ_READ_NOSNP, b);
    expect_state(env, 0, b, Agent::S);

    const uint64_t c = lines.fresh();
    own(env, 2, c, false);
    complete(env, 32, REQ_READ_NOSNP, c);  // clean owner recalled
    expect_state(env, 2, c, Agent::I);

    const uint64_t d = lines.fresh();
    own(env, 3, d, true);
    complete(env, 33, REQ_READ_NOSNP, d);  // dirty owner recalled
    complete(env, 34, REQ_READ_NOSNP, d);

    const uint64_t e = lines.fresh();
    own(env, 4, e, true);
    complete(env, 4, REQ_READ_NOSNP, e);  // the owner itself
    complete(env, 34, REQ_READ_NOSNP, e);

    const uint64_t f = lines.fresh();
    complete(env, 33, REQ_WRITE_NOSNP, f, partial_write(env, 0x0000ff00u, 0x80000001u));
    complete(env, 34, REQ_READ_NOSNP, f);

    const uint64_t g = lines.fresh();
    share(env, {5, 6}, g);
    complete(env, 33, REQ_WRITE_NOSNP, g, partial_write(env, 0xffffffffu, 0x0u));
    expect_state(env, 5, g, Agent::I);
    complete(env, 7, REQ_READ_SHARED, g);

    const uint64_t h = lines.fresh();
    share(env, {8, 9}, h);
    complete(env, 8, REQ_WRITE_NOSNP, h, partial_write(env, 0x1u, 0x1u));  // R in P
    complete(env, 34, REQ_READ_NOSNP, h);

    const uint64_t i = lines.fresh();
    own(env, 10, i, false);
    complete(env, 33, REQ_WRITE_NOSNP, i, partial_write(env, 0xf0u, 0x0u));
    complete(env, 34, REQ_READ_NOSNP, i);

    const uint64_t j = lines.fresh();
    own(env, 11, j, false);
    env.agent(11).store(j, 0, {1, 2, 3, 4, 5, 6, 7, 8});
    env.agent(11).store(j, 36, {9, 10});
    complete(env, 33, REQ_WRITE_NOSNP, j, partial_write(env, 0x0000000fu, 0x0000ff00u));
    complete(env, 12, REQ_READ_SHARED, j);

    expect_rows(env, {"ReadNoSnp/I", "ReadNoSnp/S", "ReadNoSnp/O/other", "ReadNoSnp/O/R",
                      "WriteNoSnp/I", "WriteNoSnp/S", "WriteNoSnp/O"});
}

// directed: ordering

void test_order_same_line(Env& env) {
    static Footprint footprint;
    footprint = make_footprint(1, 1, 1, 300);
    TrafficShape shape;
    shape.coherent_rate = 0.03;
    shape.noncoherent_rate = 0.02;
    shape.hot_share = 0.0;
    answer_delays(env, 12, 12);
    start_traffic(env, footprint, shape);
    env.run(20000);
    env.quiesce();
    print_stats(env);
}

void test_order_same_set(Env& env) {
    static Footprint footprint;
    footprint = make_footprint(1, WAYS, 0, 301);
    TrafficShape shape;
    shape.coherent_rate = 0.05;
    shape.noncoherent_rate = 0.03;
    answer_delays(env, 8, 8);
    start_traffic(env, footprint, shape);
    env.run(20000);
    env.quiesce();
    print_stats(env);
}

void test_dr05_write_order(Env& env) {
    Lines lines;
    env.ddr.config.jitter = 80;
    for (int round = 0; round < 12; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = round % 8;
        own(env, owner, line, true);
        const int wb = start(env, owner, REQ_WRITEBACK_FULL, line);
        env.run_until([&] { return env.agent(owner).done(wb); }, 2000, "writeback");
        // partial write right behind, then a read
        const int write = start(env, 32 + round % 2, REQ_WRITE_NOSNP, line,
                                partial_write(env, 0x00ff00ffu, 0x0f0f0000u));
        wait_done(env, 32 + round % 2, write);
        complete(env, 34, REQ_READ_NOSNP, line);
    }
}

void test_dr05_read_after_write(Env& env) {
    Lines lines;
    env.ddr.config.jitter = 80;
    for (int round = 0; round < 12; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = round % 8;
        own(env, owner, line, true);
        const int wb = start(env, owner, REQ_WRITEBACK_FULL, line);
        env.run_until([&] { return env.agent(owner).accepted(wb); }, 2000, "writeback accepted");
        const int reader = 8 + round % 8;
        const int read = start(env, reader, REQ_READ_SHARED, line);
        wait_done(env, owner, wb);
        wait_done(env, reader, read);
        complete(env, 16, REQ_READ_UNIQUE, line);
        env.agent(16).store_random(line);
        complete(env, 16, REQ_WRITEBACK_PARTIAL, line);
        complete(env, 35, REQ_READ_NOSNP, line);
    }
}

// A read must wait for every write in flight to its line, not only the oldest one.
void test_dr05_read_behind_two_writes(Env& env) {
    Lines lines;
    env.ddr.config.latency = 200;
    for (int round = 0; round < 6; ++round) {
        const uint64_t line = lines.fresh();
        const int first = round % 8, second = 8 + round % 8;
        own(env, first, line, true);
        env.agent(second).snoop_delay_for_line[line] = 0;
        complete(env, second, REQ_READ_UNIQUE, line);  // dirty copy home: first write
        env.agent(second).store_random(line);
        complete(env, 32 + round % 2, REQ_READ_NOSNP, line);  // recall: second write
        complete(env, 34, REQ_READ_NOSNP, line);
    }
}

// directed: parity and credits

void test_parity_request(Env& env) {
    Lines lines;
    static Footprint footprint;
    footprint = make_footprint(32, 4, 8, 400);
    TrafficShape shape;
    shape.coherent_rate = 0.03;
    start_traffic(env, footprint, shape);

    std::vector<std::pair<int, int>> retried;
    for (int round = 0; round < 24; ++round) {
        const int agent = 32 + round % 4;
        env.agent(agent).issue_dropped(REQ_READ_NOSNP, lines.fresh(), true);
        env.agent(agent).issue_dropped(11 + round % 5, lines.fresh(), false);
        IssueOptions bad;
        bad.bad_payload = true;
        const int coherent = round % 4;
        const uint64_t line = lines.fresh();
        if (!env.agent(coherent).busy(line))
            retried.push_back({coherent, start(env, coherent, REQ_READ_SHARED, line, bad)});
        env.run(60);
    }
    stop_traffic(env);
    env.quiesce();
    for (auto [agent, handle] : retried)
        check(env, env.agent(agent).request(handle).retries >= 1,
              "request with a payload parity error was not retried");
    print_stats(env);
}

void test_parity_answers(Env& env) {
    static Footprint footprint;
    footprint = make_footprint(16, 8, 16, 500);
    for (int index = 0; index < COHERENT_AGENTS; ++index)
        env.agent(index).corrupt_answer_copies = true;
    TrafficShape shape;
    shape.coherent_rate = 0.05;
    answer_delays(env, 10, 6);
    start_traffic(env, footprint, shape);
    env.run(15000);
    env.quiesce();
    check(env, env.snoop_count > 200, "only %llu snoops, the test exercised too little",
          static_cast<unsigned long long>(env.snoop_count));
    print_stats(env);
}

void test_parity_data_in(Env& env) {
    Lines lines;
    const uint64_t a = lines.fresh();
    own(env, 0, a, true);
    IssueOptions bad;
    bad.write_bad_payload = {true, false};
    complete(env, 0, REQ_WRITEBACK_FULL, a, bad);
    const int read = complete(env, 1, REQ_READ_SHARED, a);
    check(env, env.agent(1).request(read).received.poison[0], "beat 0 written with a payload "
          "parity error came back without poison");

    const uint64_t b = lines.fresh();
    IssueOptions write = partial_write(env, 0xffffffffu, 0x00ff00ffu);
    write.write_bad_payload = {false, true};
    complete(env, 33, REQ_WRITE_NOSNP, b, write);
    const int check_read = complete(env, 34, REQ_READ_NOSNP, b);
    check(env, env.agent(34).request(check_read).received.poison[1], "non-coherent write beat "
          "with a payload parity error came back without poison");
    env.check_irq = false;
}

void test_credit_exhaustion(Env& env) {
    Lines lines;
    std::vector<std::vector<uint64_t>> dirty(16);
    for (int agent = 0; agent < 16; ++agent)
        for (int k = 0; k < 3; ++k) {
            const uint64_t line = lines.fresh();
            own(env, agent, line, true);
            dirty[agent].push_back(line);
        }

    // slow memory keeps reads in their trackers while the writebacks arrive
    env.ddr.config.latency = 300;
    std::vector<std::pair<int, int>> handles;
    for (int agent = 16; agent < 32; ++agent)
        for (int k = 0; k < 8; ++k)
            handles.push_back({agent, start(env, agent, REQ_READ_SHARED, lines.fresh())});
    env.run(200);
    std::vector<std::pair<int, int>> writebacks;
    for (int agent = 0; agent < 16; ++agent)
        for (uint64_t line : dirty[agent])
            writebacks.push_back({agent, start(env, agent, REQ_WRITEBACK_FULL, line)});
    for (auto [agent, handle] : writebacks) wait_done(env, agent, handle, 20000);
    for (auto [agent, handle] : handles) wait_done(env, agent, handle, 20000);

    uint64_t worst = 0;
    for (auto [agent, handle] : writebacks) {
        const auto& request = env.agent(agent).request(handle);
        worst = std::max(worst, request.done_cycle - request.issue_cycle);
    }
    env.report.info("slowest writeback took %llu cycles with the table full of reads",
                    static_cast<unsigned long long>(worst));
    check(env, env.model.retries[CLASS_READ] > 0, "no read was retried, so the table never "
          "filled");
    check(env, worst < 1500, "a writeback waited %llu cycles behind reads",
          static_cast<unsigned long long>(worst));
    print_stats(env);
}

// A Comp that needs no answer may still wait for response credits while the next request
// on its line is served; the line's data must stay right throughout.
void test_late_completion(Env& env) {
    Lines lines;
    for (int round = 0; round < 4; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = round;
        own(env, owner, line, true);
        env.agent(owner).snoop_delay_for_line[line] = 60;
        const int write = start(env, 33, REQ_WRITE_NOSNP, line,
                                partial_write(env, 0xffu, 0xff00u));
        env.run_until([&] { return env.agent(33).request(write).stage == Agent::WAIT_COMP; },
                      2000, "DBID");

        // use up the response credits while the recall answer is on its way
        env.rsp_fabric.withheld_until = env.now + 400;
        for (int k = 0; k < RSP_CREDITS + round % 3; ++k)
            start(env, 8 + k, REQ_EVICT, lines.fresh());
        env.run(80);
        const int read = start(env, 20 + round, REQ_READ_SHARED, line);
        const int nosnp = start(env, 34, REQ_READ_NOSNP, lines.fresh());
        wait_done(env, 33, write);
        wait_done(env, 20 + round, read);
        wait_done(env, 34, nosnp);
        complete(env, 35, REQ_READ_NOSNP, line);
        env.quiesce();
    }
    env.report.info("%d completions left after the next request on their line started",
                    env.model.late_completions);
}

// Grants may overtake their Retry; every owed credit must still be granted and spent.
void test_credit_grant_order(Env& env) {
    static Footprint footprint;
    footprint = make_footprint(64, 8, 16, 50);
    TrafficShape shape;
    answer_delays(env, 10, 8);
    start_traffic(env, footprint, shape);
    env.run(15000);
    env.quiesce(100000);
    check(env, env.model.retries[CLASS_READ] > 0, "no read was retried");
    env.report.info("%d grants reached the port before their Retry", env.model.early_grants);
    print_stats(env);
}

void test_credit_misuse(Env& env) {
    Lines lines;
    std::vector<std::pair<int, int>> handles;
    for (int agent = 0; agent < 8; ++agent) {
        IssueOptions claim;
        claim.claim_credit = true;
        handles.push_back({agent, start(env, agent, REQ_READ_SHARED, lines.fresh(), claim)});
        handles.push_back({32 + agent % 4, start(env, 32 + agent % 4, REQ_READ_NOSNP,
                                                 lines.fresh(), claim)});
    }
    for (auto [agent, handle] : handles) wait_done(env, agent, handle);
    check(env, env.model.credit_misuse == 16, "%d of 16 credit claims seen without a grant",
          env.model.credit_misuse);
}

// directed: unexpected and duplicate snoop answers

void test_snoop_unexpected(Env& env) {
    static Footprint footprint;
    footprint = make_footprint(16, 8, 16, 600);
    TrafficShape shape;
    shape.coherent_rate = 0.05;
    shape.noncoherent = false;
    start_traffic(env, footprint, shape);

    // agents 34 and 35 never hold lines, so nothing they answer is pending
    env.on_cycle = [&env] {
        if (env.rng.chance(0.01))
            env.agent(34).send_bogus_srsp(env.rng.range(0, 3), env.rng.range(0, TRACKERS - 1), 0,
                                          0, false);
        if (env.rng.chance(0.005))
            env.agent(35).send_bogus_din(env.rng.chance(0.5) ? DIN_SNOOP : DIN_SNOOP_FWD,
                                         env.rng.range(0, TRACKERS - 1), 0, 0, false);
    };
    env.run(12000);
    env.on_cycle = nullptr;
    env.quiesce();

    // answers repeated after their transaction has ended
    Lines lines;
    lines.base_set = 700;
    const uint64_t a = lines.fresh();
    share(env, {0, 1}, a);
    complete(env, 2, REQ_READ_UNIQUE, a);
    const Snp first = env.agent(0).snoops_seen.back();
    const Snp second = env.agent(1).snoops_seen.back();
    env.agent(0).send_bogus_srsp(SRSP_INV_ACK, first.owner, first.attempt, a, false);
    env.agent(1).send_bogus_srsp(SRSP_NO_COPY, second.owner, second.attempt, a, false);

    const uint64_t b = lines.fresh();
    own(env, 3, b, true);
    complete(env, 32, REQ_READ_NOSNP, b);
    const Snp recall = env.agent(3).snoops_seen.back();
    env.agent(3).send_bogus_din(DIN_SNOOP, recall.owner, recall.attempt, b, false);

    const uint64_t c = lines.fresh();
    own(env, 4, c, true);
    complete(env, 5, REQ_READ_SHARED, c);
    const Snp forward = env.agent(4).snoops_seen.back();
    env.agent(4).send_bogus_din(DIN_SNOOP_FWD, forward.owner, forward.attempt, c, false);
    env.agent(4).send_bogus_srsp(SRSP_FWD_DONE, forward.owner, forward.attempt, c, false);
    env.run(200);

    complete(env, 33, REQ_READ_NOSNP, a);
    complete(env, 33, REQ_READ_NOSNP, b);
    complete(env, 6, REQ_READ_UNIQUE, c);
    complete(env, 33, REQ_READ_NOSNP, c);
    env.check_irq = false;
}

// directed: memory errors and poison

void test_axi_read_errors(Env& env) {
    Lines lines;
    env.check_irq = false;
    const uint64_t a = lines.fresh();
    env.ddr.force_read_error(a, 2, 1);
    auto both_poisoned = [&env](int agent, int handle) {
        const LineData& data = env.agent(agent).request(handle).received;
        return data.poison[0] && data.poison[1];
    };
    int h = complete(env, 0, REQ_READ_SHARED, a);
    check(env, both_poisoned(0, h), "SLVERR on beat 0 did not poison both beats");

    const uint64_t b = lines.fresh();
    env.ddr.force_read_error(b, 3, 3);
    h = complete(env, 1, REQ_READ_UNIQUE, b);
    check(env, both_poisoned(1, h), "DECERR on both beats did not poison both beats");

    const uint64_t c = lines.fresh();
    env.ddr.force_read_error(c, 2, 2);
    h = complete(env, 32, REQ_READ_NOSNP, c);
    check(env, both_poisoned(32, h), "SLVERR on beat 1 did not poison both beats");

    const uint64_t d = lines.fresh();
    share(env, {2, 3}, d);
    env.ddr.force_read_error(d, 3, 1);
    h = complete(env, 4, REQ_READ_UNIQUE, d);
    check(env, both_poisoned(4, h), "DECERR under invalidations did not poison both beats");

    complete(env, 0, REQ_EVICT, a);
    complete(env, 1, REQ_EVICT, b);
    complete(env, 5, REQ_READ_SHARED, a);
}

void test_axi_write_errors(Env& env) {
    Lines lines;
    env.check_irq = false;
    for (int round = 0; round < 4; ++round) {
        const uint64_t a = lines.fresh();
        own(env, round, a, true);
        env.ddr.force_write_error(a, round % 2 ? 3 : 2);
        complete(env, round, REQ_WRITEBACK_FULL, a);
        const uint64_t b = lines.fresh();
        env.ddr.force_write_error(b, round % 2 ? 2 : 3);
        complete(env, 33, REQ_WRITE_NOSNP, b, partial_write(env, 0xffu, 0x0u));
        complete(env, 8 + round, REQ_READ_SHARED, a);
        complete(env, 34, REQ_READ_NOSNP, b);
    }
    check(env, env.ddr.write_errors == 8, "%d of 8 write errors injected", env.ddr.write_errors);
}

void test_poison_writeback(Env& env) {
    Lines lines;
    const uint64_t a = lines.fresh();
    own(env, 0, a, true);
    env.agent(0).poison_copy(a, 1);
    complete(env, 0, REQ_WRITEBACK_FULL, a);
    const int read = complete(env, 1, REQ_READ_SHARED, a);
    check(env, env.agent(1).request(read).received.poison[1], "poisoned beat read back as good");
    check(env, !env.agent(1).request(read).received.poison[0], "good beat read back poisoned");

    const uint64_t b = lines.fresh();
    own(env, 2, b, false);
    env.agent(2).poison_copy(b, 0);
    complete(env, 2, REQ_WRITEBACK_PARTIAL, b);
    const int nosnp = complete(env, 32, REQ_READ_NOSNP, b);
    check(env, env.agent(32).request(nosnp).received.poison[0], "partial poisoned beat read back "
          "as good");

    const uint64_t c = lines.fresh();
    own(env, 3, c, true);
    env.agent(3).poison_copy(c, 0);
    const int forward = complete(env, 4, REQ_READ_SHARED, c);
    check(env, env.agent(4).request(forward).received.poison[0], "forwarded poison lost");
    complete(env, 33, REQ_READ_NOSNP, c);
}

// directed: review cases

void test_dr04_evict_crosses_forward(Env& env) {
    Lines lines;
    const int ops[] = {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE};
    for (int round = 0; round < 6; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = round, requester = 10 + round;
        own(env, owner, line, false);
        const int evict = start(env, owner, REQ_EVICT, line, after(env, 200));
        const int before = env.model.forwards_no_copy;
        complete(env, requester, ops[round % 3], line);
        expect_state(env, requester, line,
                     ops[round % 3] == REQ_READ_SHARED ? Agent::S : Agent::E);
        check(env, env.model.forwards_no_copy == before + 1, "forward did not meet the Evict");
        wait_done(env, owner, evict);
        complete(env, 32, REQ_READ_NOSNP, line);
    }
}

void test_review_writeback_crosses_forward(Env& env) {
    Lines lines;
    for (int round = 0; round < 4; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = round, requester = 8 + round;
        own(env, owner, line, false);
        env.agent(owner).store(line, 0, {1});
        const int read = start(env, requester, REQ_READ_UNIQUE, line);
        env.run_until([&] { return env.agent(requester).accepted(read); }, 2000,
                      "ReadUnique accepted");
        const int wb = start(env, owner,
                             round % 2 ? REQ_WRITEBACK_PARTIAL : REQ_WRITEBACK_FULL, line);
        wait_done(env, requester, read);
        wait_done(env, owner, wb);
        check(env, env.agent(requester).request(read).received.bytes[0] == 1,
              "requester got %d, not the owner's 1",
              env.agent(requester).request(read).received.bytes[0]);
        check(env, env.agent(owner).request(wb).last_rsp == RSP_COMP,
              "the writeback did not cross the forward");
        complete(env, 32, REQ_READ_NOSNP, line);
    }
}

void test_review_early_compack(Env& env) {
    Lines lines;
    for (int round = 0; round < 4; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = round, requester = 8 + round, reader = 16 + round;
        own(env, owner, line, false);
        env.agent(owner).store(line, 0, {1});
        env.agent(owner).snoop_delay_for_line[line] = 300;
        env.agent(owner).forward_delay_for_line[line] = 0;
        const int read = complete(env, requester, REQ_READ_UNIQUE, line);
        check(env, env.agent(requester).request(read).received.bytes[0] == 1,
              "requester got %d, not the owner's 1",
              env.agent(requester).request(read).received.bytes[0]);
        complete(env, requester, REQ_EVICT, line);
        const int third = complete(env, reader, REQ_READ_SHARED, line);
        check(env, env.agent(reader).request(third).received.bytes[0] == 1,
              "third reader got %d, the dirty copy never reached memory",
              env.agent(reader).request(third).received.bytes[0]);
    }
}

// directed: counterexamples of the protocol models

// the owner's writeback waits while a recall or forward takes its dirty data
void model_wb_crosses(Env& env, int op) {
    Lines lines;
    lines.base_set = 1300 + op;
    for (int round = 0; round < 4; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = 1 + round, requester = 10 + round;
        own(env, owner, line, true);
        const int read = start(env, requester, op, line);
        env.run_until([&] { return env.agent(requester).accepted(read); }, 2000,
                      "request accepted");
        const int wb = start(env, owner, REQ_WRITEBACK_FULL, line);
        wait_done(env, requester, read);
        wait_done(env, owner, wb);
        check(env, env.agent(owner).request(wb).last_rsp == RSP_COMP,
              "the writeback did not meet the snoop");
        complete(env, 33, REQ_READ_NOSNP, line);
    }
}

void test_model_wb_crosses_recall(Env& env) { model_wb_crosses(env, REQ_READ_NOSNP); }

void test_model_wb_crosses_forward(Env& env) { model_wb_crosses(env, REQ_READ_SHARED); }

void test_model_compack_before_forward_answer(Env& env) {
    Lines lines;
    for (int round = 0; round < 4; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = 1 + round, requester = 10 + round;
        own(env, owner, line, true);
        env.agent(owner).snoop_delay_for_line[line] = 250;
        env.agent(owner).forward_delay_for_line[line] = 0;
        complete(env, requester, REQ_READ_SHARED, line);
        check(env, env.agent(owner).din_out.size() == 1, "the dirty copy left before the "
              "CompAck was taken");
        complete(env, 32, REQ_READ_NOSNP, line);
    }
}

// directed: throughput limits seen at the ports

uint64_t evict_burst(Env& env, const std::vector<uint64_t>& lines) {
    const int count = static_cast<int>(lines.size());
    for (int k = 0; k < count; ++k) own(env, k, lines[k], false);
    env.run(100);
    std::vector<int> handles;
    for (int k = 0; k < count; ++k) handles.push_back(start(env, k, REQ_EVICT, lines[k]));
    for (int k = 0; k < count; ++k) wait_done(env, k, handles[k]);
    uint64_t first = ~0ull, last = 0;
    for (int k = 0; k < count; ++k) {
        first = std::min(first, env.agent(k).request(handles[k]).accept_cycle);
        last = std::max(last, env.agent(k).request(handles[k]).done_cycle);
    }
    return last - first;
}

void test_dr10_same_set_burst(Env& env) {
    env.random_arbitration = false;
    std::vector<uint64_t> same, spread;
    for (int k = 0; k < WAYS; ++k) {
        same.push_back(line_in_set(900, k));
        spread.push_back(line_in_set(1000 + k, 0));
    }
    const uint64_t same_span = evict_burst(env, same);
    const uint64_t spread_span = evict_burst(env, spread);
    env.report.info("16 Evicts: one set in %llu cycles, 16 sets in %llu cycles",
                    static_cast<unsigned long long>(same_span),
                    static_cast<unsigned long long>(spread_span));
    check(env, same_span <= spread_span + 4, "same-set burst took %llu cycles against %llu "
          "spread over sets", static_cast<unsigned long long>(same_span),
          static_cast<unsigned long long>(spread_span));
}

void test_dr14_partial_recall(Env& env) {
    static Footprint background;
    background = make_footprint(32, 4, 0, 1200);
    TrafficShape shape;
    shape.coherent_rate = 0.3;
    shape.first_agent = 16;
    shape.noncoherent = false;
    start_traffic(env, background, shape);
    env.run(2000);

    Lines lines;
    lines.base_set = 100;
    for (int round = 0; round < 16; ++round) {
        const uint64_t line = lines.fresh();
        const int owner = round % 8;
        own(env, owner, line, false);
        env.agent(owner).store(line, 3 + round, {0xde, 0xad, 0xbe});
        env.agent(owner).store(line, 40 + round, {0xef, 0x01});
        // answers before memory data in even rounds, after it in odd rounds
        env.agent(owner).snoop_delay_for_line[line] = round % 2 ? 120 : 0;
        complete(env, 32 + round % 2, REQ_READ_NOSNP, line);
        complete(env, 34, REQ_READ_NOSNP, line);
    }
    stop_traffic(env);
    print_stats(env);
}

// random

void random_run(Env& env, uint64_t cycles, bool backpressure, bool errors) {
    static Footprint footprint;
    footprint = make_footprint(64, 8, 16, 10);
    TrafficShape shape;
    answer_delays(env, 10, 8);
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
    start_traffic(env, footprint, shape);
    env.run(cycles);
    env.quiesce(100000);
    print_stats(env);
    if (errors) check_error_registers(env);
}

// few lines, many agents: forwards, invalidations, crossings and non-coherent writes
void random_hot(Env& env, uint64_t cycles) {
    static Footprint footprint;
    footprint = make_footprint(4, 4, 8, 60);
    TrafficShape shape;
    shape.coherent_rate = 0.05;
    shape.noncoherent_rate = 0.05;
    shape.hot_share = 0.7;
    answer_delays(env, 20, 20);
    env.set_axi_stalls(0.2);
    env.ddr.config.jitter = 60;
    start_traffic(env, footprint, shape);
    env.run(cycles);
    env.quiesce(100000);
    print_stats(env);
}

void test_fabric_backpressure(Env& env) {
    static Footprint footprint;
    footprint = make_footprint(32, 8, 16, 20);
    env.set_backpressure(0.02, 12);
    TrafficShape shape;
    start_traffic(env, footprint, shape);
    env.run(20000);
    env.quiesce(100000);
    for (Fabric* fabric : {&env.rsp_fabric, &env.snp_fabric, &env.dout_fabric})
        env.report.info("%s channel: %llu messages, %llu cycles without credit", fabric->name,
                        static_cast<unsigned long long>(fabric->sent),
                        static_cast<unsigned long long>(fabric->zero_credit_cycles));
    print_stats(env);
}

void test_reset_mid_traffic(Env& env) {
    static Footprint footprint;
    footprint = make_footprint(32, 8, 16, 30);
    TrafficShape shape;
    start_traffic(env, footprint, shape);
    for (int round = 0; round < 3; ++round) {
        env.run(3000 + 700 * round);
        env.reset_dut(4 + round * 3, false);
        env.agent(34).send_bogus_srsp(SRSP_INV_ACK, 1, 0, 0, false);
        env.agent(35).send_bogus_din(DIN_WRITE, 1, 0, 0, false);
        env.apb_read(0x010);
        env.wait_init();
        check(env, env.apb.slverr == 0, "APB error after reset");
    }
    env.run(3000);
    env.quiesce(100000);
    check(env, env.apb.done == 3, "%d of 3 APB reads done", env.apb.done);
    print_stats(env);
}

// Requests that receive a line of data from the home, completed per cycle over a window,
// beside the home's data-out lines per cycle. CleanUnique and reads served by a forward
// move no data through the home, so they do not count.
struct Rate {
    double line_requests = 0.0;
    double dout_lines = 0.0;
    uint64_t start_cycle = 0;
    uint64_t end_cycle = 0;
    int retries = 0;  // Retry responses in the window
};

Rate line_rate(Env& env, uint64_t window) {
    Rate rate;
    rate.start_cycle = env.now;
    const uint64_t dout_start = env.dout_lines;
    const int retries_start = env.model.retries[CLASS_READ] + env.model.retries[CLASS_WRITEBACK];
    env.run(window);
    rate.end_cycle = env.now;
    const uint64_t dout_end = env.dout_lines;
    rate.retries =
        env.model.retries[CLASS_READ] + env.model.retries[CLASS_WRITEBACK] - retries_start;
    env.run(600);
    int lines = 0;
    for (uint64_t cycle : env.model.home_lines)
        if (cycle >= rate.start_cycle && cycle < rate.end_cycle) ++lines;
    rate.line_requests = static_cast<double>(lines) / static_cast<double>(window);
    rate.dout_lines = static_cast<double>(dout_end - dout_start) / static_cast<double>(window);
    return rate;
}

// Every coherent agent works on its own lines, one in each of 64 sets, so each set holds
// 32 lines for 16 ways and misses keep the victim engine and memory reads busy.
void throughput_traffic(Env& env) {
    static std::vector<std::vector<uint64_t>> own_lines;
    own_lines.assign(COHERENT_AGENTS, {});
    for (int s = 0; s < 64; ++s)
        for (int agent = 0; agent < COHERENT_AGENTS; ++agent)
            own_lines[agent].push_back(line_in_set((40 + s * 29) % SETS, agent));
    answer_delays(env, 2, 2);
    for (int agent = 0; agent < COHERENT_AGENTS; ++agent) {
        Traffic& traffic = env.agent(agent).traffic;
        traffic.enabled = true;
        traffic.lines = &own_lines[agent];
        traffic.hot = nullptr;
        traffic.rate = 1.0;
        traffic.max_outstanding = 6;
        traffic.capacity = 48;
    }
    env.run(4000);
}

void test_throughput(Env& env) {
    throughput_traffic(env);
    const int victims_before = env.model.victims;
    restart_tracker_profile();
    const Rate rate = line_rate(env, 20000);
    print_tracker_profile("random_throughput");
    std::printf("throughput: %.3f line requests per cycle with data from the home (target "
                "%.2f), %.3f data-out lines per cycle, %d victims\n", rate.line_requests,
                THROUGHPUT_TARGET, rate.dout_lines, env.model.victims - victims_before);
    check(env, rate.line_requests >= THROUGHPUT_TARGET, "throughput %.3f line requests per "
          "cycle is below the target of %.2f", rate.line_requests, THROUGHPUT_TARGET);
    env.quiesce(100000);
    print_stats(env);
}

// Lines drawn uniformly over every set of the slice. Each agent has more lines of its
// own than its L2 model holds, so it writes back and evicts as it goes, and every agent
// also draws from one pool of shared lines for forwards and invalidations.
constexpr int UNIFORM_OWN_LINES = 160;
constexpr int UNIFORM_SHARED_LINES = 256;
constexpr int UNIFORM_CAPACITY = 48;
constexpr double UNIFORM_RETRY_LIMIT = 5.0;  // our own limit, per 100 completed requests

using RowCounts = std::map<std::string, int>;

int rows_matching(const RowCounts& rows, const std::vector<std::string>& prefixes) {
    int count = 0;
    for (auto& [row, number] : rows)
        for (const std::string& prefix : prefixes)
            if (row.compare(0, prefix.size(), prefix) == 0) count += number;
    return count;
}

void test_throughput_uniform(Env& env) {
    static std::vector<std::vector<uint64_t>> own_lines;
    static std::vector<uint64_t> shared;
    std::set<uint64_t> taken;
    auto draw = [&env, &taken] {
        for (;;) {
            const uint64_t line = line_in_set(env.rng.range(0, SETS - 1), env.rng.range(0, 63));
            if (taken.insert(line).second) return line;
        }
    };
    own_lines.assign(COHERENT_AGENTS, {});
    shared.clear();
    for (int k = 0; k < UNIFORM_SHARED_LINES; ++k) shared.push_back(draw());
    for (int agent = 0; agent < COHERENT_AGENTS; ++agent)
        for (int k = 0; k < UNIFORM_OWN_LINES; ++k) own_lines[agent].push_back(draw());

    answer_delays(env, 2, 2);
    for (int agent = 0; agent < COHERENT_AGENTS; ++agent) {
        Traffic& traffic = env.agent(agent).traffic;
        traffic.enabled = true;
        traffic.lines = &own_lines[agent];
        traffic.hot = &shared;
        traffic.hot_share = 0.2;
        traffic.rate = 1.0;
        traffic.max_outstanding = 6;
        traffic.capacity = UNIFORM_CAPACITY;
    }
    env.run(4000);

    const int victims_before = env.model.victims;
    const auto rows_before = env.model.rows;
    restart_tracker_profile();
    const Rate rate = line_rate(env, 20000);
    print_tracker_profile("random_throughput_uniform");
    auto window = [&](const std::vector<std::string>& prefixes) {
        return rows_matching(env.model.rows, prefixes) - rows_matching(rows_before, prefixes);
    };
    const int forwards =
        window({"ReadShared/O/other", "ReadUnique/O/other", "CleanUnique/O/other"});
    const int invalidations = window({"ReadUnique/S/R-in-P/others",
                                      "ReadUnique/S/R-not-in-P/others",
                                      "CleanUnique/S/R-in-P/others"});
    const int clean_uniques = window({"CleanUnique/"});
    const int writebacks = window({"WriteBackFull/O", "WriteBackPartial/O"});
    const int evicts = window({"Evict/"});
    std::printf("random_throughput_uniform: %.3f line requests per cycle with data from the "
                "home, %.3f data-out lines per cycle, %d victims, %d forwards, "
                "%d invalidating lookups, %d CleanUnique, %d writebacks, %d Evicts\n",
                rate.line_requests, rate.dout_lines,
                env.model.victims - victims_before, forwards, invalidations, clean_uniques,
                writebacks, evicts);
    check(env, rate.line_requests >= THROUGHPUT_TARGET, "throughput %.3f line requests per "
          "cycle is below the target of %.2f", rate.line_requests, THROUGHPUT_TARGET);
    check(env, forwards > 0 && invalidations > 0 && clean_uniques > 0 && writebacks > 0 &&
                   evicts > 0,
          "the traffic missed a kind of request: %d forwards, %d invalidating lookups, %d "
          "CleanUnique, %d writebacks, %d Evicts", forwards, invalidations, clean_uniques,
          writebacks, evicts);

    // completions of every kind in the window, and retries per 100 of them
    const uint64_t window_cycles = rate.end_cycle - rate.start_cycle;
    std::map<int, int> by_op;
    int completed = 0;
    for (const auto& done : env.model.completions)
        if (done.cycle >= rate.start_cycle && done.cycle < rate.end_cycle) {
            ++by_op[done.op];
            ++completed;
        }
    std::string kinds;
    for (auto [op, count] : by_op) {
        char text[80];
        std::snprintf(text, sizeof text, "%s%s %.3f", kinds.empty() ? "" : ", ", req_op_name(op),
                      static_cast<double>(count) / static_cast<double>(window_cycles));
        kinds += text;
    }
    const double retries_per_100 =
        completed ? 100.0 * rate.retries / completed : 0.0;
    std::printf("random_throughput_uniform: %.3f completed requests per cycle (%s), %d retries, "
                "%.2f retries per 100 completed requests (limit %.0f)\n",
                static_cast<double>(completed) / static_cast<double>(window_cycles),
                kinds.c_str(), rate.retries, retries_per_100, UNIFORM_RETRY_LIMIT);
    check(env, completed > 0, "no request completed in the measurement window");
    check(env, retries_per_100 <= UNIFORM_RETRY_LIMIT, "%.2f retries per 100 completed "
          "requests (%d retries, %d completed) is above the limit of %.0f", retries_per_100,
          rate.retries, completed, UNIFORM_RETRY_LIMIT);
    env.quiesce(100000);
    print_stats(env);
}

void test_random_flips(Env& env) {
    env.check_irq = false;
    flip_plans.clock = &env.now;
    throughput_traffic(env);
    const Rate clean = line_rate(env, 15000);
    ram_flips.enabled = true;
    const Rate flipped = line_rate(env, 15000);
    ram_flips.enabled = false;
    std::printf("throughput with one flip per 1000 RAM reads: %.3f against %.3f without, "
                "%llu flips in %llu reads, %d victims\n", flipped.line_requests,
                clean.line_requests, static_cast<unsigned long long>(ram_flips.flips),
                static_cast<unsigned long long>(ram_flips.reads), env.model.victims);
    check(env, ram_flips.reads > 0 && ram_flips.flips > 0, "the RAM models never called the "
          "flip hook");
    check(env, flipped.line_requests >= 0.95 * clean.line_requests,
          "throughput loss %.1f%% with flips, the limit is 5%%",
          100.0 * (1.0 - flipped.line_requests / clean.line_requests));
    env.quiesce(100000);
    print_stats(env);
}

// A ReadUnique's CompAck is held while an unsupported atomic and another ReadUnique
// queue on its line. Whether the line block or the tracker waits for the CompAck, the
// atomic must not be answered, and the second ReadUnique must not forward to the first
// requester, before that CompAck is sent.
void test_line_block_holds_line(Env& env) {
    Lines lines;
    lines.base_set = 700;
    for (int round = 0; round < 4; ++round) {
        const uint64_t line = lines.fresh();
        const int first = 1 + round, second = 10 + round, third = 20 + round;
        Agent& holder = env.agent(first);
        holder.ack_delay_min = holder.ack_delay_max = 200 + 40 * round;
        const int read = start(env, first, REQ_READ_UNIQUE, line);
        env.run_until([&] { return holder.request(read).got_data; }, 4000,
                      "the first ReadUnique's data");
        holder.ack_delay_min = 0;
        holder.ack_delay_max = 2;

        const int unsupported = start(env, second, REQ_ATOMIC, line,
                                      steps::amo(13 + round % 3, true, round % 2, 0, 1));
        const int taker = start(env, third, REQ_READ_UNIQUE, line);
        const size_t snoops_before = holder.snoops_seen.size();
        uint64_t snoop_cycle = 0;
        env.run_until(
            [&] {
                if (!snoop_cycle && holder.snoops_seen.size() > snoops_before)
                    snoop_cycle = env.now;
                return env.agent(second).done(unsupported) && env.agent(third).done(taker);
            },
            6000, "the atomic and the second ReadUnique");

        const uint64_t ack_cycle = holder.request(read).done_cycle;
        const auto& atomic = env.agent(second).request(unsupported);
        check(env, atomic.status == STATUS_ERROR, "round %d: the unsupported atomic completed "
              "with status %d", round, atomic.status);
        check(env, atomic.done_cycle > ack_cycle, "round %d: the unsupported atomic was "
              "answered at cycle %llu, before the CompAck ahead of it left at %llu", round,
              static_cast<unsigned long long>(atomic.done_cycle),
              static_cast<unsigned long long>(ack_cycle));
        check(env, snoop_cycle > ack_cycle, "round %d: the first requester was snooped at "
              "cycle %llu, before its CompAck left at %llu", round,
              static_cast<unsigned long long>(snoop_cycle),
              static_cast<unsigned long long>(ack_cycle));
        expect_state(env, first, line, State::I);
        expect_state(env, third, line, State::E);
    }
}

// With every line block free, the data or Comp of a ReadShared, ReadUnique or
// CleanUnique that the home sends itself carries a line block's home ID, and a
// ReadNoSnp's data carries its tracker's.
void test_line_block_taken(Env& env) {
    Lines lines;
    lines.base_set = 760;
    const int ops[] = {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_NOSNP};
    for (int round = 0; round < 6; ++round) {
        const int op = ops[round % 3];
        const int agent = op == REQ_READ_NOSNP ? 32 + round % 4 : round;
        const uint64_t line = lines.fresh();
        const auto& request = env.agent(agent).request(complete(env, agent, op, line));
        env.quiesce();
        if (op == REQ_READ_NOSNP)
            check(env, request.home_id >= 0 && request.home_id < TRACKERS, "round %d: ReadNoSnp "
                  "data carried home ID %d, not a tracker's", round, request.home_id);
        else
            check(env, is_line_block(request.home_id), "round %d: %s data carried home ID %d, "
                  "not a line block's, with every line block free", round, req_op_name(op),
                  request.home_id);
    }
    const uint64_t shared = lines.fresh();
    share(env, {6, 7}, shared);
    env.quiesce();
    const auto& upgrade = env.agent(6).request(complete(env, 6, REQ_CLEAN_UNIQUE, shared));
    check(env, upgrade.last_rsp == RSP_COMP, "CleanUnique of a sharer completed with %s",
          rsp_op_name(upgrade.last_rsp));
    check(env, is_line_block(upgrade.home_id), "CleanUnique Comp carried home ID %d, not a line "
          "block's", upgrade.home_id);
}

// Writes pile up in the memory port while W is stalled nine cycles in ten, so its write
// buffer runs full and its reservation must follow the beats that really leave.
void test_axi_w_stall_writes(Env& env) {
    env.ddr.config.w_stall = 0.9;
    Lines lines;
    lines.base_set = 1300;
    std::vector<std::pair<int, int>> writes;
    std::vector<uint64_t> written;
    for (int round = 0; round < 3; ++round) {
        for (int agent = 0; agent < 8; ++agent) {
            written.push_back(lines.fresh());
            own(env, agent, written.back(), true);
        }
    }
    for (int round = 0; round < 3; ++round) {
        for (int agent = 32; agent < AGENTS; ++agent) {
            written.push_back(lines.fresh());
            writes.push_back({agent, start(env, agent, REQ_WRITE_NOSNP, written.back(),
                                           partial_write(env, 0xffffffffu, 0xffffffffu))});
        }
        for (int agent = 0; agent < 8; ++agent)
            writes.push_back({agent, start(env, agent, REQ_WRITEBACK_FULL, written[round * 8 + agent])});
    }
    for (auto [agent, handle] : writes) wait_done(env, agent, handle, 20000);
    env.ddr.config.w_stall = 0.0;
    env.quiesce(100000);
    // the model checks that every line reads back as written
    for (uint64_t line : written) complete(env, 33, REQ_READ_NOSNP, line);
}

std::vector<TestCase> build_registry() {
    std::vector<TestCase> list = {
        {"reset_init", 1, 20000, test_reset_init},
        {"rows_read_shared", 1, 20000, test_rows_read_shared},
        {"line_block_holds_line", 1, 40000, test_line_block_holds_line},
        {"line_block_taken", 1, 40000, test_line_block_taken},
        {"axi_w_stall_writes", 1, 200000, test_axi_w_stall_writes},
        {"rows_read_unique", 1, 20000, test_rows_read_unique},
        {"rows_clean_unique", 1, 20000, test_rows_clean_unique},
        {"rows_writeback", 1, 20000, test_rows_writeback},
        {"rows_noncoherent", 1, 20000, test_rows_noncoherent},
        {"order_same_line", 1, 60000, test_order_same_line},
        {"order_same_set", 1, 60000, test_order_same_set},
        {"dr05_write_after_write", 1, 40000, test_dr05_write_order},
        {"dr05_read_after_write", 1, 40000, test_dr05_read_after_write},
        {"dr05_read_behind_two_writes", 1, 40000, test_dr05_read_behind_two_writes},
        {"parity_request", 1, 40000, test_parity_request},
        {"parity_answers", 1, 60000, test_parity_answers},
        {"parity_data_in", 1, 10000, test_parity_data_in},
        {"dr07_reserve", 1, 60000, test_credit_exhaustion},
        {"credit_grant_order", 1, 40000, test_credit_grant_order},
        {"completion_order_backpressure", 1, 20000, test_late_completion},
        {"credit_misuse", 1, 20000, test_credit_misuse},
        {"snoop_unexpected", 1, 60000, test_snoop_unexpected},
        {"axi_read_errors", 1, 20000, test_axi_read_errors},
        {"axi_write_errors", 1, 20000, test_axi_write_errors},
        {"poison_writeback", 1, 20000, test_poison_writeback},
        {"dr04_evict_crosses_forward", 1, 20000, test_dr04_evict_crosses_forward},
        {"review_writeback_crosses_forward", 1, 20000, test_review_writeback_crosses_forward},
        {"review_compack_before_dirty_copy", 1, 20000, test_review_early_compack},
        {"dr10_same_set_burst", 1, 20000, test_dr10_same_set_burst},
        {"test_model_wb_crosses_recall", 1, 20000, test_model_wb_crosses_recall},
        {"test_model_wb_crosses_forward", 1, 20000, test_model_wb_crosses_forward},
        {"test_model_compack_before_forward_answer", 1, 20000,
         test_model_compack_before_forward_answer},
        {"dr14_partial_recall_merge", 1, 40000, test_dr14_partial_recall},
        {"fabric_backpressure", 1, 150000, test_fabric_backpressure},
        {"reset_mid_traffic", 1, 150000, test_reset_mid_traffic},
        {"random_throughput", 1, 150000, test_throughput},
        {"random_throughput_uniform", 1, 150000, test_throughput_uniform},
        {"random_flips", 1, 150000, test_random_flips},
    };
    for (auto& test : victim_tests()) list.push_back(test);
    for (uint64_t seed : {1, 2, 3, 4})
        list.push_back({"random_mix." + std::to_string(seed), seed, 400000,
                        [](Env& env) { random_run(env, 80000, false, false); }});
    for (uint64_t seed : {1, 2, 3, 4})
        list.push_back({"random_backpressure." + std::to_string(seed), seed, 500000,
                        [](Env& env) { random_run(env, 80000, true, false); }});
    for (uint64_t seed : {1, 2, 3})
        list.push_back({"random_errors." + std::to_string(seed), seed, 500000,
                        [](Env& env) { random_run(env, 60000, true, true); }});
    for (uint64_t seed : {1, 2})
        list.push_back({"random_hot." + std::to_string(seed), seed, 400000,
                        [](Env& env) { random_hot(env, 60000); }});
    add_atomic_tests(list);
    add_sync_tests(list);
    add_reduce_tests(list);
    for (const TestCase& test : ras_tests()) list.push_back(test);
    for (const TestCase& test : fault_tests()) list.push_back(test);
    for (const TestCase& test : snoop_queue_tests()) list.push_back(test);
    for (const TestCase& test : snoop_recovery_tests()) list.push_back(test);
    for (const TestCase& test : coverage_tests()) list.push_back(test);
    for (const TestCase& test : sync_load_tests()) list.push_back(test);
    for (const TestCase& test : reduce_load_tests()) list.push_back(test);
    for (const TestCase& test : reduce_rd_tests()) list.push_back(test);
    for (const TestCase& test : directed_tests("")) list.push_back(test);
    return list;
}

}  // namespace

const std::vector<TestCase>& all_tests() {
#if defined(LHN_BUILD_LHN128)
    static const std::vector<TestCase> registry = lhn128_tests();
#elif defined(LHN_BUILD_LAYOUT)
    static const std::vector<TestCase> registry = layout_tests(build_registry());
#else
    static const std::vector<TestCase> registry = build_registry();
#endif
    return registry;
}

}  // namespace lhn
