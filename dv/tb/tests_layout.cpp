// Top-level suite of the layout build
#include <algorithm>

#include "reduce_load.h"
#include "sync_load.h"
#include "test_steps.h"

namespace lhn {

namespace {

using namespace steps;

// lhn36 tests that run unchanged on the layout build's sizes
const char* const shared_tests[] = {
    "reset_init",      "rows_read_shared",   "rows_read_unique",      "rows_clean_unique",
    "rows_writeback",  "rows_noncoherent",   "order_same_line",       "order_same_set",
    "dr07_reserve",    "credit_grant_order", "random_mix.1",          "random_mix.2",
    "random_hot.1",    "random_backpressure.1",
    // reductions that fit eight read-class trackers
    "reduce_rd1_victim_w_held", "reduce_rd2_pinned_double_flip",
    "reduce_rd3_scalar_then_reduce_int", "reduce_rd3_reduce_then_scalar_fp64",
    "reduce_rd3_sync_after_reduce", "reduce_flush_while_waiting",
};

// Eight reads fill the share of the 16 trackers that the writeback reserve leaves to the
// read class, so the ninth is retried while eight writebacks are still taken.
void test_reserve(Env& env) {
    Lines lines;
    const int readers = TRACKERS - WB_RESERVE;
    std::vector<uint64_t> dirty;
    for (int k = 0; k < WB_RESERVE; ++k) {
        dirty.push_back(lines.fresh());
        own(env, 16 + k, dirty.back(), true);
    }
    env.run(100);

    // slow memory keeps the reads in their trackers
    env.ddr.config.latency = 1500;
    std::vector<int> reads;
    for (int k = 0; k < readers; ++k)
        reads.push_back(start(env, k, REQ_READ_SHARED, lines.fresh()));
    env.run_until(
        [&] {
            for (int k = 0; k < readers; ++k)
                if (!env.agent(k).accepted(reads[k]) && env.agent(k).request(reads[k]).retries == 0)
                    return false;
            return true;
        },
        1000, "the first reads to be answered or taken");
    env.run(60);
    for (int k = 0; k < readers; ++k)
        check(env, env.agent(k).request(reads[k]).retries == 0,
              "read %d of %d was retried with no other tracker in use", k + 1, readers);

    const int extra = start(env, readers, REQ_READ_SHARED, lines.fresh());
    env.run_until([&] { return env.agent(readers).request(extra).retries > 0; }, 400,
                  "a Retry for the read past the read-class share");

    std::vector<int> writebacks;
    for (int k = 0; k < WB_RESERVE; ++k)
        writebacks.push_back(start(env, 16 + k, REQ_WRITEBACK_FULL, dirty[k]));
    for (int k = 0; k < WB_RESERVE; ++k) wait_done(env, 16 + k, writebacks[k], 1000);
    for (int k = 0; k < WB_RESERVE; ++k)
        check(env, env.agent(16 + k).request(writebacks[k]).retries == 0,
              "writeback %d was retried while the reserve was free", k + 1);

    env.ddr.config.latency = 40;
    for (int k = 0; k < readers; ++k) wait_done(env, k, reads[k], 8000);
    wait_done(env, readers, extra, 8000);
    check(env, env.model.retries[CLASS_WRITEBACK] == 0, "%d writebacks retried",
          env.model.retries[CLASS_WRITEBACK]);
    print_stats(env);
}

}  // namespace

std::vector<TestCase> layout_tests(const std::vector<TestCase>& lhn36) {
    std::vector<TestCase> list;
    for (const char* name : shared_tests) {
        auto found = std::find_if(lhn36.begin(), lhn36.end(),
                                  [&](const TestCase& test) { return test.name == name; });
        if (found == lhn36.end()) throw std::logic_error(std::string("no lhn36 test ") + name);
        TestCase test = *found;
        test.name = "layout_" + test.name;
        list.push_back(test);
    }
    list.push_back({"layout_reserve", 1, 60000, test_reserve});

    // the lhn36 sync workloads park up to 31 waiters, so the table of 16 gets its own sizes
    list.push_back({"layout_sync_table_full", 1, 60000, syncload::table_full});
    list.push_back({"layout_sync_lock_handover", 1, 100000, [](Env& env) {
                        syncload::lock_handover(env, 16, 8, "layout_sync_lock_handover");
                    }});
    list.push_back({"layout_sync_lock_counter_16", 1, 100000,
                    [](Env& env) { syncload::lock_counter(env, 16, 4, false); }});
    list.push_back({"layout_sync_barrier_phases_16", 1, 100000,
                    [](Env& env) { syncload::barrier_phases(env, 16, 12, false); }});

    // 16 reductions at once on eight read-class trackers, so most are retried and resent
    // with their credit
    list.push_back({"layout_reduce_retried", 1, 60000,
                    [](Env& env) { reduce::many_requesters(env, 0, 15, 3, 100); }});
    list.push_back({"layout_reduce_all_reduce_16", 1, 200000,
                    [](Env& env) { reduce::all_reduce(env, 16, 3); }});
    return list;
}

}  // namespace lhn
