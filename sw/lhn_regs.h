/* latacunga-hn home node registers (APB4, 32-bit, byte offsets) */
#ifndef LHN_REGS_H
#define LHN_REGS_H

/* identity */
#define LHN_ID                     0x000u
#define LHN_ID_AGENTS_MASK         0x0000ffffu
#define LHN_ID_TRACKERS_SHIFT      16
#define LHN_ID_TRACKERS_MASK       0x00ff0000u
#define LHN_ID_REVISION_SHIFT      24
#define LHN_ID_REVISION_MASK       0xff000000u
#define LHN_GEOMETRY               0x004u
#define LHN_GEOMETRY_SETS_MASK     0x0000ffffu
#define LHN_GEOMETRY_WAYS_SHIFT    16
#define LHN_GEOMETRY_WAYS_MASK     0x00ff0000u

/* control */
#define LHN_CTRL                   0x010u
#define LHN_CTRL_SCRUB_ENABLE      (1u << 0)
#define LHN_CTRL_BROADCAST_ALL     (1u << 1)
#define LHN_SNOOP_TIMEOUT          0x014u
#define LHN_SNOOP_TIMEOUT_MASK     0x0000ffffu
#define LHN_SCRUB_INTERVAL         0x018u
#define LHN_SCRUB_INTERVAL_MASK    0x00ffffffu
#define LHN_WATCHDOG               0x01cu
#define LHN_WATCHDOG_MASK          0x00ffffffu

/* interrupt status and enable */
#define LHN_IRQ_STATUS             0x020u
#define LHN_IRQ_ENABLE             0x024u
#define LHN_IRQ_DIR_CE             (1u << 0)
#define LHN_IRQ_DIR_UE             (1u << 1)
#define LHN_IRQ_LB_CE              (1u << 2)
#define LHN_IRQ_LB_UE              (1u << 3)
#define LHN_IRQ_AXI_READ_ERROR     (1u << 4)
#define LHN_IRQ_AXI_WRITE_ERROR    (1u << 5)
#define LHN_IRQ_REQ_PARITY         (1u << 6)
#define LHN_IRQ_ANSWER_PARITY      (1u << 7)
#define LHN_IRQ_UNEXPECTED         (1u << 8)
#define LHN_IRQ_CREDIT_MISUSE      (1u << 9)
#define LHN_IRQ_QUARANTINE         (1u << 10)
#define LHN_IRQ_WATCHDOG           (1u << 11)
#define LHN_IRQ_BROADCAST_OVERFLOW (1u << 12)
#define LHN_IRQ_LOST_LINE          (1u << 13)
#define LHN_IRQ_ALC_ERROR          (1u << 14)

/* error counters, saturating, any write clears */
#define LHN_DIR_CE_COUNT           0x030u
#define LHN_DIR_UE_COUNT           0x034u
#define LHN_LB_CE_COUNT            0x038u
#define LHN_LB_UE_COUNT            0x03cu
#define LHN_PARITY_COUNT           0x040u
#define LHN_UNEXPECTED_COUNT       0x044u
#define LHN_RETRY_COUNT            0x048u
#define LHN_CREDIT_MISUSE_COUNT    0x04cu
#define LHN_AXI_ERROR_COUNT        0x050u
#define LHN_QUARANTINE_DROP_COUNT  0x054u

/* error logs, first event after clearing the valid bit */
#define LHN_DIR_ERR_LOG            0x060u
#define LHN_DIR_ERR_VALID          (1u << 0)
#define LHN_DIR_ERR_UNCORRECTABLE  (1u << 1)
#define LHN_DIR_ERR_WAY_SHIFT      4
#define LHN_DIR_ERR_WAY_MASK       0x000000f0u
#define LHN_DIR_ERR_SYNDROME_SHIFT 8
#define LHN_DIR_ERR_SYNDROME_MASK  0x0000ff00u
#define LHN_DIR_ERR_SET_SHIFT      16
#define LHN_DIR_ERR_SET_MASK       0x07ff0000u

#define LHN_REQ_ERR_LOG            0x068u
#define LHN_REQ_ERR_VALID          (1u << 0)
#define LHN_REQ_ERR_KIND_SHIFT     1
#define LHN_REQ_ERR_KIND_MASK      0x00000006u
#define LHN_REQ_ERR_AGENT_SHIFT    8
#define LHN_REQ_ERR_AGENT_MASK     0x00007f00u
#define LHN_REQ_ERR_TXN_SHIFT      16
#define LHN_REQ_ERR_TXN_MASK       0x00ff0000u

#define LHN_ANSWER_ERR_LOG         0x06cu
#define LHN_ANSWER_ERR_VALID       (1u << 0)
#define LHN_ANSWER_ERR_TYPE_SHIFT  1
#define LHN_ANSWER_ERR_TYPE_MASK   0x0000000eu
#define LHN_ANSWER_ERR_AGENT_SHIFT 8
#define LHN_ANSWER_ERR_AGENT_MASK  0x00007f00u
#define LHN_ANSWER_ERR_HOME_SHIFT  16
#define LHN_ANSWER_ERR_HOME_MASK   0x007f0000u
#define LHN_ANSWER_ERR_ATTEMPT_SHIFT 24
#define LHN_ANSWER_ERR_ATTEMPT_MASK  0x03000000u

#define LHN_AXI_ERR_LOG            0x070u
#define LHN_AXI_ERR_VALID          (1u << 0)
#define LHN_AXI_ERR_WRITE          (1u << 1)
#define LHN_AXI_ERR_RESP_SHIFT     2
#define LHN_AXI_ERR_RESP_MASK      0x0000000cu
#define LHN_AXI_ERR_LINE_LO        0x074u
#define LHN_AXI_ERR_LINE_HI        0x078u
#define LHN_AXI_ERR_LINE_HI_MASK   0x000003ffu

/* quarantine, one bit per agent, write 1 to release */
#define LHN_QUARANTINE(i)          (0x080u + 4u * (unsigned)(i))
#define LHN_QUARANTINE_REGS        4

/* broadcast-set table */
#define LHN_BCAST_SET(i)           (0x0a0u + 4u * (unsigned)(i))
#define LHN_BCAST_SETS             8
#define LHN_BCAST_WAYS_MASK        0x0000ffffu
#define LHN_BCAST_SET_SHIFT        16
#define LHN_BCAST_SET_MASK         0x07ff0000u
#define LHN_BCAST_VALID            (1u << 31)

/* patrol scrubber */
#define LHN_SCRUB_STATUS           0x0c0u
#define LHN_SCRUB_NEXT_SET_MASK    0x000007ffu
#define LHN_SCRUB_PASS_DONE        (1u << 31)

#endif
