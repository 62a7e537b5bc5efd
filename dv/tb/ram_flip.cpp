#include "ram_flip.h"

namespace lhn {
RamFlips ram_flips;
}

namespace {

// Both bits of an entry go in its middle, which lies inside the entry whether the pLRU
// field sits below or above the entries.
void place_bits(lhn::FlipPlan& plan, int width) {
    plan.width = width;
    const int entry_bits = (width - lhn::DIR_PLRU_BITS) / lhn::WAYS;
    for (int entry : plan.entries) {
        const int base = entry * entry_bits + lhn::DIR_PLRU_BITS;
        plan.bits.push_back(base + 9);
        plan.bits.push_back(base + entry_bits / 2 + 3);
    }
}

}  // namespace

// Called by the RAM models on every read; the answer is the bit to flip, or -1.
extern "C" int lhn_ram_flip(int ram_id, int addr, int width) {
    lhn::RamFlips& flips = lhn::ram_flips;
    const uint64_t now = flips.clock ? *flips.clock : 0;
    const bool again = flips.answered && flips.last_ram == ram_id && flips.last_addr == addr &&
                       flips.last_cycle == now;
    flips.answered = false;
    flips.last_ram = ram_id;
    flips.last_addr = addr;
    flips.last_cycle = now;
    if (!again) ++flips.reads;

    if (!flips.plans.empty()) {
        lhn::FlipPlan& plan = flips.plans.front();
        if (plan.ram == ram_id && plan.addr == addr && (!again || plan.next > 0)) {
            if (plan.bits.empty()) place_bits(plan, width);
            plan.cycles.push_back(now);
            flips.answered = true;
            const int bit = plan.bits[plan.next++];
            if (plan.done()) {
                flips.finished.push_back(plan);
                flips.plans.pop_front();
            }
            return bit;
        }
    }
    // one random flip per read at most
    if (again || !flips.enabled || width <= 0 || !flips.rng.chance(flips.rate)) return -1;
    ++flips.flips;
    if (ram_id >= 0 && ram_id < 16) ++flips.per_ram[ram_id];
    flips.answered = true;
    return flips.rng.range(0, width - 1);
}
