// Lock and barrier workloads, shared by the suites of the three builds
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <vector>

#include "env.h"

namespace lhn::syncload {

#if defined(LHN_BUILD_LHN128)
constexpr int TABLE_ENTRIES = 128;
#elif defined(LHN_BUILD_LAYOUT)
constexpr int TABLE_ENTRIES = 16;
#else
constexpr int TABLE_ENTRIES = 64;
#endif

constexpr uint64_t DONE = 1ull << 63;
constexpr uint64_t GENERATION = 1ull << 32;
constexpr uint64_t HANDOVER_TARGET = 8;  // cycles, LockRelease in to the next holder's answer out
constexpr uint64_t BARRIER_TARGET = 40;  // cycles, last arrival in to the last answer out
constexpr int OCCUPANCY_REG = 0x0DC;

// A request of a workload on a sync line. Sync requests carry their operation in `sync`,
// plain requests have -1 there. `handshakes` holds every cycle in which the request port
// took the request, and the last one places it in its line's order.
struct Call {
    int agent = 0;
    int handle = -1;
    int op = 0;
    int sync = -1;
    uint64_t line = 0;
    int offset = 0;
    uint32_t participants = 0;
    std::vector<uint64_t> handshakes;
    Agent::Stage last_stage = Agent::QUEUED;

    // outcome in the reference
    bool placed = false;
    int status = 0;
    uint64_t result = 0;
    bool parked = false;
    bool woken = false;
    bool not_queued = false;
    uint64_t word = 0;  // plain reads: the sync word they must return

    uint64_t accepted() const { return handshakes.empty() ? 0 : handshakes.back(); }
};

// one holder of a lock, from its grant to the release that ended it
struct Tenure {
    int grant = -1;
    int release = -1;
    int handed_by = -1;  // the release that handed the lock over, -1 for a free lock
};

// one generation of a barrier, its arrivals in line order
struct Phase {
    std::vector<int> arrivals;
    int last = -1;
};

struct Word {
    int offset = 0;
    uint64_t value = 0;
    std::deque<int> waiters;
    std::vector<Tenure> tenures;
    std::vector<Phase> phases;
};

// Sync requests of a workload and the outcome rows of the Sync operations section,
// applied in line order once the run is over. The request port's order is the line
// order, so every expected answer follows from the handshakes alone.
class SyncLoad {
public:
    explicit SyncLoad(Env& env);
    ~SyncLoad();

    void word(uint64_t line, int offset, uint64_t value);
    int sync(int agent, uint64_t line, int op, uint32_t participants = 0,
             uint64_t not_before = 0);
    int plain(int agent, int op, uint64_t line, const IssueOptions& options = {});

    bool accepted(int call) const { return !calls[call].handshakes.empty(); }
    bool done(int call) const;
    const Agent::Request& request(int call) const;
    bool granted(int call) const;
    bool outstanding_sync() const;

    void settle();
    uint64_t final_word(uint64_t line) const { return words_.at(line).value; }
    const Word& word_state(uint64_t line) const { return words_.at(line); }

    std::function<void()> drive;
    std::vector<Call> calls;
    std::vector<uint64_t> handovers;     // cycles of each handover to a parked waiter
    std::vector<uint64_t> barrier_times;  // cycles of each completed generation
    int parks = 0, not_queued = 0;

private:
    void poll();
    void place(int index);
    void lock_acquire(Word& word, int index);
    void lock_release(Word& word, int index);
    void barrier_arrive(Word& word, int index);
    void park(Word& word, int index);
    void hand_over(Word& word, int release);
    bool table_full(int index) const;
    void check_answers();
    void check_tenures(const Word& word);
    void check_phases(const Word& word);

    Env& env_;
    std::map<uint64_t, Word> words_;
    std::vector<int> pending_;
    std::vector<int> placed_;
};

uint64_t word_at(const LineData& data, int offset);

// Swaps zero into the word with a far atomic from a non-coherent agent, which also puts
// the line in the atomic line cache.
void clear_word(Env& env, SyncLoad& load, uint64_t line, int offset);

// workloads, each with its own checks
void lock_handover(Env& env, int requesters, int rounds, const char* name);
void barrier_together(Env& env, int participants, int phases, const char* name,
                      uint64_t target);
void lock_counter(Env& env, int requesters, int sections, bool mixed);
void barrier_phases(Env& env, int participants, int phases, bool mixed);
void table_full(Env& env);

}  // namespace lhn::syncload
