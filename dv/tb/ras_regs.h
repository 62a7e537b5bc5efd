// Register model of the RAS unit, from the register table of the interface specification
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "common.h"

namespace lhn {

// REG_SYNC_START is SYNC_CANCEL, whose start bit is not compared, REG_SYNC_MARK is
// SYNC_OCCUPANCY, whose write sets the high-water mark to the entries taken now
enum RegAccess { REG_RO, REG_RW, REG_RW1C, REG_RC, REG_LOG, REG_BCAST, REG_SYNC_START,
                 REG_SYNC_MARK };

struct RegSpec {
    int offset;
    std::string name;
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
constexpr int REG_DIR_ERR_LOG = 0x060;
constexpr int REG_LB_ERR_LOG = 0x064;
constexpr int REG_REQ_ERR_LOG = 0x068;
constexpr int REG_ANSWER_ERR_LOG = 0x06c;
constexpr int REG_AXI_ERR_LOG = 0x070;
constexpr int REG_AXI_ERR_LINE_LO = 0x074;
constexpr int REG_AXI_ERR_LINE_HI = 0x078;
constexpr int REG_RECOVERY_LOG = 0x07c;
constexpr int REG_QUARANTINE0 = 0x080;
constexpr int REG_BCAST_SET0 = 0x0a0;
constexpr int REG_SCRUB_STATUS = 0x0c0;
constexpr int REG_BCAST_MODE = 0x0c4;
constexpr int REG_SYNC_CANCEL_LO = 0x0d0;
constexpr int REG_SYNC_CANCEL_HI = 0x0d4;
constexpr int REG_SYNC_CANCEL = 0x0d8;
constexpr int REG_SYNC_OCCUPANCY = 0x0dc;
constexpr int REG_SYNC_ERR_LOG = 0x0e0;
constexpr int REG_SYNC_ERR_ADDR_LO = 0x0e4;
constexpr int REG_SYNC_ERR_ADDR_HI = 0x0e8;
constexpr int REG_REDUCE_ERR_LOG = 0x0ec;
constexpr int REG_REDUCE_ERR_ADDR_LO = 0x0f0;
constexpr int REG_REDUCE_ERR_ADDR_HI = 0x0f4;
constexpr int REG_COUNTER0 = 0x100;

// event counters, at REG_COUNTER0 + 4k
enum Counter : int {
    CNT_DIR_CE = 0,
    CNT_DIR_UE,
    CNT_LB_CE,
    CNT_LB_UE,
    CNT_ALC_CE,
    CNT_ALC_UE,
    CNT_REQ_HEADER_PARITY,
    CNT_REQ_PAYLOAD_PARITY,
    CNT_SRSP_PARITY,
    CNT_DIN_HEADER_PARITY,
    CNT_DIN_PAYLOAD_PARITY,
    CNT_UNEXPECTED_ANSWER,
    CNT_DUPLICATE_ANSWER,
    CNT_UNEXPECTED_WRITE,
    CNT_CREDIT_MISUSE,
    CNT_RETRY,
    CNT_AXI_READ_ERROR,
    CNT_AXI_WRITE_ERROR,
    CNT_SNOOP_TIMEOUT,
    CNT_RESEND,
    CNT_QUARANTINE,
    CNT_QUARANTINE_DROP,
    CNT_REQ_QUARANTINED,
    CNT_WATCHDOG,
    CNT_CREDIT_RECLAIM,
    CNT_LOST_LINE,
    CNT_BCAST_OVERFLOW,
    CNT_QUARANTINE_RELEASE,
    CNT_SYNC_PARK,
    CNT_SYNC_WAKE,
    CNT_SYNC_NOT_QUEUED,
    CNT_SYNC_RELEASE_ERROR,
    CNT_SYNC_CANCEL,
    CNT_SYNC_QUARANTINE,
    CNT_SYNC_POISON,
    CNT_REDUCE,
    CNT_REDUCE_ERROR,
    COUNTERS
};

constexpr int counter_offset(int counter) { return REG_COUNTER0 + 4 * counter; }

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
    IRQ_ALC_UE = 14,
    IRQ_SNOOP_TIMEOUT = 15,
    IRQ_CREDIT_RECLAIM = 16,
    IRQ_QUARANTINED_TRAFFIC = 17
};

constexpr uint32_t IRQ_BITS = 0x3ffffu;
constexpr uint32_t IRQ_ENABLE_RESET = (1u << IRQ_DIR_UE) | (1u << IRQ_LB_UE) |
                                      (1u << IRQ_AXI_WRITE) | (1u << IRQ_QUARANTINE) |
                                      (1u << IRQ_WATCHDOG) | (1u << IRQ_BCAST_OVERFLOW) |
                                      (1u << IRQ_LOST_LINE) | (1u << IRQ_ALC_UE);

constexpr uint32_t LOG_VALID = 1u;
constexpr uint32_t LOG_OVERFLOW = 1u << 31;

// log causes
enum ReqErrCause { REQ_ERR_HEADER = 0, REQ_ERR_PAYLOAD = 1, REQ_ERR_MISUSE = 2,
                   REQ_ERR_FROM_QUARANTINED = 3, REQ_ERR_AGENT_QUARANTINED = 4 };
enum AnswerErrCause { ANSWER_UNEXPECTED = 0, ANSWER_DUPLICATE = 1, ANSWER_SRSP_PARITY = 2,
                      ANSWER_DIN_HEADER = 3, ANSWER_DIN_PAYLOAD = 4,
                      ANSWER_FROM_QUARANTINED = 5 };
enum AnswerMessage { MSG_SNOOP_RESPONSE = 0, MSG_COMPACK = 1, MSG_SNOOP_DATA = 2,
                     MSG_WRITE_DATA = 3 };
enum SyncErrCause { SYNC_ERR_RELEASE = 0, SYNC_ERR_POISONED_WORD = 1,
                    SYNC_ERR_MALFORMED_WORD = 2, SYNC_ERR_QUARANTINED = 3,
                    SYNC_ERR_BARRIER = 4, SYNC_ERR_HOLDER_QUARANTINED = 5 };
enum ReduceErrCause { REDUCE_ERR_MALFORMED = 0, REDUCE_ERR_PARTIAL_MASK = 1,
                      REDUCE_ERR_OPERAND_POISON = 2, REDUCE_ERR_LINE_POISON = 3,
                      REDUCE_ERR_ABANDONED = 4 };
enum RecoveryCause { RECOVERY_WRITE_DATA = 0, RECOVERY_COMPACK = 1, RECOVERY_CREDIT = 2,
                     RECOVERY_LOST_LINE = 3 };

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
    void count(int counter, uint64_t events = 1);
    void raise(int bit) { value_[index(REG_IRQ_STATUS)] |= 1u << bit; }
    // the first event of a log group after its valid bit was cleared; later ones overflow
    void log(int offset, uint32_t value);
    void quarantine(int agent);
    void memory_error(bool write, int resp, uint64_t line);
    void enter_broadcast_set(int set, int way);
    bool irq() const;

    uint32_t snoop_timeout() const { return read(REG_SNOOP_TIMEOUT) & 0xffffu; }
    uint32_t watchdog() const { return read(REG_WATCHDOG) & 0xffffffu; }
    uint32_t counter(int counter) const { return read(counter_offset(counter)); }
    bool quarantined(int agent) const;

    // SYNC_ERR_LOG keeps the last error and sets overflow when it replaces one
    void sync_error(int cause, int agent, int txn, uint64_t address);
    // REDUCE_ERR_LOG with its line address, and REDUCE_ERROR_COUNT
    void reduce_error(int cause, int agent, int txn, uint64_t line);
    // entries of the waiter table taken now, and the high-water mark with them
    void sync_occupancy(int entries);

    static uint32_t req_log(int cause, int agent, int txn);
    static uint32_t answer_log(int cause, int message, int op, int agent, int home_id,
                               int attempt);
    static uint32_t recovery_log(int cause, int agent, int home_id, int cls = 0);

private:
    static int index(int offset) { return offset >> 2; }

    int sync_entries_ = 0;
    uint32_t value_[1024] = {};
    uint32_t loose_[1024] = {};
};

}  // namespace lhn
