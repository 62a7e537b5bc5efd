// Patrol scrubber wrap and other cases the directed and random suites do not reach
#include "test_steps.h"

namespace lhn {

namespace {

using namespace steps;

unsigned long long wide(uint64_t value) { return static_cast<unsigned long long>(value); }

constexpr uint64_t SCRUB_INTERVAL_MIN = 16;
constexpr uint32_t SCRUB_PASS = 1u << 31;
constexpr uint32_t SCRUB_SET_MASK = 0x7ffu;

// A whole pass of the patrol scrubber with SCRUB_INTERVAL at 1, which acts as 16. No
// lookup competes for the directory, so the scrubs come one interval apart and the pass
// must end within twice its nominal time. The next-set field then wraps to set 0.
void test_scrub_full_pass(Env& env) {
    Lines lines;
    std::vector<uint64_t> owned;
    for (int agent = 0; agent < 4; ++agent) {
        owned.push_back(lines.fresh());
        own(env, agent, owned.back(), agent % 2);
    }
    env.quiesce();
    env.regs.set_dont_care(REG_SCRUB_STATUS, SCRUB_PASS | SCRUB_SET_MASK);

    reg_write(env, REG_SCRUB_INTERVAL, 1);
    reg_write(env, REG_CTRL, 1);
    const uint64_t start = env.now;
    const uint64_t nominal = SETS * SCRUB_INTERVAL_MIN;

    // shortly before a pass can have ended at the minimum interval
    env.run(nominal - 40 * SCRUB_INTERVAL_MIN);
    uint32_t status = reg_read(env, REG_SCRUB_STATUS);
    uint64_t elapsed = env.now - start;
    check(env, (status & SCRUB_PASS) == 0, "SCRUB_STATUS reports a full pass after %llu cycles, "
          "a pass at the minimum interval takes %llu", wide(elapsed), wide(nominal));
    check(env, (status & SCRUB_SET_MASK) <= elapsed / SCRUB_INTERVAL_MIN + 1,
          "scrubber at set %u after %llu cycles, faster than one set per %llu cycles",
          status & SCRUB_SET_MASK, wide(elapsed), wide(SCRUB_INTERVAL_MIN));

    // then every few hundred cycles until the pass is reported
    constexpr uint64_t STEP = 256;
    while ((status & SCRUB_PASS) == 0 && env.now - start < 2 * nominal) {
        env.run(STEP);
        status = reg_read(env, REG_SCRUB_STATUS);
    }
    elapsed = env.now - start;
    check(env, (status & SCRUB_PASS) != 0, "no full scrub pass reported after %llu cycles",
          wide(elapsed));
    check(env, elapsed >= nominal, "full scrub pass reported after %llu cycles, under %llu",
          wide(elapsed), wide(nominal));
    check(env, (status & SCRUB_SET_MASK) <= (STEP + 64) / SCRUB_INTERVAL_MIN,
          "scrubber at set %u right after its pass, expected it to restart from set 0",
          status & SCRUB_SET_MASK);

    // the pass completed flag stays set, and scrubbing changed no entry
    reg_write(env, REG_CTRL, 0);
    env.run(4 * SCRUB_INTERVAL_MIN);
    check(env, (reg_read(env, REG_SCRUB_STATUS) & SCRUB_PASS) != 0,
          "the full-pass bit of SCRUB_STATUS cleared with the scrubber stopped");
    expect_registers(env, "after the scrub pass");
    for (size_t k = 0; k < owned.size(); ++k)
        complete(env, 8 + static_cast<int>(k), REQ_READ_SHARED, owned[k]);
}

}  // namespace

std::vector<TestCase> coverage_tests() {
    return {
        {"scrub_full_pass", 1, 120000, test_scrub_full_pass},
    };
}

}  // namespace lhn
