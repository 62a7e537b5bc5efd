// Test registry
#pragma once

#include <functional>
#include <string>
#include <vector>

namespace lhn {

class Env;

struct TestCase {
    std::string name;
    uint64_t seed = 1;
    uint64_t budget = 100000;
    std::function<void(Env&)> body;
    bool fp_record = false;  // writes the FP atomics it executes for fp_check.py
};

// far atomics and the atomic line cache, in tests_atomic.cpp
void add_atomic_tests(std::vector<TestCase>& list);
// barrier and queue-lock requests, in tests_sync.cpp
void add_sync_tests(std::vector<TestCase>& list);
// line reductions, in tests_reduce.cpp
void add_reduce_tests(std::vector<TestCase>& list);
// victim engine and broadcast sets, in tests_victim.cpp
std::vector<TestCase> victim_tests();
// suites of the other builds, each in a file of its own
std::vector<TestCase> lhn128_tests();
std::vector<TestCase> layout_tests(const std::vector<TestCase>& lhn36);

const std::vector<TestCase>& all_tests();

// registers, timeouts, resends, quarantine, watchdog and scrubber
std::vector<TestCase> ras_tests();
void check_error_registers(Env& env);

// snoop fan-out under backpressure, quiet counters, line-buffer and line-cache RAM errors
std::vector<TestCase> fault_tests();

// resends queued behind withheld snoop credits when a quarantine settles their job
std::vector<TestCase> snoop_queue_tests();

// snoop-data beats and FwdDone answers dropped for parity, in tests_snoop_recovery.cpp
std::vector<TestCase> snoop_recovery_tests();

// stimulus for code the other suites leave unreached, in tests_coverage.cpp
std::vector<TestCase> coverage_tests();

// lock and barrier workloads and the sync targets, in tests_sync_load.cpp
std::vector<TestCase> sync_load_tests();

// sync forwarding and snoop answer cases, in tests_directed.cpp, with the suite's prefix
// on every name
std::vector<TestCase> directed_tests(const std::string& prefix);

// line reduction workloads and targets, in tests_reduce_load.cpp
std::vector<TestCase> reduce_load_tests();
// line reductions against the design review cases and recovery, in tests_reduce_rd.cpp
std::vector<TestCase> reduce_rd_tests();

}  // namespace lhn
