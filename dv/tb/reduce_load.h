// Line reduction helpers and workloads, shared by the suites of the three builds
#pragma once

#include <cstdint>
#include <map>
#include <vector>

#include "env.h"

namespace lhn::reduce {

constexpr uint64_t WAIT = 20000;
constexpr int ALC_LINES = 16;

inline int elements(bool size64) { return size64 ? 8 : 16; }

uint64_t element(const LineData& line, int index, bool size64);
void set_element(LineData& line, int index, bool size64, uint64_t value);

// byte masks that select the elements whose bits are set in `selected`
LineMask select(bool size64, uint32_t selected);

// One reduction applied to a line by the scalar rules, element by element. An element
// with every byte masked off is left as it is. Returns false, and leaves the line alone,
// when an element is partly masked.
bool apply(int op, bool size64, LineData& line, const LineData& data, const LineMask& mask);

// random operands that keep FP sums finite and rounding, and integers small
LineData random_operand(Rng& rng, int op, bool size64);

// Reductions of a workload. The request port's order is the line order, so each entry
// keeps the last cycle in which the port took it (a retried request counts from its
// resend) and the expected lines follow from that order alone.
class Ledger {
public:
    struct Entry {
        int agent = 0;
        int handle = -1;
        uint64_t line = 0;
        int op = 0;
        bool size64 = true;
        LineData data;
        LineMask mask{};
        uint64_t handshake = 0;
        Agent::Stage last_stage = Agent::QUEUED;
        bool finished = false;
    };

    explicit Ledger(Env& env) : env_(env) {}

    // the operand follows the DBID after `operand_delay` cycles, and only its first
    // `operand_beats` beats are sent
    int issue(int agent, uint64_t line, int op, bool size64, const LineData& data,
              const LineMask& mask, uint64_t not_before = 0, uint64_t operand_delay = 0,
              int operand_beats = BEATS);
    // called once a cycle from the test's on_cycle
    void poll();
    bool done(int index) const;
    const Agent::Request& request(int index) const;
    const Entry& entry(int index) const { return entries_[index]; }
    size_t size() const { return entries_.size(); }

    // the line as the reductions taken so far leave it, in line order, from `start`
    LineData expected(uint64_t line, const LineData& start) const;
    // every reduction of the ledger answered, and each with status OK
    bool all_done() const;
    int failed() const;

private:
    Env& env_;
    std::vector<Entry> entries_;
    std::vector<int> pending_;
};

// a WriteNoSnp of the whole line
void write_line(Env& env, int agent, uint64_t line, const LineData& value);

// the model's record of a reduction the agent has had its Comp for, or null
const HomeModel::ReduceRecord* record_of(const Env& env, int agent,
                                         const Agent::Request& request);

// every reduction of the ledger on the line must have left it as read back
void expect_line(Env& env, const Ledger& ledger, uint64_t line, const LineData& start,
                 const LineData& seen, const char* what);

// workloads
void hot_line(Env& env, const char* name, int op, bool size64, uint64_t target_cycles);
void many_requesters(Env& env, int first_agent, int last_agent, int rounds, int base_set);
void all_reduce(Env& env, int participants, int rounds);

}  // namespace lhn::reduce
