// Shared testbench types and the golden line values
#pragma once

#include <array>
#include <cstdarg>
#include <cstdint>
#include <map>
#include <random>
#include <string>
#include <unordered_map>
#include <unordered_set>

#include "msg.h"

namespace lhn {

class Rng {
public:
    explicit Rng(uint64_t seed) : engine_(seed) {}

    uint64_t next() { return engine_(); }

    // inclusive range
    int range(int low, int high) {
        if (high <= low) return low;
        return low + static_cast<int>(next() % static_cast<uint64_t>(high - low + 1));
    }

    bool chance(double probability) {
        if (probability <= 0.0) return false;
        if (probability >= 1.0) return true;
        return (next() >> 11) * (1.0 / 9007199254740992.0) < probability;
    }

    template <typename T>
    const T& pick(const std::vector<T>& items) {
        return items[next() % items.size()];
    }

private:
    std::mt19937_64 engine_;
};

// Errors are counted and the first ones printed with their cycle.
class Report {
public:
    uint64_t* clock = nullptr;
    int errors = 0;
    int printed_limit = 40;
    bool verbose = false;

    void error(const char* format, ...) __attribute__((format(printf, 2, 3)));
    void info(const char* format, ...) __attribute__((format(printf, 2, 3)));
    void debug(const char* format, ...) __attribute__((format(printf, 2, 3)));

private:
    void emit(const char* tag, const char* format, va_list args);
};

struct LineData {
    std::array<uint8_t, LINE_BYTES> bytes{};
    std::array<bool, BEATS> poison{};

    Beat beat(int index) const {
        Beat b;
        for (int i = 0; i < BEAT_BYTES; ++i) b[i] = bytes[index * BEAT_BYTES + i];
        return b;
    }

    void set_beat(int index, const Beat& b) {
        for (int i = 0; i < BEAT_BYTES; ++i) bytes[index * BEAT_BYTES + i] = b[i];
    }
};

using LineMask = std::array<uint32_t, BEATS>;

// one AXI write burst, with WUSER in the poison bits
struct MemWrite {
    uint64_t line = 0;
    int id = 0;
    LineData data;
    LineMask strb{};
    uint64_t cycle = 0;
};

inline bool mask_empty(const LineMask& mask) { return mask[0] == 0 && mask[1] == 0; }

inline LineMask full_mask() { return {0xffffffffu, 0xffffffffu}; }

inline LineMask whole_beat(int beat) {
    LineMask mask{};
    mask[beat] = 0xffffffffu;
    return mask;
}

// Initial memory contents, a function of the address so untouched lines need no storage.
uint8_t pattern_byte(uint64_t line, int index);
LineData pattern_line(uint64_t line);

// Poison follows the memory rule: a beat written in full takes the new poison, a partly
// written beat keeps its old poison and adds the new one, an unwritten beat is unchanged.
void apply_write(LineData& target, const LineData& source, const LineMask& mask,
                 const std::array<bool, BEATS>& poison);

std::string hex_line(const LineData& data);

// The value every reader must see for a line, in the home's order. It is moved forward
// by owners' stores and by non-coherent writes at their completion.
class Golden {
public:
    explicit Golden(Report& report) : report_(report) {}

    const LineData& get(uint64_t line);
    void set(uint64_t line, const LineData& data) { lines_[line] = data; }
    void write(uint64_t line, const LineData& data, const LineMask& mask,
               const std::array<bool, BEATS>& poison);

    // Bytes that no request defined, such as those of a beat poisoned by a line cache RAM
    // error, hold whatever memory is given for them. Each carries the tag of the write
    // that will give them, and that write, once seen, puts its bytes into the value. A
    // later write or an owner's store defines them first.
    uint64_t forget(uint64_t line, const LineMask& bytes);
    bool unknown(uint64_t line, int beat) const;
    void adopt(uint64_t line, uint64_t tag, const LineData& written, const LineMask& strb);
    void define(uint64_t line) { tags_.erase(line); }

    // a line whose copies may carry poison the value does not have (injected errors)
    void taint(uint64_t line) { tainted_.insert(line); }
    bool tainted(uint64_t line) const { return tainted_.count(line) != 0; }

    // data handed to an agent, by the home or by a forwarding owner
    bool check(uint64_t line, const LineData& data, const char* who, int agent, int txn);

    // a read whose data leaves the home after later requests on its line have acted is
    // checked against the value at its own place in the order
    void expect_later(int agent, int txn, const LineData& data) {
        later_[{agent, txn}] = data;
    }
    void forget_later(int agent, int txn) { later_.erase({agent, txn}); }

    // The poison that one delivery must carry, per beat, when the model has placed a
    // memory read error exactly. Poison outside it is an error even on a tainted line.
    void expect_poison(int agent, int txn, const std::array<bool, BEATS>& poison) {
        exact_poison_[{agent, txn}] = poison;
    }

    // Data that reaches an agent while an undecided atomic ahead of it may still change
    // the line is checked once the model has placed that atomic.
    void defer(int agent, int txn, uint64_t line) { deferred_[{agent, txn}] = {line, false, {}, ""}; }
    void run_deferred(int agent, int txn);
    bool deferred(int agent, int txn) const { return deferred_.count({agent, txn}) != 0; }
    bool held(uint64_t line) const;

    void reset() {
        lines_.clear();
        tags_.clear();
        tainted_.clear();
        later_.clear();
        exact_poison_.clear();
        deferred_.clear();
    }

    const std::unordered_map<uint64_t, LineData>& lines() const { return lines_; }

private:
    struct Deferred {
        uint64_t line = 0;
        bool arrived = false;
        LineData data;
        std::string who;
    };

    bool check_now(uint64_t line, const LineData& data, const char* who, int agent, int txn);

    Report& report_;
    std::unordered_map<uint64_t, LineData> lines_;
    std::unordered_map<uint64_t, std::array<uint64_t, LINE_BYTES>> tags_;
    uint64_t last_tag_ = 0;
    std::unordered_set<uint64_t> tainted_;
    std::map<std::pair<int, int>, LineData> later_;
    std::map<std::pair<int, int>, std::array<bool, BEATS>> exact_poison_;
    std::map<std::pair<int, int>, Deferred> deferred_;
};

}  // namespace lhn
