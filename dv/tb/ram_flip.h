// Random bit flips for the RAM models' read hook
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

#include "common.h"

namespace lhn {

struct RamFlips {
    bool enabled = false;
    double rate = 0.001;  // per read
    Rng rng{0x5eed};
    uint64_t reads = 0;
    uint64_t flips = 0;
    uint64_t per_ram[16] = {};

    // directed flips: the next read of a RAM in [ram_first, ram_last], at addr or any
    // address (-1), gets this bit flipped
    struct Target {
        int ram_first = 0;
        int ram_last = 0;
        int addr = -1;
        int bit = 0;
    };
    std::deque<Target> targets;
    struct Applied {
        int ram;
        int addr;
        int bit;
        int width;
    };
    std::vector<Applied> applied;

    // sees every call of the hook, also the repeat call that follows a flip in one read
    std::function<void(int ram, int addr, int width)> on_call;
};

extern RamFlips ram_flips;

}  // namespace lhn
