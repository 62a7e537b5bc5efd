// Bit vectors for packed SystemVerilog structs
#pragma once

#include <cstdint>
#include <cstring>
#include <stdexcept>
#include <vector>

class BitVec {
public:
    explicit BitVec(int width = 0) : width_(width), words_((width + 31) / 32, 0u) {}

    int width() const { return width_; }
    int words() const { return static_cast<int>(words_.size()); }
    uint32_t word(int index) const { return words_[index]; }
    void set_word(int index, uint32_t value) { words_[index] = value; }

    bool bit(int pos) const { return (words_[pos >> 5] >> (pos & 31)) & 1u; }

    void set_bit(int pos, bool value) {
        const uint32_t mask = 1u << (pos & 31);
        if (value)
            words_[pos >> 5] |= mask;
        else
            words_[pos >> 5] &= ~mask;
    }

    uint64_t get(int lsb, int count) const {
        check(lsb, count);
        uint64_t value = 0;
        for (int i = count - 1; i >= 0; --i) value = (value << 1) | (bit(lsb + i) ? 1u : 0u);
        return value;
    }

    void set(int lsb, int count, uint64_t value) {
        check(lsb, count);
        for (int i = 0; i < count; ++i) set_bit(lsb + i, (value >> i) & 1u);
    }

    // byte 0 sits at the lowest bits, as in a 256-bit beat
    void get_bytes(int lsb, uint8_t* bytes, int count) const {
        for (int i = 0; i < count; ++i) bytes[i] = static_cast<uint8_t>(get(lsb + 8 * i, 8));
    }

    void set_bytes(int lsb, const uint8_t* bytes, int count) {
        for (int i = 0; i < count; ++i) set(lsb + 8 * i, 8, bytes[i]);
    }

    bool parity(int lsb, int count) const {
        bool value = false;
        for (int i = 0; i < count; ++i) value ^= bit(lsb + i);
        return value;
    }

    template <typename Words>
    void to_words(Words& target) const {
        for (int i = 0; i < words(); ++i) target[i] = words_[i];
    }

    template <typename Words>
    void from_words(const Words& source) {
        for (int i = 0; i < words(); ++i) words_[i] = source[i];
        const int spare = words() * 32 - width_;
        if (spare) words_.back() &= 0xffffffffu >> spare;
    }

private:
    void check(int lsb, int count) const {
        if (lsb < 0 || count < 0 || count > 64 || lsb + count > width_)
            throw std::out_of_range("BitVec field out of range");
    }

    int width_;
    std::vector<uint32_t> words_;
};

// Packed structs put their first field at the MSB, so fields are written from the top down.
class Packer {
public:
    explicit Packer(BitVec& target) : target_(target), pos_(target.width()) {}

    void put(int width, uint64_t value) {
        pos_ -= width;
        target_.set(pos_, width, value);
    }

    void put_bytes(const uint8_t* bytes, int count) {
        pos_ -= 8 * count;
        target_.set_bytes(pos_, bytes, count);
    }

    void put_mask(uint64_t mask, int width) { put(width, mask); }

    void finish() const {
        if (pos_ != 0) throw std::logic_error("packed layout does not fill its width");
    }

private:
    BitVec& target_;
    int pos_;
};

class Unpacker {
public:
    explicit Unpacker(const BitVec& source) : source_(source), pos_(source.width()) {}

    uint64_t get(int width) {
        pos_ -= width;
        return source_.get(pos_, width);
    }

    void get_bytes(uint8_t* bytes, int count) {
        pos_ -= 8 * count;
        source_.get_bytes(pos_, bytes, count);
    }

    void finish() const {
        if (pos_ != 0) throw std::logic_error("unpacked layout does not fill its width");
    }

private:
    const BitVec& source_;
    int pos_;
};

inline bool parity64(uint64_t value) { return __builtin_parityll(value); }

inline bool parity_bytes(const uint8_t* bytes, int count) {
    uint8_t acc = 0;
    for (int i = 0; i < count; ++i) acc ^= bytes[i];
    return __builtin_parity(acc);
}
