#include "ram_flip.h"

#include "flip_plan.h"

namespace lhn {
RamFlips ram_flips;
}

// Called by the RAM models on every read; the answer is the bit to flip, or -1.
extern "C" int lhn_ram_flip(int ram_id, int addr, int width) {
    if (lhn::ram_flips.on_call) lhn::ram_flips.on_call(ram_id, addr, width);
    const int planned = lhn::planned_flip(ram_id, addr, width);
    if (planned != lhn::NOT_PLANNED) return planned;
    (void)addr;
    lhn::RamFlips& flips = lhn::ram_flips;
    ++flips.reads;
    if (!flips.targets.empty()) {
        const lhn::RamFlips::Target target = flips.targets.front();
        if (ram_id >= target.ram_first && ram_id <= target.ram_last &&
            (target.addr < 0 || target.addr == addr) && target.bit < width) {
            flips.targets.pop_front();
            flips.applied.push_back({ram_id, addr, target.bit, width});
            return target.bit;
        }
    }
    if (!flips.enabled || width <= 0 || !flips.rng.chance(flips.rate)) return -1;
    ++flips.flips;
    if (ram_id >= 0 && ram_id < 16) ++flips.per_ram[ram_id];
    return flips.rng.range(0, width - 1);
}
