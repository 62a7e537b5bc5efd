/* latacunga-hn home node registers (APB4, 32-bit, byte offsets) */
#ifndef LHN_REGS_H
#define LHN_REGS_H

/* identity */
#define LHN_ID                       0x000u
#define LHN_ID_AGENTS_MASK           0x0000ffffu
#define LHN_ID_TRACKERS_SHIFT        16
#define LHN_ID_TRACKERS_MASK         0x00ff0000u
#define LHN_ID_REVISION_SHIFT        24
#define LHN_ID_REVISION_MASK         0xff000000u
#define LHN_GEOMETRY                 0x004u
#define LHN_GEOMETRY_SETS_MASK       0x0000ffffu
#define LHN_GEOMETRY_WAYS_SHIFT      16
#define LHN_GEOMETRY_WAYS_MASK       0x00ff0000u

/* control */
#define LHN_CTRL                     0x010u
#define LHN_CTRL_SCRUB_ENABLE        (1u << 0)
#define LHN_SNOOP_TIMEOUT            0x014u
#define LHN_SNOOP_TIMEOUT_MASK       0x0000ffffu
#define LHN_SNOOP_TIMEOUT_RESET      0x00000400u
#define LHN_SCRUB_INTERVAL           0x018u
#define LHN_SCRUB_INTERVAL_MASK      0x00ffffffu
#define LHN_SCRUB_INTERVAL_RESET     0x00001000u
#define LHN_SCRUB_INTERVAL_MIN       16u
#define LHN_WATCHDOG                 0x01cu
#define LHN_WATCHDOG_MASK            0x00ffffffu
#define LHN_WATCHDOG_RESET           0x0000ffffu

/* interrupt status (RW1C) and enable */
#define LHN_IRQ_STATUS               0x020u
#define LHN_IRQ_ENABLE               0x024u
#define LHN_IRQ_ENABLE_RESET         0x00007c2au
#define LHN_IRQ_MASK                 0x0003ffffu
#define LHN_IRQ_DIR_CE               (1u << 0)
#define LHN_IRQ_DIR_UE               (1u << 1)
#define LHN_IRQ_LB_CE                (1u << 2)
#define LHN_IRQ_LB_UE                (1u << 3)
#define LHN_IRQ_AXI_READ_ERROR       (1u << 4)
#define LHN_IRQ_AXI_WRITE_ERROR      (1u << 5)
#define LHN_IRQ_REQ_PARITY           (1u << 6)
#define LHN_IRQ_ANSWER_PARITY        (1u << 7)
#define LHN_IRQ_UNEXPECTED           (1u << 8)
#define LHN_IRQ_CREDIT_MISUSE        (1u << 9)
#define LHN_IRQ_QUARANTINE           (1u << 10)
#define LHN_IRQ_WATCHDOG             (1u << 11)
#define LHN_IRQ_BROADCAST_OVERFLOW   (1u << 12)
#define LHN_IRQ_LOST_LINE            (1u << 13)
#define LHN_IRQ_ALC_UE               (1u << 14)
#define LHN_IRQ_SNOOP_TIMEOUT        (1u << 15)
#define LHN_IRQ_CREDIT_RECLAIM       (1u << 16)
#define LHN_IRQ_QUARANTINED_TRAFFIC  (1u << 17)

/* logs: bit 0 valid (write 1 to clear and re-arm), bit 31 overflow */
#define LHN_LOG_VALID                (1u << 0)
#define LHN_LOG_OVERFLOW             (1u << 31)

#define LHN_DIR_ERR_LOG              0x060u
#define LHN_DIR_ERR_UNCORRECTABLE    (1u << 1)
#define LHN_DIR_ERR_WAY_SHIFT        4
#define LHN_DIR_ERR_WAY_MASK         0x000000f0u
#define LHN_DIR_ERR_SYNDROME_SHIFT   8
#define LHN_DIR_ERR_SYNDROME_MASK    0x0000ff00u
#define LHN_DIR_ERR_SET_SHIFT        16
#define LHN_DIR_ERR_SET_MASK         0x07ff0000u

#define LHN_LB_ERR_LOG               0x064u
#define LHN_LB_ERR_UNCORRECTABLE     (1u << 1)
#define LHN_LB_ERR_LINE_CACHE        (1u << 2)
#define LHN_LB_ERR_SYNDROME_SHIFT    8
#define LHN_LB_ERR_SYNDROME_MASK     0x0000ff00u
#define LHN_LB_ERR_INDEX_SHIFT       16
#define LHN_LB_ERR_INDEX_MASK        0x007f0000u

#define LHN_REQ_ERR_LOG              0x068u
#define LHN_REQ_ERR_CAUSE_SHIFT      1
#define LHN_REQ_ERR_CAUSE_MASK       0x0000000eu
#define LHN_REQ_ERR_HEADER_PARITY    0u
#define LHN_REQ_ERR_PAYLOAD_PARITY   1u
#define LHN_REQ_ERR_CREDIT_MISUSE    2u
#define LHN_REQ_ERR_QUARANTINED      3u
#define LHN_REQ_ERR_AGENT_QUARANTINE 4u
#define LHN_REQ_ERR_AGENT_SHIFT      8
#define LHN_REQ_ERR_AGENT_MASK       0x00007f00u
#define LHN_REQ_ERR_TXN_SHIFT        16
#define LHN_REQ_ERR_TXN_MASK         0x00ff0000u

