// Tracker-lifetime profile, see tracker_profile.h and lhn_tracker_profile.sv
#include "tracker_profile.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <vector>

namespace lhn {
namespace {

constexpr int SLOTS = 64;
constexpr uint64_t NONE = ~0ull;

// event times of one read-class tracker
struct Life {
    bool active = false;
    uint64_t alloc = NONE, head = NONE, first_lookup = NONE, last_lookup = NONE,
             final_lookup = NONE, rd_issue = NONE, rd_last = NONE, send = NONE,
             compack = NONE, retire = NONE, handoff = NONE;
    int replays = 0;
    std::array<int, 4> causes{};
};

enum Phase {
    P_HEAD,
    P_LOOKUP,
    P_REPLAY,
    P_RD_ISSUE,
    P_RD_DATA,
    P_SEND,
    P_NO_READ,
    P_COMPACK,
    P_TO_FREE,
    P_LIFE,
    P_COUNT
};

const char* const PHASE_NAMES[P_COUNT] = {
    "allocation to head of line",
    "head to first lookup",
    "replay wait (first to final lookup)",
    "final lookup to memory read issue",
    "read issue to last memory beat",
    "last memory beat to data send",
    "final lookup to send, no memory read",
    "data send to CompAck",
    "data send to tracker free",
    "tracker lifetime (allocation to free)",
};

struct Profile {
    std::array<Life, SLOTS> trackers;
    std::array<Life, SLOTS> blocks;  // CompAck waits handed to the line-blocking table
    std::array<std::vector<uint64_t>, P_COUNT> samples;
    uint64_t finished = 0, replayed = 0, handed_off = 0;
    std::array<uint64_t, 4> causes{};
    uint64_t first_alloc = NONE, last_free = 0;

    void add(Phase phase, uint64_t from, uint64_t to) {
        if (from != NONE && to != NONE && to >= from) samples[phase].push_back(to - from);
    }

    // A record is complete once its tracker is free and its CompAck, if any, is in.
    void finish(const Life& life) {
        ++finished;
        if (life.replays) ++replayed;
        if (life.handoff != NONE) ++handed_off;
        for (int cause = 1; cause < 4; ++cause) causes[cause] += life.causes[cause];
        if (first_alloc == NONE || life.alloc < first_alloc) first_alloc = life.alloc;
        last_free = std::max(last_free, life.retire);
        add(P_HEAD, life.alloc, life.head);
        add(P_LOOKUP, life.head, life.first_lookup);
        if (life.replays) add(P_REPLAY, life.first_lookup, life.final_lookup);
        if (life.rd_issue != NONE) {
            add(P_RD_ISSUE, life.final_lookup, life.rd_issue);
            add(P_RD_DATA, life.rd_issue, life.rd_last);
            add(P_SEND, life.rd_last, life.send);
        } else {
            add(P_NO_READ, life.final_lookup, life.send);
        }
        add(P_COMPACK, life.send, life.compack);
        add(P_TO_FREE, life.send, life.retire);
        add(P_LIFE, life.alloc, life.retire);
    }

