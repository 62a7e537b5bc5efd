// Tracker-lifetime profile, see tracker_profile.h and lhn_tracker_profile.sv
#include "tracker_profile.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <deque>
#include <map>
#include <vector>

#include "ddr_model.h"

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

// Every tracker, grouped by what it did: the read classes by whether memory or a
// forward served them, the write classes and atomics by opcode.
enum Kind {
    K_READ_MEMORY,
    K_FORWARD,
    K_CLEAN_UNIQUE,
    K_READ_NOSNP,
    K_WRITEBACK,
    K_EVICT,
    K_WRITE_NOSNP,
    K_ATOMIC,
    K_COUNT
};

const char* const KIND_NAMES[K_COUNT] = {
    "ReadShared/Unique, memory", "read served by forward", "CleanUnique", "ReadNoSnp",
    "WriteBack", "Evict", "WriteNoSnp", "atomic",
};

enum Step {
    S_HEAD,      // allocation to head of line
    S_LOOKUP,    // head to final lookup result
    S_FIRST,     // final result to first response or data send
    S_READ,      // memory read issue to last beat
    S_SNOOP,     // final result to last snoop answer
    S_DATA,      // first response to last write beat
    S_WRITE,     // memory write request to taken by the port
    S_TAIL,      // last of the above to tracker free
    S_LIFE,      // allocation to free
    S_COUNT
};

const char* const STEP_NAMES[S_COUNT] = {"head", "lookup", "to rsp", "mem rd", "snoop",
                                         "wr data", "mem wr", "to free", "life"};

struct ClassLife {
    bool active = false;
    int op = 0;
    bool forward = false, mem_read = false;
    uint64_t alloc = NONE, head = NONE, result = NONE, first = NONE, rd_issue = NONE,
             rd_last = NONE, snoop = NONE, data = NONE, wr_grant = NONE, wr_taken = NONE,
             alc_done = NONE;
};

struct ClassProfile {
    std::array<ClassLife, SLOTS> trackers;
    std::array<std::array<std::vector<uint64_t>, S_COUNT>, K_COUNT> samples;
    uint64_t first_alloc = NONE, last_free = 0;

    static Kind kind_of(const ClassLife& life) {
        switch (life.op) {
            case 0:
            case 1:
                return life.forward && !life.mem_read ? K_FORWARD : K_READ_MEMORY;
            case 2:
                return life.forward ? K_FORWARD : life.mem_read ? K_READ_MEMORY
                                                                : K_CLEAN_UNIQUE;
            case 3:
            case 4:
                return K_WRITEBACK;
            case 5:
                return K_EVICT;
            case 6:
                return K_READ_NOSNP;
            case 7:
                return K_WRITE_NOSNP;
            default:
                return K_ATOMIC;
        }
    }

    void add(Kind kind, Step step, uint64_t from, uint64_t to) {
        if (from != NONE && to != NONE && to >= from) samples[kind][step].push_back(to - from);
    }

    void finish(const ClassLife& life, uint64_t retire) {
        if (life.alloc == NONE) return;
        const Kind kind = kind_of(life);
        if (first_alloc == NONE || life.alloc < first_alloc) first_alloc = life.alloc;
        last_free = std::max(last_free, retire);
        add(kind, S_HEAD, life.alloc, life.head);
        add(kind, S_LOOKUP, life.head, life.result);
        add(kind, S_FIRST, life.result, life.first);
        add(kind, S_READ, life.rd_issue, life.rd_last);
        add(kind, S_SNOOP, life.result, life.snoop);
        add(kind, S_DATA, life.first, life.data);
        add(kind, S_WRITE, life.wr_grant, life.wr_taken);
        uint64_t last = NONE;
        for (uint64_t when : {life.result, life.first, life.rd_last, life.snoop, life.data,
                              life.wr_taken, life.alc_done})
            if (when != NONE && (last == NONE || when > last)) last = when;
        add(kind, S_TAIL, last, retire);
        add(kind, S_LIFE, life.alloc, retire);
    }

