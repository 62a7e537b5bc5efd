// Presence sets of the home model, with the lhn128 pointer and coarse format
#pragma once

#include "msg.h"

namespace lhn {

using AgentSet = unsigned __int128;

inline AgentSet agent_bit(int agent) { return AgentSet(1) << agent; }

constexpr int PRESENCE_POINTER_COUNT = 4;
constexpr int GROUP_AGENTS = 8;

inline int agent_count(AgentSet set) {
    return __builtin_popcountll(static_cast<uint64_t>(set)) +
           __builtin_popcountll(static_cast<uint64_t>(set >> 64));
}

inline AgentSet group_agents(int group) {
    return static_cast<AgentSet>(0xffu) << (group * GROUP_AGENTS);
}

// every agent of every group that holds one of the set
inline AgentSet expand_groups(AgentSet set) {
    AgentSet wide = 0;
    for (int group = 0; group < AGENTS / GROUP_AGENTS; ++group)
        if (set & group_agents(group)) wide |= group_agents(group);
    return wide;
}

// The model keeps a coarse entry as the agents of its set groups, so membership and the
// snoop targets read the same way in both formats.
inline void add_sharer(AgentSet& presence, bool& coarse, int agent) {
    const AgentSet next = presence | agent_bit(agent);
    if (PRESENCE_POINTERS && !coarse && agent_count(next) > PRESENCE_POINTER_COUNT) {
        coarse = true;
        presence = expand_groups(next);
        return;
    }
    presence = coarse ? presence | expand_groups(agent_bit(agent)) : next;
}

// an Evict leaves a group bit set, because other agents of the group may hold copies
inline void remove_sharer(AgentSet& presence, bool coarse, int agent) {
    if (!coarse) presence &= ~agent_bit(agent);
}

inline std::string agent_list(AgentSet set) {
    std::string text;
    for (int agent = 0; agent < AGENTS; ++agent)
        if (set & agent_bit(agent)) text += (text.empty() ? "" : ",") + std::to_string(agent);
    return text.empty() ? "-" : text;
}

}  // namespace lhn
