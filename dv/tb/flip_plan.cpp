#include "flip_plan.h"

namespace lhn {

FlipPlans flip_plans;

namespace {

// Both bits of an entry go in its middle, which lies inside the entry whether the pLRU
// field sits below or above the entries.
void place_bits(FlipPlan& plan, int width) {
    plan.width = width;
    const int entry_bits = (width - DIR_PLRU_BITS) / WAYS;
    for (int entry : plan.entries) {
        const int base = entry * entry_bits + DIR_PLRU_BITS;
        plan.bits.push_back(base + 9);
        plan.bits.push_back(base + entry_bits / 2 + 3);
    }
}

}  // namespace

// A call for the same word in the same cycle as the last one continues that read, which
// the RAM model only does after a flip. Without a plan it closes the read, so random
// flips stay at one per read.
int planned_flip(int ram_id, int addr, int width) {
    FlipPlans& state = flip_plans;
    if (!state.clock) return NOT_PLANNED;
    const uint64_t now = *state.clock;
    const bool again = state.have_last && state.last_ram == ram_id &&
                       state.last_addr == addr && state.last_cycle == now;
    state.have_last = true;
    state.last_ram = ram_id;
    state.last_addr = addr;
    state.last_cycle = now;

    if (!state.plans.empty()) {
        FlipPlan& plan = state.plans.front();
        if (plan.ram == ram_id && (plan.addr == addr || (plan.addr < 0 && !again)) &&
            (!again || plan.next > 0)) {
            plan.addr = addr;
            plan.width = width;
            if (plan.bits.empty()) place_bits(plan, width);
            plan.cycles.push_back(now);
            const int bit = plan.bits[plan.next++];
            if (plan.done()) {
                state.finished.push_back(plan);
                state.plans.pop_front();
            }
            return bit;
        }
    }
    return again ? -1 : NOT_PLANNED;
}

}  // namespace lhn