    void clear() {
        for (auto& kind : samples)
            for (auto& step : kind) step.clear();
        first_alloc = NONE;
        last_free = 0;
        for (ClassLife& life : trackers) life.alloc = life.active ? NONE : life.alloc;
    }
};

ClassProfile classes;

// R beats offered to the line buffers, by what happened to them
struct BeatProfile {
    std::array<uint64_t, 5> cycles{};
    void clear() { cycles = {}; }
};

BeatProfile beats;

// Requests decided by ingress, by outcome, plain and with a credit
constexpr int OUTCOMES = 8;

const char* const OUTCOME_NAMES[OUTCOMES] = {
    "allocated",
    "not allocated, not retried",
    "payload parity",
    "reserve rule with a tracker available",
    "last tracker taken by a grant in that cycle",
    "every free tracker held for a grant",
    "a freed tracker on its way to the pool",
    "every tracker busy",
};

struct PortProfile {
    std::array<uint64_t, 2 * OUTCOMES> decided{};
    uint64_t now = 0, cycles = 0, free_sum = 0, held_sum = 0, out_stalled = 0;
    std::map<int, std::deque<uint64_t>> grants;  // agent * 2 + class -> grant cycles
    std::vector<uint64_t> grant_waits;
    void clear() {
        decided = {};
        cycles = free_sum = held_sum = out_stalled = 0;
        grant_waits.clear();
    }
};

PortProfile port;

double percentile(std::vector<uint64_t> values, int rank_percent, double* mean) {
    if (values.empty()) {
        *mean = 0.0;
        return 0.0;
    }
    std::sort(values.begin(), values.end());
    uint64_t sum = 0;
    for (uint64_t value : values) sum += value;
    *mean = static_cast<double>(sum) / static_cast<double>(values.size());
    const size_t rank = (values.size() * rank_percent + 99) / 100;
    return static_cast<double>(values[std::min(values.size(), std::max<size_t>(rank, 1)) - 1]);
}

void print_class_profile(const char* title) {
    ClassProfile& c = classes;
    const double span = c.first_alloc != NONE && c.last_free > c.first_alloc
                            ? static_cast<double>(c.last_free - c.first_alloc)
                            : 0.0;
    std::printf("class profile, %s: mean cycles per step of the trackers that freed in the "
                "window\n", title);
    std::printf("class profile: %-26s %6s %6s", "class", "count", "held");
    for (int step = 0; step < S_COUNT; ++step) std::printf(" %7s", STEP_NAMES[step]);
    std::printf(" %7s\n", "p99");
    for (int kind = 0; kind < K_COUNT; ++kind) {
        const auto& life = c.samples[kind][S_LIFE];
        uint64_t total = 0;
        for (uint64_t value : life) total += value;
        std::printf("class profile: %-26s %6zu %6.1f", KIND_NAMES[kind], life.size(),
                    span > 0.0 ? static_cast<double>(total) / span : 0.0);
        for (int step = 0; step < S_COUNT; ++step) {
            double mean = 0.0;
            percentile(c.samples[kind][step], 99, &mean);
            if (c.samples[kind][step].empty())
                std::printf(" %7s", "-");
            else
                std::printf(" %7.1f", mean);
        }
        double mean = 0.0;
        const double p99 = percentile(life, 99, &mean);
        std::printf(" %7.0f\n", p99);
    }
}

