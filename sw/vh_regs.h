/* Vergennes-HN slice registers, byte offsets on the APB port */
#ifndef VH_REGS_H
#define VH_REGS_H

/*
 * Registers are 32 bits wide at aligned offsets. An unmapped or misaligned offset returns
 * PSLVERR, and a write to a read-only register is ignored. Writes to RW and W1C registers
 * honour PSTRB. A write of any value to an error or performance counter clears it.
 */

/* Identification and status (RO) */
#define VH_REG_ID                    0x000u
#define VH_REG_STRAP                 0x004u
#define VH_REG_STATUS                0x008u

#define VH_ID_VALUE                  0x56480001u

#define VH_STRAP_NODE_ID_SHIFT       0
#define VH_STRAP_NODE_ID_MASK        0x0000007Fu
#define VH_STRAP_SLICE_IDX_SHIFT     8
#define VH_STRAP_SLICE_IDX_MASK      0x00001F00u

#define VH_STATUS_INIT_DONE_SHIFT    0
#define VH_STATUS_INIT_DONE_MASK     0x00000001u

/* Configuration (RW) */
#define VH_REG_TRK_TIMEOUT           0x010u
#define VH_REG_PF_THRESH             0x014u
#define VH_REG_QOS_SHARE             0x018u
#define VH_REG_GRANT_RECLAIM         0x01Cu
#define VH_REG_QOS_AGING             0x020u
#define VH_REG_SCRUB_CTRL            0x024u
#define VH_REG_BI_TIMEOUT            0x028u
#define VH_REG_FENCE_LIMIT           0x02Cu

#define VH_TRK_TIMEOUT_TICK_DIV_SHIFT 0
#define VH_TRK_TIMEOUT_TICK_DIV_MASK 0x0000FFFFu
#define VH_TRK_TIMEOUT_LIMIT_SHIFT   16
#define VH_TRK_TIMEOUT_LIMIT_MASK    0x000F0000u
#define VH_TRK_TIMEOUT_RESET         0x000F0400u

#define VH_PF_THRESH_SHIFT           0
#define VH_PF_THRESH_MASK            0x0000007Fu
#define VH_PF_THRESH_RESET           0x00000008u

/* One 7-bit share per QoS class, class n in byte n */
#define VH_QOS_SHARE_SHIFT(n)        (8u * (n))
#define VH_QOS_SHARE_MASK(n)         (0x7Fu << VH_QOS_SHARE_SHIFT(n))
#define VH_QOS_SHARE_RESET           0x08080808u

#define VH_GRANT_RECLAIM_SHIFT       0
#define VH_GRANT_RECLAIM_MASK        0x0000FFFFu
#define VH_GRANT_RECLAIM_RESET       0x00001000u
/* A write below the floor stores the floor, without PSLVERR */
#define VH_GRANT_RECLAIM_MIN         0x00000100u

#define VH_QOS_AGING_SHIFT           0
#define VH_QOS_AGING_MASK            0x000000FFu
#define VH_QOS_AGING_RESET           0x00000001u
/* A write of 0 stores 1, without PSLVERR */
#define VH_QOS_AGING_MIN             0x00000001u

#define VH_SCRUB_CTRL_EN_SHIFT       0
#define VH_SCRUB_CTRL_EN_MASK        0x00000001u
#define VH_SCRUB_CTRL_INTERVAL_SHIFT 16
#define VH_SCRUB_CTRL_INTERVAL_MASK  0xFFFF0000u
#define VH_SCRUB_CTRL_RESET          0x01000000u

#define VH_BI_TIMEOUT_SHIFT          0
#define VH_BI_TIMEOUT_MASK           0x0000000Fu
#define VH_BI_TIMEOUT_RESET          0x0000000Fu
/* A write of less than 3 stores 3, without PSLVERR */
#define VH_BI_TIMEOUT_MIN            0x00000003u

/* Fence limit in ticks of 256 cycles; a write below the floor stores the floor */
#define VH_FENCE_LIMIT_SHIFT         0
#define VH_FENCE_LIMIT_MASK          0x00000FFFu
#define VH_FENCE_LIMIT_RESET         0x00000400u
#define VH_FENCE_LIMIT_MIN           0x00000040u
#define VH_FENCE_TICK_CYCLES         256u

/*
 * Fenced nodes (RO), set when a node still owes a late answer at its fence limit and
 * cleared only by reset. CORES has bit i for node i, IO bit i for node 32 + i. A fenced
 * node's cache contents are no longer tracked by the slice.
 */
#define VH_REG_FENCE_CORES           0x030u
#define VH_REG_FENCE_IO              0x034u
#define VH_FENCE_IO_MASK             0x000000FFu

/* RAS: status (W1C, one bit per event class), interrupt enable (RW, reset 0) */
#define VH_REG_RAS_STATUS            0x100u
#define VH_REG_RAS_IRQ_EN            0x104u

/* First logged event since the last log clear (RO) */
#define VH_REG_RAS_FIRST_INFO        0x108u
#define VH_REG_RAS_FIRST_ADDR_LO     0x10Cu
#define VH_REG_RAS_FIRST_ADDR_HI     0x110u
#define VH_REG_RAS_FIRST_SYN         0x114u

