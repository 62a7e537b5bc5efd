// Reference arithmetic of the far atomics
#pragma once

#include <cstdint>
#include <string>

#include "common.h"

namespace lhn {

enum AmoCode : int {
    AMO_CODE_ADD = 0,
    AMO_CODE_AND = 1,
    AMO_CODE_OR = 2,
    AMO_CODE_XOR = 3,
    AMO_CODE_SWAP = 4,
    AMO_CODE_SMIN = 5,
    AMO_CODE_SMAX = 6,
    AMO_CODE_UMIN = 7,
    AMO_CODE_UMAX = 8,
    AMO_CODE_CAS = 9,
    AMO_CODE_FADD = 10,
    AMO_CODE_FMIN = 11,
    AMO_CODE_FMAX = 12,
    AMO_CODES = 13
};

struct AmoOutcome {
    uint64_t value = 0;  // new value, meaningful when writes is set
    bool writes = false;
};

bool amo_op_valid(int op);
bool amo_is_fp(int op);
const char* amo_op_name(int op);

// old, operand and compare value hold the operand size, upper bits are ignored for 32 bits
AmoOutcome amo_execute(int op, bool size64, uint64_t old, uint64_t operand, uint64_t compare);

// IEEE 754 binary32 and binary64 under the home's FP rules, on raw bit patterns
uint32_t fp32_add(uint32_t a, uint32_t b);
uint64_t fp64_add(uint64_t a, uint64_t b);
uint32_t fp32_minmax(uint32_t a, uint32_t b, bool max);
uint64_t fp64_minmax(uint64_t a, uint64_t b, bool max);

constexpr uint32_t FP32_CANONICAL_NAN = 0x7fc00000u;
constexpr uint64_t FP64_CANONICAL_NAN = 0x7ff8000000000000ull;

// record of every FP atomic the model executed, for the outside check
void fp_log_open(const std::string& path);
void fp_log_close();
// `element` is the element of a line reduction, or -1 for a scalar atomic
void fp_log(int op, bool size64, uint64_t old, uint64_t operand, uint64_t result,
            int element = -1);

// line reductions
bool reduce_op_valid(int op);
int reduce_elements(bool size64);
// the first element whose bytes are neither all selected nor all masked off, or -1
int partly_masked_element(bool size64, const LineMask& mask);
bool element_selected(bool size64, const LineMask& mask, int element);
uint64_t read_element(const LineData& data, bool size64, int element);
void write_element(LineData& data, bool size64, int element, uint64_t value);
// The line after a reduction of `operand` into `old`, element by element in line order.
// The mask must select whole elements. With `record` set, FP elements go to the FP log.
LineData reduce_line(int op, bool size64, const LineData& old, const LineData& operand,
                     const LineMask& mask, bool record = false);

}  // namespace lhn
