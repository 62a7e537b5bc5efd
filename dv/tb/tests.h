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
};

// victim engine and broadcast sets, in tests_victim.cpp
std::vector<TestCase> victim_tests();

const std::vector<TestCase>& all_tests();

}  // namespace lhn