#define LHN_ANSWER_ERR_LOG           0x06cu
#define LHN_ANSWER_ERR_CAUSE_SHIFT   1
#define LHN_ANSWER_ERR_CAUSE_MASK    0x0000000eu
#define LHN_ANSWER_ERR_UNEXPECTED    0u
#define LHN_ANSWER_ERR_DUPLICATE     1u
#define LHN_ANSWER_ERR_SRSP_PARITY   2u
#define LHN_ANSWER_ERR_DIN_HEADER    3u
#define LHN_ANSWER_ERR_DIN_PAYLOAD   4u
#define LHN_ANSWER_ERR_QUARANTINED   5u
#define LHN_ANSWER_ERR_MSG_SHIFT     4
#define LHN_ANSWER_ERR_MSG_MASK      0x00000030u
#define LHN_ANSWER_MSG_SNOOP_RSP     0u
#define LHN_ANSWER_MSG_COMPACK       1u
#define LHN_ANSWER_MSG_SNOOP_DATA    2u
#define LHN_ANSWER_MSG_WRITE_DATA    3u
#define LHN_ANSWER_ERR_OP_SHIFT      6
#define LHN_ANSWER_ERR_OP_MASK       0x000000c0u
#define LHN_ANSWER_ERR_AGENT_SHIFT   8
#define LHN_ANSWER_ERR_AGENT_MASK    0x00007f00u
#define LHN_ANSWER_ERR_HOME_SHIFT    16
#define LHN_ANSWER_ERR_HOME_MASK     0x007f0000u
#define LHN_ANSWER_ERR_ATTEMPT_SHIFT 24
#define LHN_ANSWER_ERR_ATTEMPT_MASK  0x03000000u

#define LHN_AXI_ERR_LOG              0x070u
#define LHN_AXI_ERR_WRITE            (1u << 1)
#define LHN_AXI_ERR_RESP_SHIFT       2
#define LHN_AXI_ERR_RESP_MASK        0x0000000cu
#define LHN_AXI_ERR_LINE_LO          0x074u
#define LHN_AXI_ERR_LINE_HI          0x078u
#define LHN_AXI_ERR_LINE_HI_MASK     0x000003ffu

#define LHN_RECOVERY_LOG             0x07cu
#define LHN_RECOVERY_CAUSE_SHIFT     1
#define LHN_RECOVERY_CAUSE_MASK      0x00000006u
#define LHN_RECOVERY_WRITE_DATA      0u
#define LHN_RECOVERY_COMPACK         1u
#define LHN_RECOVERY_CREDIT          2u
#define LHN_RECOVERY_LOST_LINE       3u
#define LHN_RECOVERY_AGENT_SHIFT     8
#define LHN_RECOVERY_AGENT_MASK      0x00007f00u
#define LHN_RECOVERY_HOME_SHIFT      16
#define LHN_RECOVERY_HOME_MASK       0x007f0000u
#define LHN_RECOVERY_CLASS           (1u << 23)

/* quarantine, agent 32i+b in bit b of register i, write 1 to release */
#define LHN_QUARANTINE(i)            (0x080u + 4u * (unsigned)(i))
#define LHN_QUARANTINE_REGS          4

/* broadcast-set table, a write with bit 31 clear clears the entry */
#define LHN_BCAST_SET(i)             (0x0a0u + 4u * (unsigned)(i))
#define LHN_BCAST_SETS               8
#define LHN_BCAST_WAYS_MASK          0x0000ffffu
#define LHN_BCAST_SET_SHIFT          16
#define LHN_BCAST_SET_MASK           0x07ff0000u
#define LHN_BCAST_VALID              (1u << 31)
#define LHN_BCAST_MODE               0x0c4u
#define LHN_BCAST_MODE_ALL           (1u << 0)

/* barrier and queue-lock unit: cancel, occupancy and error log */
#define LHN_SYNC_CANCEL_LO           0x0d0u
#define LHN_SYNC_CANCEL_LO_MASK      0xfffffff8u
#define LHN_SYNC_CANCEL_HI           0x0d4u
#define LHN_SYNC_CANCEL_HI_MASK      0x0000ffffu
#define LHN_SYNC_CANCEL              0x0d8u
#define LHN_SYNC_CANCEL_START        (1u << 0)
#define LHN_SYNC_CANCEL_ALL          (1u << 1)
#define LHN_SYNC_OCCUPANCY           0x0dcu
#define LHN_SYNC_OCCUPANCY_NOW_MASK  0x0000ffffu
#define LHN_SYNC_OCCUPANCY_HIGH_SHIFT 16
#define LHN_SYNC_OCCUPANCY_HIGH_MASK 0xffff0000u
#define LHN_SYNC_ERR_LOG             0x0e0u
#define LHN_SYNC_ERR_CAUSE_SHIFT     1
#define LHN_SYNC_ERR_CAUSE_MASK      0x0000000eu
#define LHN_SYNC_ERR_RELEASE         0u
#define LHN_SYNC_ERR_POISONED        1u
#define LHN_SYNC_ERR_MALFORMED       2u
#define LHN_SYNC_ERR_QUARANTINED     3u
#define LHN_SYNC_ERR_BARRIER         4u
#define LHN_SYNC_ERR_HOLDER          5u
#define LHN_SYNC_ERR_AGENT_SHIFT     8
#define LHN_SYNC_ERR_AGENT_MASK      0x00007f00u
#define LHN_SYNC_ERR_TXN_SHIFT       16
#define LHN_SYNC_ERR_TXN_MASK        0x00ff0000u
#define LHN_SYNC_ERR_ADDR_LO         0x0e4u
#define LHN_SYNC_ERR_ADDR_LO_MASK    0xfffffff8u
#define LHN_SYNC_ERR_ADDR_HI         0x0e8u
#define LHN_SYNC_ERR_ADDR_HI_MASK    0x0000ffffu