    void clear() {
        for (auto& phase : samples) phase.clear();
        finished = replayed = handed_off = 0;
        causes = {};
        first_alloc = NONE;
        last_free = 0;
        for (Life& life : trackers) life.alloc = life.active ? NONE : life.alloc;
    }
};

Profile profile;

template <typename F>
void each(uint64_t vec, F f) {
    while (vec) {
        const int index = __builtin_ctzll(vec);
        vec &= vec - 1;
        if (index < SLOTS) f(index);
    }
}

}  // namespace

void restart_tracker_profile() { profile.clear(); }

void print_tracker_profile(const char* title) {
    Profile& p = profile;
    uint64_t total_life = 0;
    for (uint64_t value : p.samples[P_LIFE]) total_life += value;
    std::printf("tracker profile, %s: %llu read-class trackers, %llu replayed (%llu busy ways, "
                "%llu victim buffer full, %llu line in victim buffer), %llu handed their "
                "CompAck wait to a line block\n",
                title, static_cast<unsigned long long>(p.finished),
                static_cast<unsigned long long>(p.replayed),
                static_cast<unsigned long long>(p.causes[1]),
                static_cast<unsigned long long>(p.causes[2]),
                static_cast<unsigned long long>(p.causes[3]),
                static_cast<unsigned long long>(p.handed_off));
    if (p.first_alloc != NONE && p.last_free > p.first_alloc)
        std::printf("tracker profile: %.1f read-class trackers held on average\n",
                    static_cast<double>(total_life) /
                        static_cast<double>(p.last_free - p.first_alloc));
    std::printf("tracker profile: %-40s %8s %8s %8s %10s\n", "phase", "count", "mean", "p99",
                "occupancy");
    for (int phase = 0; phase < P_COUNT; ++phase) {
        std::vector<uint64_t> values = p.samples[phase];
        if (values.empty()) {
            std::printf("tracker profile: %-40s %8d %8s %8s %10s\n", PHASE_NAMES[phase], 0, "-",
                        "-", "-");
            continue;
        }
        std::sort(values.begin(), values.end());
        uint64_t sum = 0;
        for (uint64_t value : values) sum += value;
        const size_t rank = (values.size() * 99 + 99) / 100;
        const uint64_t p99 = values[std::min(values.size(), std::max<size_t>(rank, 1)) - 1];
        // share of all tracker-cycles spent in the phase (the CompAck wait in the table
        // holds no tracker, so its share is left out once waits are handed off)
        const bool held = phase != P_COMPACK || p.handed_off == 0;
        char share[16] = "-";
        if (held && total_life && phase != P_LIFE)
            std::snprintf(share, sizeof share, "%.1f%%",
                          100.0 * static_cast<double>(sum) / static_cast<double>(total_life));
        std::printf("tracker profile: %-40s %8zu %8.1f %8llu %10s\n", PHASE_NAMES[phase],
                    values.size(), static_cast<double>(sum) / static_cast<double>(values.size()),
                    static_cast<unsigned long long>(p99), share);
    }
}

}  // namespace lhn

extern "C" void lhn_trk_profile_reset() {
    for (lhn::Life& life : lhn::profile.trackers) life = lhn::Life{};
    for (lhn::Life& life : lhn::profile.blocks) life = lhn::Life{};
}

extern "C" void lhn_trk_profile_cycle(uint64_t now, uint64_t alloc_read, uint64_t head,
                                      uint64_t lookup, uint64_t result, int result_kind,
                                      uint64_t rd_issue, uint64_t rd_last, uint64_t send,
                                      uint64_t compack, uint64_t retire, uint64_t handoff,
                                      int handoff_block, uint64_t release) {
    using namespace lhn;
    Profile& p = profile;
    auto live = [&](int index) -> Life* {
        Life& life = p.trackers[index];
        return life.active ? &life : nullptr;
    };
    each(lookup, [&](int i) {
        if (Life* life = live(i)) {
            if (life->first_lookup == NONE) life->first_lookup = now;
            life->last_lookup = now;
        }
    });
    each(result, [&](int i) {
        if (Life* life = live(i)) {
            if (result_kind == 0) {
                life->final_lookup = life->last_lookup;
            } else {
                ++life->replays;
                ++life->causes[result_kind & 3];
            }
        }
    });
    each(rd_issue, [&](int i) {
        if (Life* life = live(i))
            if (life->rd_issue == NONE) life->rd_issue = now;
    });
    each(rd_last, [&](int i) {
        if (Life* life = live(i)) life->rd_last = now;
    });
    each(send, [&](int i) {
        if (Life* life = live(i))
            if (life->send == NONE) life->send = now;
    });
    each(compack, [&](int i) {
        if (Life* life = live(i)) life->compack = now;
    });
    each(handoff, [&](int i) {
        if (Life* life = live(i)) {
            life->handoff = now;
            if (handoff_block >= 0 && handoff_block < SLOTS) p.blocks[handoff_block] = *life;
        }
    });
    each(retire, [&](int i) {
        if (Life* life = live(i)) {
            life->retire = now;
            if (life->handoff == NONE) {
                if (life->alloc != NONE) p.finish(*life);
            } else {
                // the table's copy completes at its release
                for (Life& block : p.blocks)
                    if (block.active && block.handoff == life->handoff && block.alloc == life->alloc)
                        block.retire = now;
            }
        }
        p.trackers[i] = Life{};
    });
    each(release, [&](int b) {
        Life& block = p.blocks[b];
        if (block.active) {
            block.compack = now - 1;  // the monitor sees the registered release
            if (block.alloc != NONE) p.finish(block);
        }
        block = Life{};
    });
    each(alloc_read, [&](int i) {
        Life& life = p.trackers[i];
        life = Life{};
        life.active = true;
        life.alloc = now;
    });
    each(head, [&](int i) {
        if (Life* life = live(i))
            if (life->head == NONE) life->head = now;
    });
}