void print_memory_profile(const char* title) {
    uint64_t offered = 0;
    for (uint64_t count : beats.cycles) offered += count;
    std::printf("memory profile, %s: %llu R beats taken by the line buffers, %llu cycles "
                "waiting (%llu on a data-in beat in the bank, %llu on a merge read, %llu "
                "for beat 1 behind beat 0 in its skid, %llu other), %.1f%% of offered "
                "cycles\n",
                title, static_cast<unsigned long long>(beats.cycles[0]),
                static_cast<unsigned long long>(offered - beats.cycles[0]),
                static_cast<unsigned long long>(beats.cycles[1]),
                static_cast<unsigned long long>(beats.cycles[2]),
                static_cast<unsigned long long>(beats.cycles[3]),
                static_cast<unsigned long long>(beats.cycles[4]),
                offered ? 100.0 * static_cast<double>(offered - beats.cycles[0]) /
                              static_cast<double>(offered)
                        : 0.0);
    const DdrReadStats& d = ddr_read_stats;
    double due_mean = 0.0;
    const double due_p99 = percentile(d.due_waits, 99, &due_mean);
    const double reads = d.reads ? static_cast<double>(d.reads) : 1.0;
    const double cycles = d.cycles ? static_cast<double>(d.cycles) : 1.0;
    std::printf("memory profile: memory model %llu reads, AR to last beat %.1f cycles, due "
                "read waits %.1f for its burst (p99 %.0f), burst start to last beat %.1f, "
                "%.2f reads due and waiting on average, R shown in %.1f%% of cycles and "
                "refused in %.1f%%\n",
                static_cast<unsigned long long>(d.reads),
                static_cast<double>(d.issue_to_last) / reads, due_mean, due_p99,
                static_cast<double>(d.burst) / reads, static_cast<double>(d.due_queue) / cycles,
                100.0 * static_cast<double>(d.r_valid_cycles) / cycles,
                100.0 * static_cast<double>(d.r_refused_cycles) / cycles);
}

void print_port_profile(const char* title) {
    uint64_t allocated = port.decided[0] + port.decided[OUTCOMES];
    uint64_t retried = 0;
    for (int outcome = 2; outcome < OUTCOMES; ++outcome)
        retried += port.decided[outcome] + port.decided[OUTCOMES + outcome];
    std::printf("port profile, %s: %llu requests allocated (%llu with a credit), %llu "
                "retried, %.1f retries per 100 allocated\n",
                title, static_cast<unsigned long long>(allocated),
                static_cast<unsigned long long>(port.decided[OUTCOMES]),
                static_cast<unsigned long long>(retried),
                allocated ? 100.0 * static_cast<double>(retried) / static_cast<double>(allocated)
                          : 0.0);
    double wait_mean = 0.0;
    const double wait_p99 = percentile(port.grant_waits, 99, &wait_mean);
    const double cycles = port.cycles ? static_cast<double>(port.cycles) : 1.0;
    std::printf("port profile: %.1f trackers free and %.1f held for grants on average, credit "
                "grant to credited request %.1f cycles (p99 %.0f), ingress response waiting "
                "for egress in %.1f%% of cycles\n",
                static_cast<double>(port.free_sum) / cycles,
                static_cast<double>(port.held_sum) / cycles, wait_mean, wait_p99,
                100.0 * static_cast<double>(port.out_stalled) / cycles);
    for (int outcome = 1; outcome < OUTCOMES; ++outcome) {
        const uint64_t plain = port.decided[outcome], credited = port.decided[OUTCOMES + outcome];
        if (plain + credited == 0) continue;
        std::printf("port profile: %-46s %8llu plain %8llu credited\n", OUTCOME_NAMES[outcome],
                    static_cast<unsigned long long>(plain),
                    static_cast<unsigned long long>(credited));
    }
}

template <typename F>
void each(uint64_t vec, F f) {
    while (vec) {
        const int index = __builtin_ctzll(vec);
        vec &= vec - 1;
        if (index < SLOTS) f(index);
    }
}

}  // namespace

void restart_tracker_profile() {
    profile.clear();
    classes.clear();
    beats.clear();
    port.clear();
    ddr_read_stats.clear();
}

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
    print_class_profile(title);
    print_memory_profile(title);
    print_port_profile(title);
}

}  // namespace lhn

extern "C" void lhn_trk_profile_reset() {
    for (lhn::Life& life : lhn::profile.trackers) life = lhn::Life{};
    for (lhn::Life& life : lhn::profile.blocks) life = lhn::Life{};
    for (lhn::ClassLife& life : lhn::classes.trackers) life = lhn::ClassLife{};
}

