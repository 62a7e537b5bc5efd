#include "common.h"

#include <cstdio>

namespace lhn {

void Report::emit(const char* tag, const char* format, va_list args) {
    std::printf("[%8llu] %s ", clock ? static_cast<unsigned long long>(*clock) : 0ull, tag);
    std::vprintf(format, args);
    std::printf("\n");
}

void Report::error(const char* format, ...) {
    ++errors;
    if (errors > printed_limit) return;
    va_list args;
    va_start(args, format);
    emit("ERROR", format, args);
    va_end(args);
    if (errors == printed_limit) std::printf("further errors are counted, not printed\n");
}

void Report::info(const char* format, ...) {
    va_list args;
    va_start(args, format);
    emit("info ", format, args);
    va_end(args);
}

void Report::debug(const char* format, ...) {
    if (!verbose) return;
    va_list args;
    va_start(args, format);
    emit("debug", format, args);
    va_end(args);
}

uint8_t pattern_byte(uint64_t line, int index) {
    uint64_t x = line * LINE_BYTES + static_cast<uint64_t>(index) + 0x9e3779b97f4a7c15ull;
    x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
    x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
    return static_cast<uint8_t>(x ^ (x >> 31));
}

LineData pattern_line(uint64_t line) {
    LineData data;
    for (int i = 0; i < LINE_BYTES; ++i) data.bytes[i] = pattern_byte(line, i);
    return data;
}

void apply_write(LineData& target, const LineData& source, const LineMask& mask,
                 const std::array<bool, BEATS>& poison) {
    for (int beat = 0; beat < BEATS; ++beat) {
        for (int i = 0; i < BEAT_BYTES; ++i)
            if ((mask[beat] >> i) & 1u)
                target.bytes[beat * BEAT_BYTES + i] = source.bytes[beat * BEAT_BYTES + i];
        if (mask[beat] == 0xffffffffu)
            target.poison[beat] = poison[beat];
        else if (mask[beat] != 0)
            target.poison[beat] = target.poison[beat] || poison[beat];
    }
}

std::string hex_line(const LineData& data) {
    std::string text;
    char piece[4];
    for (int i = LINE_BYTES - 1; i >= 0; --i) {
        std::snprintf(piece, sizeof piece, "%02x", data.bytes[i]);
        text += piece;
        if (i == BEAT_BYTES) text += "_";
    }
    text += data.poison[1] ? " P1" : "";
    text += data.poison[0] ? " P0" : "";
    return text;
}

const LineData& Golden::get(uint64_t line) {
    auto it = lines_.find(line);
    if (it == lines_.end()) it = lines_.emplace(line, pattern_line(line)).first;
    return it->second;
}

void Golden::write(uint64_t line, const LineData& data, const LineMask& mask,
                   const std::array<bool, BEATS>& poison) {
    LineData value = get(line);
    apply_write(value, data, mask, poison);
    lines_[line] = value;

    // written bytes are defined
    auto tags = tags_.find(line);
    if (tags == tags_.end()) return;
    bool any = false;
    for (int i = 0; i < LINE_BYTES; ++i) {
        if ((mask[i / BEAT_BYTES] >> (i % BEAT_BYTES)) & 1u) tags->second[i] = 0;
        any = any || tags->second[i];
    }
    if (!any) tags_.erase(tags);
}

uint64_t Golden::forget(uint64_t line, const LineMask& bytes) {
    if (mask_empty(bytes)) return 0;
    auto& tags = tags_.try_emplace(line).first->second;
    ++last_tag_;
    for (int i = 0; i < LINE_BYTES; ++i)
        if ((bytes[i / BEAT_BYTES] >> (i % BEAT_BYTES)) & 1u) tags[i] = last_tag_;
    return last_tag_;
}

bool Golden::unknown(uint64_t line, int beat) const {
    auto tags = tags_.find(line);
    if (tags == tags_.end()) return false;
    for (int i = 0; i < BEAT_BYTES; ++i)
        if (tags->second[beat * BEAT_BYTES + i]) return true;
    return false;
}

// Bytes that a later write has defined, or that another loose write has taken over
// since, carry another tag and keep their value.
void Golden::adopt(uint64_t line, uint64_t tag, const LineData& written, const LineMask& strb) {
    auto tags = tags_.find(line);
    if (!tag || tags == tags_.end()) return;
    LineData value = get(line);
    bool any = false;
    for (int i = 0; i < LINE_BYTES; ++i) {
        if (tags->second[i] == tag && ((strb[i / BEAT_BYTES] >> (i % BEAT_BYTES)) & 1u)) {
            value.bytes[i] = written.bytes[i];
            tags->second[i] = 0;
        }
        any = any || tags->second[i];
    }
    lines_[line] = value;
    if (!any) tags_.erase(tags);
}

bool Golden::check(uint64_t line, const LineData& data, const char* who, int agent, int txn) {
    auto deferred = deferred_.find({agent, txn});
    if (deferred != deferred_.end() && !deferred->second.arrived) {
        deferred->second.arrived = true;
        deferred->second.data = data;
        deferred->second.who = who;
        return true;
    }
    return check_now(line, data, who, agent, txn);
}

void Golden::run_deferred(int agent, int txn) {
    auto it = deferred_.find({agent, txn});
    if (it == deferred_.end()) return;
    const Deferred entry = it->second;
    deferred_.erase(it);
    if (entry.arrived) check_now(entry.line, entry.data, entry.who.c_str(), agent, txn);
}

bool Golden::held(uint64_t line) const {
    for (auto& [key, entry] : deferred_)
        if (entry.line == line) return true;
    return false;
}

bool Golden::check_now(uint64_t line, const LineData& data, const char* who, int agent,
                       int txn) {
    LineData expected = get(line);
    auto later = later_.find({agent, txn});
    if (later != later_.end()) {
        expected = later->second;
        later_.erase(later);
    }
    bool exact = false;
    auto poison = exact_poison_.find({agent, txn});
    if (poison != exact_poison_.end()) {
        expected.poison = poison->second;
        exact_poison_.erase(poison);
        exact = true;
    }
    bool ok = true;
    for (int beat = 0; beat < BEATS; ++beat) {
        if (expected.poison[beat]) {
            if (!data.poison[beat]) {
                report_.error("%s to agent %d txn %d line 0x%llx beat %d: poisoned data returned "
                              "as good", who, agent, txn, static_cast<unsigned long long>(line),
                              beat);
                ok = false;
            }
            continue;
        }
        if (data.poison[beat]) {
            if (exact || !tainted(line)) {
                report_.error("%s to agent %d txn %d line 0x%llx beat %d: poison on good data",
                              who, agent, txn, static_cast<unsigned long long>(line), beat);
                ok = false;
            }
            continue;
        }
        for (int i = 0; i < BEAT_BYTES; ++i) {
            if (data.bytes[beat * BEAT_BYTES + i] != expected.bytes[beat * BEAT_BYTES + i]) {
                report_.error("%s to agent %d txn %d line 0x%llx: data is not the last write\n"
                              "    expected %s\n    seen     %s",
                              who, agent, txn, static_cast<unsigned long long>(line),
                              hex_line(expected).c_str(), hex_line(data).c_str());
                return false;
            }
        }
    }
    return ok;
}

}  // namespace lhn
