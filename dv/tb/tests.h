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

const std::vector<TestCase>& all_tests();

// far atomics and the atomic line cache, in tests_atomic.cpp
void add_atomic_tests(std::vector<TestCase>& list);
// victim engine and broadcast sets, in tests_victim.cpp
std::vector<TestCase> victim_tests();

}  // namespace lhn