extern "C" void lhn_trk_class_cycle(uint64_t now, uint64_t alloc, int alloc_op,
                                    uint64_t result_final, int result_forward,
                                    uint64_t snoop_done, uint64_t data_done, uint64_t wr_grant,
                                    uint64_t wr_taken, uint64_t alc_done) {
    using namespace lhn;
    auto live = [](int index) -> ClassLife* {
        ClassLife& life = classes.trackers[index];
        return life.active ? &life : nullptr;
    };
    each(alloc, [&](int i) {
        ClassLife& life = classes.trackers[i];
        life = ClassLife{};
        life.active = true;
        life.op = alloc_op;
        life.alloc = now;
    });
    each(result_final, [&](int i) {
        if (ClassLife* life = live(i)) {
            life->result = now;
            if (result_forward) life->forward = true;
        }
    });
    each(snoop_done, [&](int i) {
        if (ClassLife* life = live(i)) life->snoop = now;
    });
    each(data_done, [&](int i) {
        if (ClassLife* life = live(i)) life->data = now;
    });
    each(wr_grant, [&](int i) {
        if (ClassLife* life = live(i))
            if (life->wr_grant == NONE) life->wr_grant = now;
    });
    each(wr_taken, [&](int i) {
        if (ClassLife* life = live(i)) life->wr_taken = now;
    });
    each(alc_done, [&](int i) {
        if (ClassLife* life = live(i)) life->alc_done = now;
    });
}

extern "C" void lhn_lb_rbeat_cycle(int state) {
    if (state >= 0 && state < 5) ++lhn::beats.cycles[state];
}

extern "C" void lhn_ing_cycle(int free_count, int held_count, int grant_agent, int grant_class,
                              int credited_agent, int credited_class, int out_stalled) {
    lhn::PortProfile& p = lhn::port;
    ++p.now;
    ++p.cycles;
    p.free_sum += static_cast<uint64_t>(free_count);
    p.held_sum += static_cast<uint64_t>(held_count);
    p.out_stalled += static_cast<uint64_t>(out_stalled);
    if (grant_agent >= 0) p.grants[grant_agent * 2 + grant_class].push_back(p.now);
    if (credited_agent >= 0) {
        auto& queue = p.grants[credited_agent * 2 + credited_class];
        if (!queue.empty()) {
            p.grant_waits.push_back(p.now - queue.front());
            queue.pop_front();
        }
    }
}

extern "C" void lhn_ing_decide(int outcome) {
    if (outcome >= 0 && outcome < 2 * lhn::OUTCOMES) ++lhn::port.decided[outcome];
}

extern "C" void lhn_trk_profile_cycle(uint64_t now, uint64_t alloc_read, uint64_t head,
                                      uint64_t lookup, uint64_t result, int result_kind,
                                      uint64_t rd_issue, uint64_t rd_last, uint64_t send,
                                      uint64_t compack, uint64_t retire, uint64_t handoff,
                                      int handoff_block, uint64_t release) {
    using namespace lhn;
    Profile& p = profile;
    auto record = [](int index) -> ClassLife* {
        ClassLife& life = classes.trackers[index];
        return life.active ? &life : nullptr;
    };
    each(head, [&](int i) {
        if (ClassLife* life = record(i))
            if (life->head == NONE) life->head = now;
    });
    each(rd_issue, [&](int i) {
        if (ClassLife* life = record(i)) {
            life->mem_read = true;
            if (life->rd_issue == NONE) life->rd_issue = now;
        }
    });
    each(rd_last, [&](int i) {
        if (ClassLife* life = record(i)) life->rd_last = now;
    });
    each(send, [&](int i) {
        if (ClassLife* life = record(i))
            if (life->first == NONE) life->first = now;
    });
    each(retire, [&](int i) {
        if (ClassLife* life = record(i)) classes.finish(*life, now);
        classes.trackers[i] = ClassLife{};
    });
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
