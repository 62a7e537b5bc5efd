// Planned bit flips for the RAM models' read hook
#pragma once

#include <cstdint>
#include <deque>
#include <vector>

#include "msg.h"

namespace lhn {

// Bits to flip in one word on its next read. The RAM model asks the hook again after
// every flip of a read, so all bits of a plan land in one read.
struct FlipPlan {
    int ram = 0;
    int addr = 0;                // -1: the next read at any address, then set to it
    std::vector<int> bits;       // empty: filled from entries once the width is known
    std::vector<int> entries;    // directory entries to break with two bits each
    size_t next = 0;
    int width = 0;
    std::vector<uint64_t> cycles;  // cycle of every flip given out
    bool done() const { return !bits.empty() && next == bits.size(); }
    bool one_read() const {
        for (uint64_t cycle : cycles)
            if (cycle != cycles.front()) return false;
        return !cycles.empty();
    }
};

struct FlipPlans {
    const uint64_t* clock = nullptr;
    std::deque<FlipPlan> plans;
    std::vector<FlipPlan> finished;

    // the last call, to tell a further call of the same read from a new read
    bool have_last = false;
    int last_ram = -1, last_addr = -1;
    uint64_t last_cycle = 0;
};

extern FlipPlans flip_plans;

// The hook's answer when no plan applies, so the random flips decide.
constexpr int NOT_PLANNED = -2;

int planned_flip(int ram_id, int addr, int width);

// directory geometry as the flip tests see it
constexpr int DIR_RAM_FIRST = 0;
constexpr int DIR_BANKS = 4;
constexpr int DIR_PLRU_BITS = 21;  // 15 pLRU bits and their SECDED code

}  // namespace lhn
