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

const std::vector<TestCase>& all_tests();

// registers, timeouts, resends, quarantine, watchdog and scrubber
std::vector<TestCase> ras_tests();
void check_error_registers(Env& env);

}  // namespace lhn
