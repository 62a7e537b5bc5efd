// Register model of the RAS unit, from the register table of the interface specification
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "common.h"

namespace lhn {

enum RegAccess { REG_RO, REG_RW, REG_RW1C, REG_COUNTER };

struct RegSpec {
    int offset;
    const char* name;
    RegAccess access;
    uint32_t mask;   // bits that exist
    uint32_t reset;
};

// offsets
constexpr int REG_ID = 0x000;
constexpr int REG_GEOMETRY = 0x004;
constexpr int REG_CTRL = 0x010;
constexpr int REG_SNOOP_TIMEOUT = 0x014;
constexpr int REG_SCRUB_INTERVAL = 0x018;
constexpr int REG_WATCHDOG = 0x01c;
constexpr int REG_IRQ_STATUS = 0x020;
constexpr int REG_IRQ_ENABLE = 0x024;
constexpr int REG_DIR_CE_COUNT = 0x030;
constexpr int REG_DIR_UE_COUNT = 0x034;
constexpr int REG_LB_CE_COUNT = 0x038;
constexpr int REG_LB_UE_COUNT = 0x03c;
constexpr int REG_PARITY_COUNT = 0x040;
constexpr int REG_UNEXPECTED_COUNT = 0x044;
constexpr int REG_RETRY_COUNT = 0x048;
constexpr int REG_CREDIT_MISUSE_COUNT = 0x04c;
constexpr int REG_AXI_ERROR_COUNT = 0x050;
constexpr int REG_QUARANTINE_DROP_COUNT = 0x054;
constexpr int REG_DIR_ERR_LOG = 0x060;
constexpr int REG_REQ_ERR_LOG = 0x068;
constexpr int REG_ANSWER_ERR_LOG = 0x06c;
constexpr int REG_AXI_ERR_LOG = 0x070;
constexpr int REG_AXI_ERR_LINE_LO = 0x074;
constexpr int REG_AXI_ERR_LINE_HI = 0x078;
constexpr int REG_QUARANTINE0 = 0x080;
constexpr int REG_BCAST_SET0 = 0x0a0;
constexpr int REG_SCRUB_STATUS = 0x0c0;

// interrupt status bits
enum IrqBit : int {
    IRQ_DIR_CE = 0,
    IRQ_DIR_UE = 1,
    IRQ_LB_CE = 2,
    IRQ_LB_UE = 3,
    IRQ_AXI_READ = 4,
    IRQ_AXI_WRITE = 5,
    IRQ_REQ_PARITY = 6,
    IRQ_ANSWER_PARITY = 7,
    IRQ_UNEXPECTED = 8,
    IRQ_CREDIT_MISUSE = 9,
    IRQ_QUARANTINE = 10,
    IRQ_WATCHDOG = 11,
    IRQ_BCAST_OVERFLOW = 12,
    IRQ_LOST_LINE = 13,
    IRQ_ALC_ERROR = 14
};

constexpr uint32_t IRQ_BITS = 0x7fffu;
constexpr uint32_t IRQ_ENABLE_RESET = (1u << IRQ_DIR_UE) | (1u << IRQ_LB_UE) |
                                      (1u << IRQ_AXI_WRITE) | (1u << IRQ_QUARANTINE) |
                                      (1u << IRQ_WATCHDOG) | (1u << IRQ_BCAST_OVERFLOW) |
                                      (1u << IRQ_LOST_LINE) | (1u << IRQ_ALC_ERROR);

// log field codes
enum ReqErrKind { REQ_ERR_HEADER = 0, REQ_ERR_PAYLOAD = 1, REQ_ERR_MISUSE = 2,
                  REQ_ERR_QUARANTINED = 3 };
enum AnswerErrType { ANSWER_SNOOP_RESPONSE = 0, ANSWER_SNOOP_DATA = 1, ANSWER_WRITE_DATA = 2,
                     ANSWER_COMPACK = 3, ANSWER_PARITY = 4 };

const std::vector<RegSpec>& register_table();
const RegSpec* find_register(int offset);

// Expected register contents. Tests move it with the events they cause; a field the
// harness cannot predict is masked out of the comparison with dont_care.
class RasRegs {
public:
    RasRegs() { reset(); }

    void reset();
    uint32_t read(int offset) const;
    void write(int offset, uint32_t data);
    bool mapped(int offset) const { return find_register(offset) != nullptr; }

    // bits of a read that are not compared
    uint32_t dont_care(int offset) const;
    void set_dont_care(int offset, uint32_t bits) { loose_[index(offset)] = bits; }

    // events
    void count(int offset, uint64_t events = 1);
    void raise(int bit) { value_[index(REG_IRQ_STATUS)] |= 1u << bit; }
    void log(int offset, uint32_t value);  // first error after the valid bit was cleared
    void quarantine(int agent);
    bool irq() const;

    uint32_t snoop_timeout() const { return read(REG_SNOOP_TIMEOUT) & 0xffffu; }
    uint32_t watchdog() const { return read(REG_WATCHDOG) & 0xffffffu; }
    bool quarantined(int agent) const;

    static uint32_t req_log(int kind, int agent, int txn);
    static uint32_t answer_log(int type, int agent, int home_id, int attempt);

private:
    static int index(int offset) { return offset >> 2; }

    uint32_t value_[1024] = {};
    uint32_t loose_[1024] = {};
};

}  // namespace lhn