/* Fields of an info word, of the first event or of a log entry */
#define VH_RAS_INFO_CLASS_SHIFT      0
#define VH_RAS_INFO_CLASS_MASK       0x0000001Fu
#define VH_RAS_INFO_NODE_SHIFT       8
#define VH_RAS_INFO_NODE_MASK        0x00007F00u
#define VH_RAS_INFO_VALID_SHIFT      31
#define VH_RAS_INFO_VALID_MASK       0x80000000u
/* ADDR_LO holds PA[31:0], ADDR_HI holds PA[47:32] in bits 15:0 */
#define VH_RAS_ADDR_HI_MASK          0x0000FFFFu
/* SYN holds the 16-bit information field of the event */
#define VH_RAS_SYN_MASK              0x0000FFFFu

/*
 * Log control: entry count and overflow (RO), clear (write 1). The log keeps the first
 * eight logged events after a clear, and OVERFLOW is set when a logged event finds it
 * full. When several units log in the same cycle, only one is recorded, in the order
 * sf, llt, lld, mem, dbuf, trk, snp, arb, ing, fence, and the others are only counted.
 * A clear also empties the first-event record.
 */
#define VH_REG_RAS_LOG_CTRL          0x118u
#define VH_RAS_LOG_COUNT_SHIFT       0
#define VH_RAS_LOG_COUNT_MASK        0x0000000Fu
#define VH_RAS_LOG_OVERFLOW_SHIFT    8
#define VH_RAS_LOG_OVERFLOW_MASK     0x00000100u
#define VH_RAS_LOG_CLEAR_SHIFT       31
#define VH_RAS_LOG_CLEAR_MASK        0x80000000u

/* Eight log entries of four words (RO); an entry past the count reads 0 */
#define VH_RAS_LOG_N                 8u
#define VH_REG_RAS_LOG_BASE          0x120u
#define VH_REG_RAS_LOG_INFO(n)       (VH_REG_RAS_LOG_BASE + 16u * (n) + 0x0u)
#define VH_REG_RAS_LOG_ADDR_LO(n)    (VH_REG_RAS_LOG_BASE + 16u * (n) + 0x4u)
#define VH_REG_RAS_LOG_ADDR_HI(n)    (VH_REG_RAS_LOG_BASE + 16u * (n) + 0x8u)
#define VH_REG_RAS_LOG_SYN(n)        (VH_REG_RAS_LOG_BASE + 16u * (n) + 0xCu)

/* Error counters, one per event class, 32 bits, saturating */
#define VH_REG_ERR_CNT_BASE          0x200u
#define VH_REG_ERR_CNT(c)            (VH_REG_ERR_CNT_BASE + 4u * (c))

/* Event classes */
#define VH_EV_N                      32u
#define VH_EV_UNKNOWN_OPC            0u
#define VH_EV_BAD_SIZE               1u
#define VH_EV_WRONG_SLICE            2u
#define VH_EV_BAD_SRC_KIND           3u
#define VH_EV_BAD_NODE               4u
#define VH_EV_NO_CREDIT              5u
#define VH_EV_SNP_IN                 6u
#define VH_EV_RSP_STRAY              7u
#define VH_EV_ACK_STRAY              8u
#define VH_EV_DAT_STRAY              9u
#define VH_EV_TRK_TIMEOUT            10u
#define VH_EV_WB_UNLISTED            11u
#define VH_EV_LATE_GRANT             12u
#define VH_EV_GRANT_RECLAIM          13u
#define VH_EV_SF_CE                  14u
#define VH_EV_SF_UE_STATE            15u
#define VH_EV_SF_UE_TAG              16u
#define VH_EV_LLT_CE                 17u
#define VH_EV_LLT_UE                 18u
#define VH_EV_LLD_CE                 19u
#define VH_EV_LLD_UE                 20u
#define VH_EV_AXI_RERR               21u
#define VH_EV_AXI_BERR               22u
#define VH_EV_AXI_LATE               23u
#define VH_EV_BUF_CE                 24u
#define VH_EV_BUF_UE                 25u
#define VH_EV_BI_TIMEOUT             26u
#define VH_EV_WQ_ECC                 27u
#define VH_EV_REPL_ECC               28u
#define VH_EV_UNCONTAINED            29u
#define VH_EV_FENCED                 30u
#define VH_EV_FENCED_OWNER           31u

/* SYN of the UNCONTAINED record of a fence; the record's node is the fenced node */
#define VH_RAS_SYN_FENCE             0x8000u

/* Performance counters, 32 bits, wrapping */
#define VH_REG_PERF_BASE             0x300u
#define VH_REG_PERF(i)               (VH_REG_PERF_BASE + 4u * (i))
#define VH_PERF_N                    12u
#define VH_PERF_REQ_ACCEPT           0u
#define VH_PERF_RETRY                1u
#define VH_PERF_DECLINE              2u
#define VH_PERF_LLC_HIT              3u
#define VH_PERF_LLC_MISS             4u
#define VH_PERF_SNP_SENT             5u
#define VH_PERF_DAT_OUT              6u
#define VH_PERF_AXI_RD               7u
#define VH_PERF_AXI_WR               8u
#define VH_PERF_SF_EVICT             9u
#define VH_PERF_TRK_BUSY             10u
#define VH_PERF_CYCLES               11u

#endif /* VH_REGS_H */