/* line reductions: error log, first error after a clear */
#define LHN_REDUCE_ERR_LOG           0x0ecu
#define LHN_REDUCE_ERR_CAUSE_SHIFT   1
#define LHN_REDUCE_ERR_CAUSE_MASK    0x0000000eu
#define LHN_REDUCE_ERR_MALFORMED     0u
#define LHN_REDUCE_ERR_PARTIAL_MASK  1u
#define LHN_REDUCE_ERR_OPERAND_POISON 2u
#define LHN_REDUCE_ERR_LINE_POISON   3u
#define LHN_REDUCE_ERR_ABANDONED     4u
#define LHN_REDUCE_ERR_AGENT_SHIFT   8
#define LHN_REDUCE_ERR_AGENT_MASK    0x00007f00u
#define LHN_REDUCE_ERR_TXN_SHIFT     16
#define LHN_REDUCE_ERR_TXN_MASK      0x00ff0000u
#define LHN_REDUCE_ERR_ADDR_LO       0x0f0u
#define LHN_REDUCE_ERR_ADDR_LO_MASK  0xffffffc0u
#define LHN_REDUCE_ERR_ADDR_HI       0x0f4u
#define LHN_REDUCE_ERR_ADDR_HI_MASK  0x0000ffffu

/* patrol scrubber */
#define LHN_SCRUB_STATUS             0x0c0u
#define LHN_SCRUB_NEXT_SET_MASK      0x000007ffu
#define LHN_SCRUB_PASS_DONE          (1u << 31)

/* event counters, saturating, any write clears */
#define LHN_COUNT(k)                 (0x100u + 4u * (unsigned)(k))
#define LHN_COUNTERS                 28
#define LHN_CNT_DIR_CE               0
#define LHN_CNT_DIR_UE               1
#define LHN_CNT_LB_CE                2
#define LHN_CNT_LB_UE                3
#define LHN_CNT_ALC_CE               4
#define LHN_CNT_ALC_UE               5
#define LHN_CNT_REQ_HEADER_PARITY    6
#define LHN_CNT_REQ_PAYLOAD_PARITY   7
#define LHN_CNT_SRSP_PARITY          8
#define LHN_CNT_DIN_HEADER_PARITY    9
#define LHN_CNT_DIN_PAYLOAD_PARITY   10
#define LHN_CNT_UNEXPECTED_ANSWER    11
#define LHN_CNT_DUPLICATE_ANSWER     12
#define LHN_CNT_UNEXPECTED_WRITE     13
#define LHN_CNT_CREDIT_MISUSE        14
#define LHN_CNT_RETRY                15
#define LHN_CNT_AXI_READ_ERROR       16
#define LHN_CNT_AXI_WRITE_ERROR      17
#define LHN_CNT_SNOOP_TIMEOUT        18
#define LHN_CNT_RESEND               19
#define LHN_CNT_QUARANTINE           20
#define LHN_CNT_QUARANTINE_DROP      21
#define LHN_CNT_REQ_QUARANTINED      22
#define LHN_CNT_WATCHDOG             23
#define LHN_CNT_CREDIT_RECLAIM       24
#define LHN_CNT_LOST_LINE            25
#define LHN_CNT_BCAST_OVERFLOW       26
#define LHN_CNT_QUARANTINE_RELEASE   27

/* sync counters, after the event counters at LHN_COUNT(k) */
#define LHN_SYNC_COUNTERS            7
#define LHN_CNT_SYNC_PARK            28
#define LHN_CNT_SYNC_WAKE            29
#define LHN_CNT_SYNC_NOT_QUEUED      30
#define LHN_CNT_SYNC_RELEASE_ERROR   31
#define LHN_CNT_SYNC_CANCEL          32
#define LHN_CNT_SYNC_QUARANTINE      33
#define LHN_CNT_SYNC_POISON          34

/* reduction counters, after the sync counters at LHN_COUNT(k) */
#define LHN_REDUCE_COUNTERS          2
#define LHN_CNT_REDUCE               35
#define LHN_CNT_REDUCE_ERROR         36

#endif
