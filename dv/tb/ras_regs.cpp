#include "ras_regs.h"

#include <algorithm>

namespace lhn {

namespace {

std::vector<RegSpec> build_table() {
    std::vector<RegSpec> table = {
        {REG_ID, "ID", REG_RO, 0xffffffffu,
         static_cast<uint32_t>(AGENTS) | (static_cast<uint32_t>(TRACKERS) << 16) | (1u << 24)},
        {REG_GEOMETRY, "GEOMETRY", REG_RO, 0x00ffffffu,
         static_cast<uint32_t>(SETS) | (static_cast<uint32_t>(WAYS) << 16)},
        {REG_CTRL, "CTRL", REG_RW, 0x3u, 0},
        {REG_SNOOP_TIMEOUT, "SNOOP_TIMEOUT", REG_RW, 0xffffu, 1024},
        {REG_SCRUB_INTERVAL, "SCRUB_INTERVAL", REG_RW, 0xffffffu, 4096},
        {REG_WATCHDOG, "WATCHDOG", REG_RW, 0xffffffu, 65535},
        {REG_IRQ_STATUS, "IRQ_STATUS", REG_RW1C, IRQ_BITS, 0},
        {REG_IRQ_ENABLE, "IRQ_ENABLE", REG_RW, IRQ_BITS, IRQ_ENABLE_RESET},
        {REG_DIR_CE_COUNT, "DIR_CE_COUNT", REG_COUNTER, 0xffffffffu, 0},
        {REG_DIR_UE_COUNT, "DIR_UE_COUNT", REG_COUNTER, 0xffffffffu, 0},
        {REG_LB_CE_COUNT, "LB_CE_COUNT", REG_COUNTER, 0xffffffffu, 0},
        {REG_LB_UE_COUNT, "LB_UE_COUNT", REG_COUNTER, 0xffffffffu, 0},
        {REG_PARITY_COUNT, "PARITY_COUNT", REG_COUNTER, 0xffffffffu, 0},
        {REG_UNEXPECTED_COUNT, "UNEXPECTED_COUNT", REG_COUNTER, 0xffffffffu, 0},
        {REG_RETRY_COUNT, "RETRY_COUNT", REG_COUNTER, 0xffffffffu, 0},
        {REG_CREDIT_MISUSE_COUNT, "CREDIT_MISUSE_COUNT", REG_COUNTER, 0xffffffffu, 0},
        {REG_AXI_ERROR_COUNT, "AXI_ERROR_COUNT", REG_COUNTER, 0xffffffffu, 0},
        {REG_QUARANTINE_DROP_COUNT, "QUARANTINE_DROP_COUNT", REG_COUNTER, 0xffffffffu, 0},
        {REG_DIR_ERR_LOG, "DIR_ERR_LOG", REG_RW1C, 0x07fffff3u, 0},
        {REG_REQ_ERR_LOG, "REQ_ERR_LOG", REG_RW1C, 0x00ff7f07u, 0},
        {REG_ANSWER_ERR_LOG, "ANSWER_ERR_LOG", REG_RW1C, 0x037f7f0fu, 0},
        {REG_AXI_ERR_LOG, "AXI_ERR_LOG", REG_RW1C, 0x0000000fu, 0},
        {REG_AXI_ERR_LINE_LO, "AXI_ERR_LINE_LO", REG_RO, 0xffffffffu, 0},
        {REG_AXI_ERR_LINE_HI, "AXI_ERR_LINE_HI", REG_RO, 0x3ffu, 0},
        {REG_SCRUB_STATUS, "SCRUB_STATUS", REG_RO, 0x800007ffu, 0},
    };
    static const char* quarantine_names[] = {"QUARANTINE0", "QUARANTINE1", "QUARANTINE2",
                                             "QUARANTINE3"};
    for (int i = 0; i < 4; ++i) {
        const int first = 32 * i;
        const int count = std::clamp(AGENTS - first, 0, 32);
        const uint32_t mask = count == 32 ? 0xffffffffu : (1u << count) - 1u;
        table.push_back({REG_QUARANTINE0 + 4 * i, quarantine_names[i], REG_RW1C, mask, 0});
    }
    static const char* bcast_names[] = {"BCAST_SET0", "BCAST_SET1", "BCAST_SET2", "BCAST_SET3",
                                        "BCAST_SET4", "BCAST_SET5", "BCAST_SET6", "BCAST_SET7"};
    for (int i = 0; i < 8; ++i)
        table.push_back({REG_BCAST_SET0 + 4 * i, bcast_names[i], REG_RW, 0x87ffffffu, 0});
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
    std::fill(std::begin(value_), std::end(value_), 0u);
    std::fill(std::begin(loose_), std::end(loose_), 0u);
    for (const RegSpec& spec : register_table()) value_[index(spec.offset)] = spec.reset;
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
        case REG_COUNTER:
            value = 0;
            break;
        case REG_RW1C:
            // a log clears as a whole when its valid bit is written, so it can take the next
            // first error
            if (offset >= REG_DIR_ERR_LOG && offset <= REG_AXI_ERR_LOG) {
                if (data & 1u) {
                    value = 0;
                    if (offset == REG_AXI_ERR_LOG) {
                        value_[index(REG_AXI_ERR_LINE_LO)] = 0;
                        value_[index(REG_AXI_ERR_LINE_HI)] = 0;
                    }
                }
            } else {
                value &= ~(data & spec->mask);
            }
            break;
    }
}

void RasRegs::count(int offset, uint64_t events) {
    uint32_t& value = value_[index(offset)];
    const uint64_t sum = static_cast<uint64_t>(value) + events;
    value = sum > 0xffffffffull ? 0xffffffffu : static_cast<uint32_t>(sum);
}

void RasRegs::log(int offset, uint32_t entry) {
    uint32_t& value = value_[index(offset)];
    if (value & 1u) return;
    value = entry | 1u;
}

void RasRegs::quarantine(int agent) {
    value_[index(REG_QUARANTINE0 + 4 * (agent / 32))] |= 1u << (agent % 32);
    raise(IRQ_QUARANTINE);
}

bool RasRegs::quarantined(int agent) const {
    return (read(REG_QUARANTINE0 + 4 * (agent / 32)) >> (agent % 32)) & 1u;
}

bool RasRegs::irq() const {
    return (read(REG_IRQ_STATUS) & read(REG_IRQ_ENABLE)) != 0;
}

uint32_t RasRegs::req_log(int kind, int agent, int txn) {
    return 1u | (static_cast<uint32_t>(kind) << 1) | (static_cast<uint32_t>(agent) << 8) |
           (static_cast<uint32_t>(txn & 0xff) << 16);
}

uint32_t RasRegs::answer_log(int type, int agent, int home_id, int attempt) {
    return 1u | (static_cast<uint32_t>(type) << 1) | (static_cast<uint32_t>(agent) << 8) |
           (static_cast<uint32_t>(home_id & 0x7f) << 16) |
           (static_cast<uint32_t>(attempt & 3) << 24);
}

}  // namespace lhn
