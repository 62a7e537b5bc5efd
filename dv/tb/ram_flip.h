// Random bit flips for the RAM models' read hook
#pragma once

#include <cstdint>

#include "common.h"

namespace lhn {

struct RamFlips {
    bool enabled = false;
    double rate = 0.001;  // per read
    Rng rng{0x5eed};
    uint64_t reads = 0;
    uint64_t flips = 0;
    uint64_t per_ram[16] = {};
};

extern RamFlips ram_flips;

}  // namespace lhn
