#include "ras_regs.h"

#include <algorithm>

namespace lhn {

namespace {

const char* const counter_names[COUNTERS] = {
    "DIR_CE_COUNT", "DIR_UE_COUNT", "LB_CE_COUNT", "LB_UE_COUNT", "ALC_CE_COUNT",
    "ALC_UE_COUNT", "REQ_HEADER_PARITY_COUNT", "REQ_PAYLOAD_PARITY_COUNT",
    "SRSP_PARITY_COUNT", "DIN_HEADER_PARITY_COUNT", "DIN_PAYLOAD_PARITY_COUNT",
    "UNEXPECTED_ANSWER_COUNT", "DUPLICATE_ANSWER_COUNT", "UNEXPECTED_WRITE_COUNT",
    "CREDIT_MISUSE_COUNT", "RETRY_COUNT", "AXI_READ_ERROR_COUNT", "AXI_WRITE_ERROR_COUNT",
    "SNOOP_TIMEOUT_COUNT", "RESEND_COUNT", "QUARANTINE_COUNT", "QUARANTINE_DROP_COUNT",
    "REQ_QUARANTINED_COUNT", "WATCHDOG_COUNT", "CREDIT_RECLAIM_COUNT", "LOST_LINE_COUNT",
    "BCAST_OVERFLOW_COUNT", "QUARANTINE_RELEASE_COUNT", "SYNC_PARK_COUNT", "SYNC_WAKE_COUNT",
    "SYNC_NOT_QUEUED_COUNT", "SYNC_RELEASE_ERROR_COUNT", "SYNC_CANCEL_COUNT",
    "SYNC_QUARANTINE_COUNT", "SYNC_POISON_COUNT", "REDUCE_COUNT", "REDUCE_ERROR_COUNT"};

std::vector<RegSpec> build_table() {
    std::vector<RegSpec> table = {
        {REG_ID, "ID", REG_RO, 0xffffffffu,
         static_cast<uint32_t>(AGENTS) | (static_cast<uint32_t>(TRACKERS) << 16) | (1u << 24)},
        {REG_GEOMETRY, "GEOMETRY", REG_RO, 0x00ffffffu,
         static_cast<uint32_t>(SETS) | (static_cast<uint32_t>(WAYS) << 16)},
        {REG_CTRL, "CTRL", REG_RW, 0x1u, 0},
        {REG_SNOOP_TIMEOUT, "SNOOP_TIMEOUT", REG_RW, 0xffffu, 0x400},
        {REG_SCRUB_INTERVAL, "SCRUB_INTERVAL", REG_RW, 0xffffffu, 0x1000},
        {REG_WATCHDOG, "WATCHDOG", REG_RW, 0xffffffu, 0xffff},
        {REG_IRQ_STATUS, "IRQ_STATUS", REG_RW1C, IRQ_BITS, 0},
        {REG_IRQ_ENABLE, "IRQ_ENABLE", REG_RW, IRQ_BITS, IRQ_ENABLE_RESET},
        {REG_DIR_ERR_LOG, "DIR_ERR_LOG", REG_LOG, 0x87fffff3u, 0},
        {REG_LB_ERR_LOG, "LB_ERR_LOG", REG_LOG, 0x807fff07u, 0},
        {REG_REQ_ERR_LOG, "REQ_ERR_LOG", REG_LOG, 0x80ff7f0fu, 0},
        {REG_ANSWER_ERR_LOG, "ANSWER_ERR_LOG", REG_LOG, 0x837f7fffu, 0},
        {REG_AXI_ERR_LOG, "AXI_ERR_LOG", REG_LOG, 0x8000000fu, 0},
        {REG_AXI_ERR_LINE_LO, "AXI_ERR_LINE_LO", REG_RO, 0xffffffffu, 0},
        {REG_AXI_ERR_LINE_HI, "AXI_ERR_LINE_HI", REG_RO, 0x3ffu, 0},
        {REG_RECOVERY_LOG, "RECOVERY_LOG", REG_LOG, 0x80ff7f07u, 0},
        {REG_SCRUB_STATUS, "SCRUB_STATUS", REG_RO, 0x800007ffu, 0},
        {REG_BCAST_MODE, "BCAST_MODE", REG_RW1C, 0x1u, 0},
    };
    for (int i = 0; i < 4; ++i) {
        const int first = 32 * i;
        const int count = std::clamp(AGENTS - first, 0, 32);
        const uint32_t mask = count == 32 ? 0xffffffffu : (1u << count) - 1u;
        table.push_back({REG_QUARANTINE0 + 4 * i, "QUARANTINE" + std::to_string(i), REG_RW1C,
                         mask, 0});
    }
    for (int i = 0; i < 8; ++i)
        table.push_back({REG_BCAST_SET0 + 4 * i, "BCAST_SET" + std::to_string(i), REG_BCAST,
                         0x87ffffffu, 0});
    if (SYNC_CONNECTED) {
        table.push_back({REG_SYNC_CANCEL_LO, "SYNC_CANCEL_LO", REG_RW, 0xfffffff8u, 0});
        table.push_back({REG_SYNC_CANCEL_HI, "SYNC_CANCEL_HI", REG_RW, 0xffffu, 0});
        table.push_back({REG_SYNC_CANCEL, "SYNC_CANCEL", REG_SYNC_START, 0x3u, 0});
        table.push_back({REG_SYNC_OCCUPANCY, "SYNC_OCCUPANCY", REG_SYNC_MARK, 0xffffffffu, 0});
        table.push_back({REG_SYNC_ERR_LOG, "SYNC_ERR_LOG", REG_LOG, 0x80ff7f0fu, 0});
        table.push_back({REG_SYNC_ERR_ADDR_LO, "SYNC_ERR_ADDR_LO", REG_RO, 0xfffffff8u, 0});
        table.push_back({REG_SYNC_ERR_ADDR_HI, "SYNC_ERR_ADDR_HI", REG_RO, 0xffffu, 0});
    }
    if (REDUCE_CONNECTED) {
        table.push_back({REG_REDUCE_ERR_LOG, "REDUCE_ERR_LOG", REG_LOG, 0x80ff7f0fu, 0});
        table.push_back({REG_REDUCE_ERR_ADDR_LO, "REDUCE_ERR_ADDR_LO", REG_RO, 0xffffffc0u, 0});
        table.push_back({REG_REDUCE_ERR_ADDR_HI, "REDUCE_ERR_ADDR_HI", REG_RO, 0xffffu, 0});
    }
    const int counters = REDUCE_CONNECTED ? COUNTERS
                         : SYNC_CONNECTED ? CNT_REDUCE
                                          : CNT_SYNC_PARK;
    for (int k = 0; k < counters; ++k)
        table.push_back({counter_offset(k), counter_names[k], REG_RC, 0xffffffffu, 0});
    std::sort(table.begin(), table.end(),
              [](const RegSpec& a, const RegSpec& b) { return a.offset < b.offset; });
    return table;
}

}  // namespace

const std::vector<RegSpec>& register_table() {
    static const std::vector<RegSpec> table = build_table();
    return table;
}

const RegSpec* find_register(int offset) {
    for (const RegSpec& spec : register_table())
        if (spec.offset == offset) return &spec;
    return nullptr;
}

void RasRegs::reset() {
    sync_entries_ = 0;
    std::fill(std::begin(value_), std::end(value_), 0u);
    std::fill(std::begin(loose_), std::end(loose_), 0u);
    for (const RegSpec& spec : register_table()) value_[index(spec.offset)] = spec.reset;
    loose_[index(REG_SYNC_CANCEL)] = 1u;
}

uint32_t RasRegs::read(int offset) const {
    const RegSpec* spec = find_register(offset);
    return spec ? value_[index(offset)] & spec->mask : 0u;
}

uint32_t RasRegs::dont_care(int offset) const { return loose_[index(offset)]; }

void RasRegs::write(int offset, uint32_t data) {
    const RegSpec* spec = find_register(offset);
    if (!spec) return;
    uint32_t& value = value_[index(offset)];
    switch (spec->access) {
        case REG_RO:
            break;
        case REG_RW:
            value = data & spec->mask;
            break;
        case REG_RC:
            value = 0;
            break;
        case REG_RW1C:
            value &= ~(data & spec->mask);
            break;
        case REG_LOG:
            // the address of a cleared sync error is not defined until the next one
            if ((data & LOG_VALID) && offset == REG_SYNC_ERR_LOG) {
                loose_[index(REG_SYNC_ERR_ADDR_LO)] = 0xffffffffu;
                loose_[index(REG_SYNC_ERR_ADDR_HI)] = 0xffffffffu;
            }
            if ((data & LOG_VALID) && offset == REG_REDUCE_ERR_LOG) {
                loose_[index(REG_REDUCE_ERR_ADDR_LO)] = 0xffffffffu;
                loose_[index(REG_REDUCE_ERR_ADDR_HI)] = 0xffffffffu;
            }
            if (data & LOG_VALID)
                value = 0;
            else if (data & LOG_OVERFLOW)
                value &= ~LOG_OVERFLOW;
            break;
        case REG_BCAST:
            // software can only clear an entry
            if (!(data & (1u << 31))) value = 0;
            break;
        case REG_SYNC_START:
            // the start bit reads 1 only until the cancel takes effect
            value = data & spec->mask & ~1u;
            break;
        case REG_SYNC_MARK:
            value = static_cast<uint32_t>(sync_entries_) * 0x10001u;
            break;
    }
}

void RasRegs::sync_error(int cause, int agent, int txn, uint64_t address) {
    uint32_t& value = value_[index(REG_SYNC_ERR_LOG)];
    const uint32_t overflow = (value & LOG_VALID) ? LOG_OVERFLOW : 0u;
    value = LOG_VALID | overflow | (static_cast<uint32_t>(cause) << 1) |
            (static_cast<uint32_t>(agent & 0x7f) << 8) | (static_cast<uint32_t>(txn & 0xff) << 16);
    loose_[index(REG_SYNC_ERR_ADDR_LO)] = loose_[index(REG_SYNC_ERR_ADDR_HI)] = 0;
    value_[index(REG_SYNC_ERR_ADDR_LO)] = static_cast<uint32_t>(address) & 0xfffffff8u;
    value_[index(REG_SYNC_ERR_ADDR_HI)] = static_cast<uint32_t>(address >> 32) & 0xffffu;
}

// The address registers are captured with the first error after a clear, the line
// address bits in place.
void RasRegs::reduce_error(int cause, int agent, int txn, uint64_t line) {
    count(CNT_REDUCE_ERROR);
    if (!(value_[index(REG_REDUCE_ERR_LOG)] & LOG_VALID)) {
        const uint64_t address = line << LINE_OFFSET_W;
        loose_[index(REG_REDUCE_ERR_ADDR_LO)] = loose_[index(REG_REDUCE_ERR_ADDR_HI)] = 0;
        value_[index(REG_REDUCE_ERR_ADDR_LO)] = static_cast<uint32_t>(address) & 0xffffffc0u;
        value_[index(REG_REDUCE_ERR_ADDR_HI)] = static_cast<uint32_t>(address >> 32) & 0xffffu;
    }
    log(REG_REDUCE_ERR_LOG, (static_cast<uint32_t>(cause) << 1) |
                                (static_cast<uint32_t>(agent & 0x7f) << 8) |
                                (static_cast<uint32_t>(txn & 0xff) << 16));
}

void RasRegs::sync_occupancy(int entries) {
    sync_entries_ = entries;
    uint32_t& value = value_[index(REG_SYNC_OCCUPANCY)];
    const uint32_t mark = std::max<uint32_t>(value >> 16, static_cast<uint32_t>(entries));
    value = (mark << 16) | static_cast<uint32_t>(entries);
}

void RasRegs::count(int counter, uint64_t events) {
    uint32_t& value = value_[index(counter_offset(counter))];
    const uint64_t sum = static_cast<uint64_t>(value) + events;
    value = sum > 0xffffffffull ? 0xffffffffu : static_cast<uint32_t>(sum);
}

// The way joins the set's entry, or the set takes the lowest free entry. A ninth set
// turns on broadcast mode instead.
void RasRegs::enter_broadcast_set(int set, int way) {
    constexpr uint32_t valid = 1u << 31;
    for (int i = 0; i < 8; ++i) {
        uint32_t& entry = value_[index(REG_BCAST_SET0 + 4 * i)];
        if ((entry & valid) && static_cast<int>((entry >> 16) & 0x7ffu) == set) {
            entry |= 1u << way;
            return;
        }
    }
    for (int i = 0; i < 8; ++i) {
        uint32_t& entry = value_[index(REG_BCAST_SET0 + 4 * i)];
        if (!(entry & valid)) {
            entry = valid | (static_cast<uint32_t>(set) << 16) | (1u << way);
            return;
        }
    }
    value_[index(REG_BCAST_MODE)] |= 1u;
    count(CNT_BCAST_OVERFLOW);
    raise(IRQ_BCAST_OVERFLOW);
}

void RasRegs::log(int offset, uint32_t entry) {
    uint32_t& value = value_[index(offset)];
    if (value & LOG_VALID)
        value |= LOG_OVERFLOW;
    else
        value = entry | LOG_VALID;
}

void RasRegs::memory_error(bool write, int resp, uint64_t line) {
    count(write ? CNT_AXI_WRITE_ERROR : CNT_AXI_READ_ERROR);
    raise(write ? IRQ_AXI_WRITE : IRQ_AXI_READ);
    if (!(value_[index(REG_AXI_ERR_LOG)] & LOG_VALID)) {
        value_[index(REG_AXI_ERR_LINE_LO)] = static_cast<uint32_t>(line);
        value_[index(REG_AXI_ERR_LINE_HI)] = static_cast<uint32_t>(line >> 32) & 0x3ffu;
    }
    log(REG_AXI_ERR_LOG, (write ? 2u : 0u) | (static_cast<uint32_t>(resp & 3) << 2));
}

void RasRegs::quarantine(int agent) {
    value_[index(REG_QUARANTINE0 + 4 * (agent / 32))] |= 1u << (agent % 32);
}

bool RasRegs::quarantined(int agent) const {
    return (read(REG_QUARANTINE0 + 4 * (agent / 32)) >> (agent % 32)) & 1u;
}

bool RasRegs::irq() const {
    return (read(REG_IRQ_STATUS) & read(REG_IRQ_ENABLE)) != 0;
}

uint32_t RasRegs::req_log(int cause, int agent, int txn) {
    return LOG_VALID | (static_cast<uint32_t>(cause) << 1) |
           (static_cast<uint32_t>(agent & 0x7f) << 8) | (static_cast<uint32_t>(txn & 0xff) << 16);
}

uint32_t RasRegs::answer_log(int cause, int message, int op, int agent, int home_id,
                             int attempt) {
    return LOG_VALID | (static_cast<uint32_t>(cause) << 1) |
           (static_cast<uint32_t>(message) << 4) | (static_cast<uint32_t>(op & 3) << 6) |
           (static_cast<uint32_t>(agent & 0x7f) << 8) |
           (static_cast<uint32_t>(home_id & 0x7f) << 16) |
           (static_cast<uint32_t>(attempt & 3) << 24);
}

uint32_t RasRegs::recovery_log(int cause, int agent, int home_id, int cls) {
    return LOG_VALID | (static_cast<uint32_t>(cause) << 1) |
           (static_cast<uint32_t>(agent & 0x7f) << 8) |
           (static_cast<uint32_t>(home_id & 0x7f) << 16) | (static_cast<uint32_t>(cls & 1) << 23);
}

}  // namespace lhn
