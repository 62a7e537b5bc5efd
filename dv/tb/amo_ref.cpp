#include "amo_ref.h"

#include <cstdio>
#include <utility>

namespace lhn {

namespace {

// Bit-level add for a format with E exponent and F fraction bits. Three extra bits
// (guard, round, sticky) are carried below the significand.
template <int E, int F>
uint64_t fp_add(uint64_t a, uint64_t b) {
    constexpr uint64_t frac_mask = (1ull << F) - 1;
    constexpr int exp_max = (1 << E) - 1;
    constexpr uint64_t canonical_nan =
        (static_cast<uint64_t>(exp_max) << F) | (1ull << (F - 1));
    constexpr uint64_t hidden = 1ull << F;

    int sign_a = static_cast<int>(a >> (E + F)) & 1;
    int sign_b = static_cast<int>(b >> (E + F)) & 1;
    const int exp_a = static_cast<int>((a >> F) & exp_max);
    const int exp_b = static_cast<int>((b >> F) & exp_max);
    const uint64_t frac_a = a & frac_mask;
    const uint64_t frac_b = b & frac_mask;

    // specials
    const bool nan_a = exp_a == exp_max && frac_a != 0;
    const bool nan_b = exp_b == exp_max && frac_b != 0;
    if (nan_a || nan_b) return canonical_nan;
    const bool inf_a = exp_a == exp_max;
    const bool inf_b = exp_b == exp_max;
    if (inf_a && inf_b) return sign_a == sign_b ? a : canonical_nan;
    if (inf_a) return a;
    if (inf_b) return b;

    const bool zero_a = exp_a == 0 && frac_a == 0;
    const bool zero_b = exp_b == 0 && frac_b == 0;
    if (zero_a && zero_b) return static_cast<uint64_t>(sign_a & sign_b) << (E + F);
    if (zero_a) return b;
    if (zero_b) return a;

    // subnormals have exponent 1 and no hidden bit
    int e_a = exp_a ? exp_a : 1;
    int e_b = exp_b ? exp_b : 1;
    uint64_t sig_a = (exp_a ? frac_a | hidden : frac_a) << 3;
    uint64_t sig_b = (exp_b ? frac_b | hidden : frac_b) << 3;

    // a takes the larger magnitude
    if (e_b > e_a || (e_b == e_a && sig_b > sig_a)) {
        std::swap(e_a, e_b);
        std::swap(sig_a, sig_b);
        std::swap(sign_a, sign_b);
    }
    const int shift = e_a - e_b;
    if (shift >= 64) {
        sig_b = sig_b != 0;
    } else if (shift > 0) {
        const bool lost = (sig_b & ((1ull << shift) - 1)) != 0;
        sig_b = (sig_b >> shift) | (lost ? 1u : 0u);
    }

    int exponent = e_a;
    uint64_t sum;
    if (sign_a == sign_b) {
        sum = sig_a + sig_b;
    } else {
        sum = sig_a - sig_b;
        if (sum == 0) return 0;  // exact cancellation gives +0
    }

    // normalize so the hidden bit sits at bit F+3, or stop at the subnormal exponent
    if (sum >= (hidden << 4)) {
        sum = (sum >> 1) | (sum & 1);
        ++exponent;
    }
    while (sum < (hidden << 3) && exponent > 1) {
        sum <<= 1;
        --exponent;
    }

    // round to nearest, ties to even
    uint64_t mantissa = sum >> 3;
    const unsigned rest = static_cast<unsigned>(sum & 7);
    if (rest > 4 || (rest == 4 && (mantissa & 1))) ++mantissa;
    if (mantissa == (hidden << 1)) {
        mantissa >>= 1;
        ++exponent;
    }
    const uint64_t sign_field = static_cast<uint64_t>(sign_a) << (E + F);
    if (exponent >= exp_max) return sign_field | (static_cast<uint64_t>(exp_max) << F);
    const uint64_t exp_field = (mantissa & hidden) ? static_cast<uint64_t>(exponent) : 0;
    return sign_field | (exp_field << F) | (mantissa & frac_mask);
}

template <int E, int F>
bool fp_is_nan(uint64_t x) {
    constexpr uint64_t exp_max = (1ull << E) - 1;
    return ((x >> F) & exp_max) == exp_max && (x & ((1ull << F) - 1)) != 0;
}

// maps a non-NaN pattern to an unsigned key in numeric order, -0 just below +0
template <int E, int F>
uint64_t fp_order_key(uint64_t x) {
    constexpr int width = 1 + E + F;
    constexpr uint64_t all = width == 64 ? ~0ull : ((1ull << width) - 1);
    constexpr uint64_t sign = 1ull << (width - 1);
    return (x & sign) ? (~x & all) : (x | sign);
}

template <int E, int F>
uint64_t fp_minmax(uint64_t a, uint64_t b, bool max, uint64_t canonical_nan) {
    const bool nan_a = fp_is_nan<E, F>(a);
    const bool nan_b = fp_is_nan<E, F>(b);
    if (nan_a && nan_b) return canonical_nan;
    if (nan_a) return b;
    if (nan_b) return a;
    const bool a_less = fp_order_key<E, F>(a) < fp_order_key<E, F>(b);
    return max ? (a_less ? b : a) : (a_less ? a : b);
}

std::FILE* fp_log_file = nullptr;

}  // namespace

uint32_t fp32_add(uint32_t a, uint32_t b) { return static_cast<uint32_t>(fp_add<8, 23>(a, b)); }

uint64_t fp64_add(uint64_t a, uint64_t b) { return fp_add<11, 52>(a, b); }

uint32_t fp32_minmax(uint32_t a, uint32_t b, bool max) {
    return static_cast<uint32_t>(fp_minmax<8, 23>(a, b, max, FP32_CANONICAL_NAN));
}

uint64_t fp64_minmax(uint64_t a, uint64_t b, bool max) {
    return fp_minmax<11, 52>(a, b, max, FP64_CANONICAL_NAN);
}

bool amo_op_valid(int op) { return op >= 0 && op < AMO_CODES; }

bool amo_is_fp(int op) { return op == AMO_CODE_FADD || op == AMO_CODE_FMIN || op == AMO_CODE_FMAX; }

const char* amo_op_name(int op) {
    static const char* names[] = {"add", "and", "or", "xor", "swap", "smin", "smax",
                                  "umin", "umax", "cas", "fadd", "fmin", "fmax"};
    return amo_op_valid(op) ? names[op] : "reserved";
}

AmoOutcome amo_execute(int op, bool size64, uint64_t old, uint64_t operand, uint64_t compare) {
    const uint64_t mask = size64 ? ~0ull : 0xffffffffull;
    old &= mask;
    operand &= mask;
    compare &= mask;
    const int64_t old_signed = size64 ? static_cast<int64_t>(old)
                                      : static_cast<int64_t>(static_cast<int32_t>(old));
    const int64_t operand_signed = size64 ? static_cast<int64_t>(operand)
                                          : static_cast<int64_t>(static_cast<int32_t>(operand));
    AmoOutcome out;
    out.writes = true;
    switch (op) {
        case AMO_CODE_ADD: out.value = (old + operand) & mask; break;
        case AMO_CODE_AND: out.value = old & operand; break;
        case AMO_CODE_OR: out.value = old | operand; break;
        case AMO_CODE_XOR: out.value = old ^ operand; break;
        case AMO_CODE_SWAP: out.value = operand; break;
        case AMO_CODE_SMIN: out.value = old_signed <= operand_signed ? old : operand; break;
        case AMO_CODE_SMAX: out.value = old_signed >= operand_signed ? old : operand; break;
        case AMO_CODE_UMIN: out.value = old <= operand ? old : operand; break;
        case AMO_CODE_UMAX: out.value = old >= operand ? old : operand; break;
        case AMO_CODE_CAS:
            out.writes = old == compare;
            out.value = operand;
            break;
        case AMO_CODE_FADD:
            out.value = size64 ? fp64_add(old, operand)
                               : fp32_add(static_cast<uint32_t>(old), static_cast<uint32_t>(operand));
            break;
        case AMO_CODE_FMIN:
        case AMO_CODE_FMAX: {
            const bool max = op == AMO_CODE_FMAX;
            out.value = size64 ? fp64_minmax(old, operand, max)
                               : fp32_minmax(static_cast<uint32_t>(old),
                                             static_cast<uint32_t>(operand), max);
            break;
        }
        default:
            out.writes = false;
            break;
    }
    return out;
}

void fp_log_open(const std::string& path) {
    fp_log_close();
    fp_log_file = std::fopen(path.c_str(), "w");
    if (!fp_log_file) std::printf("cannot write the FP record %s\n", path.c_str());
}

void fp_log_close() {
    if (fp_log_file) std::fclose(fp_log_file);
    fp_log_file = nullptr;
}

void fp_log(int op, bool size64, uint64_t old, uint64_t operand, uint64_t result,
            int element) {
    if (!fp_log_file) return;
    const int digits = size64 ? 16 : 8;
    std::fprintf(fp_log_file, "%s %d %0*llx %0*llx %0*llx", amo_op_name(op), size64 ? 64 : 32,
                 digits, static_cast<unsigned long long>(old), digits,
                 static_cast<unsigned long long>(operand), digits,
                 static_cast<unsigned long long>(result));
    if (element >= 0) std::fprintf(fp_log_file, " e%d", element);
    std::fputc('\n', fp_log_file);
}

// line reductions

bool reduce_op_valid(int op) {
    return amo_op_valid(op) && op != AMO_CODE_SWAP && op != AMO_CODE_CAS;
}

int reduce_elements(bool size64) { return LINE_BYTES / (size64 ? 8 : 4); }

namespace {

uint32_t element_bits(const LineMask& mask, bool size64, int element) {
    const int size = size64 ? 8 : 4;
    const int first = element * size;
    const uint32_t ones = size64 ? 0xffu : 0xfu;
    return (mask[first / BEAT_BYTES] >> (first % BEAT_BYTES)) & ones;
}

}  // namespace

int partly_masked_element(bool size64, const LineMask& mask) {
    const uint32_t ones = size64 ? 0xffu : 0xfu;
    for (int element = 0; element < reduce_elements(size64); ++element) {
        const uint32_t bits = element_bits(mask, size64, element);
        if (bits != 0 && bits != ones) return element;
    }
    return -1;
}

bool element_selected(bool size64, const LineMask& mask, int element) {
    return element_bits(mask, size64, element) != 0;
}

uint64_t read_element(const LineData& data, bool size64, int element) {
    const int size = size64 ? 8 : 4;
    uint64_t value = 0;
    for (int i = size - 1; i >= 0; --i) value = (value << 8) | data.bytes[element * size + i];
    return value;
}

void write_element(LineData& data, bool size64, int element, uint64_t value) {
    const int size = size64 ? 8 : 4;
    for (int i = 0; i < size; ++i)
        data.bytes[element * size + i] = static_cast<uint8_t>(value >> (8 * i));
}

LineData reduce_line(int op, bool size64, const LineData& old, const LineData& operand,
                     const LineMask& mask, bool record) {
    LineData result = old;
    for (int element = 0; element < reduce_elements(size64); ++element) {
        if (!element_selected(size64, mask, element)) continue;
        const uint64_t before = read_element(old, size64, element);
        const uint64_t opnd = read_element(operand, size64, element);
        const AmoOutcome outcome = amo_execute(op, size64, before, opnd, 0);
        if (outcome.writes) write_element(result, size64, element, outcome.value);
        if (record && amo_is_fp(op))
            fp_log(op, size64, before, opnd, outcome.writes ? outcome.value : before, element);
    }
    return result;
}

}  // namespace lhn
