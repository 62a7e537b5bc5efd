// Random and planned bit flips for the RAM models' read hook
#pragma once

#include <cstdint>
#include <deque>
#include <vector>

#include "common.h"

namespace lhn {

// Bits to flip in one word on its next read. The RAM model asks the hook again after
// every flip of a read, so all bits of a plan land in one read if the model allows it.
struct FlipPlan {
    int ram = 0;
    int addr = 0;
    std::vector<int> bits;       // empty: filled from entry positions once the width is known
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

struct RamFlips {
    bool enabled = false;
    double rate = 0.001;  // per read
    Rng rng{0x5eed};
    uint64_t reads = 0;
    uint64_t flips = 0;
    uint64_t per_ram[16] = {};
    const uint64_t* clock = nullptr;
    // the last call gave a bit; a call for the same word in the same cycle continues
    // that read
    bool answered = false;
    int last_ram = -1, last_addr = -1;
    uint64_t last_cycle = 0;
    std::deque<FlipPlan> plans;
    std::vector<FlipPlan> finished;
};

extern RamFlips ram_flips;

// directory geometry as the flip tests see it
constexpr int DIR_RAM_FIRST = 0;
constexpr int DIR_BANKS = 4;
constexpr int DIR_PLRU_BITS = 21;  // 15 pLRU bits and their SECDED code

}  // namespace lhn
