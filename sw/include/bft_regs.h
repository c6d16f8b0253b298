/* Bressay-FTL APB register map */
#ifndef BFT_REGS_H
#define BFT_REGS_H

/* Identification */
#define BFT_REG_ID 0x000u
#define BFT_REG_ID_RESET 0x4246544Cu
#define BFT_REG_VERSION 0x004u
#define BFT_REG_VERSION_RESET 0x00010000u

/* Control */
#define BFT_REG_CONTROL 0x008u
#define BFT_REG_CONTROL_RESET 0x00000000u
#define BFT_CONTROL_FATAL (1u << 0)
#define BFT_CONTROL_COUNTER_CLEAR (1u << 1)

/* Geometry */
#define BFT_REG_GEOM_DIES 0x010u
#define BFT_REG_GEOM_DIES_RESET 64u
#define BFT_REG_GEOM_DIES_MASK 0x0000007Fu
#define BFT_GEOM_DIES_MIN 1u
#define BFT_GEOM_DIES_MAX 64u
#define BFT_REG_GEOM_PLANES 0x014u
#define BFT_REG_GEOM_PLANES_RESET 4u
#define BFT_REG_GEOM_PLANES_MASK 0x00000007u
#define BFT_GEOM_PLANES_MIN 1u
#define BFT_GEOM_PLANES_MAX 4u
#define BFT_REG_GEOM_BLOCKS 0x018u
#define BFT_REG_GEOM_BLOCKS_RESET 1024u
#define BFT_REG_GEOM_BLOCKS_MASK 0x000007FFu
#define BFT_GEOM_BLOCKS_MIN 1u
#define BFT_GEOM_BLOCKS_MAX 1024u
#define BFT_REG_GEOM_PAGES 0x01Cu
#define BFT_REG_GEOM_PAGES_RESET 2304u
#define BFT_REG_GEOM_PAGES_MASK 0x00000FFFu
#define BFT_GEOM_PAGES_MIN 1u
#define BFT_GEOM_PAGES_MAX 4094u

/* DDR region bases, byte address bits [39:12] */
#define BFT_REG_L2P_BASE 0x020u
#define BFT_REG_L2P_BASE_RESET 0x0000000u
#define BFT_REG_P2L_BASE 0x024u
#define BFT_REG_P2L_BASE_RESET 0x0200000u
#define BFT_REG_JRNL_BASE 0x028u
#define BFT_REG_JRNL_BASE_RESET 0x0600000u
#define BFT_REG_CKPT_BASE 0x02Cu
#define BFT_REG_CKPT_BASE_RESET 0x0700000u
#define BFT_DDR_BASE_MASK 0x0FFFFFFFu
#define BFT_DDR_BASE(byte_addr) ((unsigned)(((unsigned long long)(byte_addr) >> 12) & BFT_DDR_BASE_MASK))

/* Buffer handles */
#define BFT_REG_GC_BUF_BASE 0x030u
#define BFT_REG_GC_BUF_BASE_RESET 0xC0000000u
#define BFT_REG_GC_BUF_BASE_MASK 0xFFFFFFFFu
#define BFT_REG_GC_BUF_COUNT 0x034u
#define BFT_REG_GC_BUF_COUNT_RESET 0x00000040u
#define BFT_REG_GC_BUF_COUNT_MASK 0x0000FFFFu
#define BFT_REG_GC_BUF_COUNT_MIN 32u
#define BFT_REG_PAD_HANDLE 0x038u
#define BFT_REG_PAD_HANDLE_RESET 0xBFFF0000u
#define BFT_REG_PAD_HANDLE_MASK 0xFFFFFFFFu

/* Timers, limits and shares */
#define BFT_REG_GROUP_TIMEOUT 0x040u
#define BFT_REG_GROUP_TIMEOUT_RESET 0x00004000u
#define BFT_REG_GROUP_TIMEOUT_MASK 0x00FFFFFFu
#define BFT_REG_SUSPEND_WAIT 0x044u
#define BFT_REG_SUSPEND_WAIT_RESET 0x00000400u
#define BFT_REG_SUSPEND_WAIT_MASK 0x0000FFFFu
#define BFT_REG_SUSPEND_LIMIT 0x048u
#define BFT_REG_SUSPEND_LIMIT_RESET 0x00001000u
#define BFT_REG_SUSPEND_LIMIT_MASK 0x0000FFFFu
#define BFT_REG_STARVE_LIMIT 0x04Cu
#define BFT_REG_STARVE_LIMIT_RESET 0x00004000u
#define BFT_REG_STARVE_LIMIT_MASK 0x0000FFFFu
#define BFT_REG_URGENT_SUSPENDS 0x050u
#define BFT_REG_URGENT_SUSPENDS_RESET 0x00000002u
#define BFT_REG_URGENT_SUSPENDS_MASK 0x0000000Fu
#define BFT_REG_HOST_SHARE 0x054u
#define BFT_REG_HOST_SHARE_RESET 0x00000003u
#define BFT_REG_HOST_SHARE_MASK 0x000000FFu
#define BFT_REG_MAP_SHARE 0x058u
#define BFT_REG_MAP_SHARE_RESET 0x00000004u
#define BFT_REG_MAP_SHARE_MASK 0x000000FFu
#define BFT_REG_CKPT_LENGTH 0x05Cu
#define BFT_REG_CKPT_LENGTH_RESET 0x00010000u
#define BFT_REG_CKPT_LENGTH_MASK 0x00FFFFFFu
#define BFT_REG_USER_CAPACITY 0x060u
#define BFT_REG_USER_CAPACITY_RESET 0x78000000u
#define BFT_REG_USER_CAPACITY_MASK 0x7FFFFFFFu

/* Bad-block load: a write marks or clears one block of one superblock */
#define BFT_REG_BAD_LOAD 0x064u
#define BFT_REG_BAD_LOAD_RESET 0x00000000u
#define BFT_REG_BAD_LOAD_MASK 0x80FF03FFu
#define BFT_BAD_LOAD_SB_SHIFT 0
#define BFT_BAD_LOAD_SB_MASK 0x000003FFu
#define BFT_BAD_LOAD_INDEX_SHIFT 16
#define BFT_BAD_LOAD_INDEX_MASK 0x00FF0000u
#define BFT_BAD_LOAD_BAD (1u << 31)
#define BFT_BAD_LOAD(sb, die, plane, bad)                                                          \
  ((((unsigned)(sb)) & BFT_BAD_LOAD_SB_MASK) |                                                   \
   ((((unsigned)(die) * 4u + (unsigned)(plane)) << BFT_BAD_LOAD_INDEX_SHIFT) &                   \
    BFT_BAD_LOAD_INDEX_MASK) |                                                                   \
   ((bad) ? BFT_BAD_LOAD_BAD : 0u))

/* Wear leveling */
#define BFT_REG_WL_CTRL 0x068u
#define BFT_REG_WL_CTRL_RESET 0x00010040u
#define BFT_REG_WL_CTRL_MASK 0x0001FFFFu
#define BFT_WL_CTRL_THRESHOLD_MASK 0x0000FFFFu
#define BFT_WL_CTRL_ENABLE (1u << 16)
#define BFT_REG_WL_RATE 0x06Cu
#define BFT_REG_WL_RATE_RESET 0x00040000u
#define BFT_REG_WL_RATE_MASK 0x00FFFFFFu

/* Map/journal reclaim: closed map/journal superblocks kept before the oldest is reclaimed */
#define BFT_REG_MJ_RECLAIM 0x070u
#define BFT_REG_MJ_RECLAIM_RESET 0x00000001u
#define BFT_REG_MJ_RECLAIM_MASK 0x0000000Fu

/* Interrupts: irq = |(IRQ_STATUS & IRQ_MASK) */
#define BFT_REG_IRQ_STATUS 0x080u
#define BFT_REG_IRQ_MASK 0x084u
#define BFT_REG_IRQ_RAW 0x088u
#define BFT_REG_IRQ_STATUS_RESET 0x00000000u
#define BFT_REG_IRQ_MASK_RESET 0x00000000u
#define BFT_IRQ_ALL 0x00003FFFu
#define BFT_IRQ_CFGC (1u << 0)
#define BFT_IRQ_FATAL (1u << 1)
#define BFT_IRQ_DUP_TAG (1u << 2)
#define BFT_IRQ_PROGRAM_FAIL (1u << 3)
#define BFT_IRQ_ERASE_FAIL (1u << 4)
#define BFT_IRQ_CMD_ERROR (1u << 5)
#define BFT_IRQ_CKPT_DONE (1u << 6)
#define BFT_IRQ_REPLAY_DONE (1u << 7)
#define BFT_IRQ_CFG_COMMIT (1u << 8)
#define BFT_IRQ_UNMAP_DONE (1u << 9)
#define BFT_IRQ_DRAIN_DONE (1u << 10)
#define BFT_IRQ_CAP_USER (1u << 11)
#define BFT_IRQ_SPARE_LOW (1u << 12)
#define BFT_IRQ_WRITE_PROTECT (1u << 13)

/* Event counters: 64 bits, LO at the offset and HI at offset + 4; reading LO latches HI */
#define BFT_REG_CNT_BASE 0x100u
#define BFT_CNT_CMD_READ 0x100u
#define BFT_CNT_CMD_WRITE 0x108u
#define BFT_CNT_CMD_TRIM 0x110u
#define BFT_CNT_CMD_FLUSH 0x118u
#define BFT_CNT_UNITS_READ 0x120u
#define BFT_CNT_UNITS_WRITTEN 0x128u
#define BFT_CNT_NAND_READS 0x130u
#define BFT_CNT_PROGRAMS 0x138u
#define BFT_CNT_ERASES 0x140u
#define BFT_CNT_MAP_HITS 0x148u
#define BFT_CNT_MAP_MISSES 0x150u
#define BFT_CNT_ERRORS 0x158u
#define BFT_CNT_DUP_TAGS 0x160u
#define BFT_CNT_PROGRAM_FAILS 0x168u
#define BFT_CNT_ERASE_FAILS 0x170u
#define BFT_CNT_FLIPS_OK 0x178u
#define BFT_CNT_FLIPS_DEAD 0x180u
#define BFT_CNT_PAD_UNITS 0x188u
#define BFT_CNT_JRNL_UNITS 0x190u
#define BFT_CNT_TRIMS_DONE 0x198u
#define BFT_CNT_MAP_WRITEBACKS 0x1A0u
#define BFT_CNT_SUSPENDS 0x1A8u
#define BFT_CNT_TRIM_SEGMENTS 0x1B0u
#define BFT_CNT_JRNL_RECORDS 0x1B8u
#define BFT_CNT_GC_VICTIMS 0x1C0u
#define BFT_CNT_GC_RELOCATED 0x1C8u
#define BFT_CNT_GC_CAS_FAILS 0x1D0u
#define BFT_CNT_GC_LOST 0x1D8u
#define BFT_CNT_PACE_STALLS 0x1E0u
#define BFT_CNT_GC_ERASES 0x1E8u
#define BFT_CNT_CFG_COMMITS 0x1F0u
#define BFT_CNT_UNMAPS_DONE 0x1F8u
#define BFT_CNT_COUNT 32u
#define BFT_CNT_WL_MOVES 0x500u
#define BFT_CNT_GROWN_BAD 0x508u
#define BFT_CNT_DRAIN_UNITS 0x510u
#define BFT_CNT_SB_RETIRED 0x518u
#define BFT_CNT_WL_COUNT 4u
#define BFT_CNT_SUMMARY_SCANS 0x520u
#define BFT_CNT_SUMMARY_WRITES 0x528u
#define BFT_CNT_LO(offset) (offset)
#define BFT_CNT_HI(offset) ((offset) + 4u)

/* Status */
#define BFT_REG_CFG_EPOCH 0x200u
#define BFT_REG_CFG_EPOCH_MASK 0x000000FFu
#define BFT_REG_IO_ENABLE 0x204u
#define BFT_REG_IO_ENABLE_MASK 0x00000003u
#define BFT_IO_ENABLE_IO (1u << 0)
#define BFT_IO_ENABLE_HOST (1u << 1)
#define BFT_REG_FREE_SBS 0x208u
#define BFT_REG_FREE_SBS_MASK 0x000007FFu
#define BFT_REG_LIVE_SLOTS 0x20Cu
#define BFT_REG_LIVE_SLOTS_MASK 0x00001FFFu
#define BFT_REG_JRNL_APPEND 0x210u
#define BFT_REG_JRNL_DURABLE 0x214u
#define BFT_REG_MJ_DURABLE_POS 0x218u
#define BFT_REG_DRAIN_STATUS 0x21Cu
#define BFT_DRAIN_BUSY (1u << 0)
#define BFT_DRAIN_DONE (1u << 1)
#define BFT_DRAIN_DIE(status) (((status) >> 8) & 0x3Fu)
#define BFT_DRAIN_LEFT(status) (((status) >> 16) & 0xFFFFu)
#define BFT_REG_RETIRED_LO 0x220u
#define BFT_REG_RETIRED_HI 0x224u
#define BFT_REG_WL_SPREAD 0x228u
#define BFT_REG_WL_SPREAD_MASK 0x0000FFFFu
#define BFT_REG_CAP_LIMIT 0x22Cu
#define BFT_REG_CAP_FLOOR 0x230u
#define BFT_REG_ACTIVE_UNITS 0x234u
#define BFT_REG_CAP_STATUS 0x238u
#define BFT_CAP_USER_OVER (1u << 0)
#define BFT_CAP_SPARE_LOW (1u << 1)
#define BFT_CAP_WRITE_PROTECT (1u << 2)
#define BFT_CAP_VALID (1u << 3)

/* Debug window: superblock table entry */
#define BFT_REG_DBG_SBT_CTRL 0x300u
#define BFT_REG_DBG_SBT_LO 0x304u
#define BFT_REG_DBG_SBT_HI 0x308u
#define BFT_DBG_SBT_SB_MASK 0x000003FFu
#define BFT_DBG_SBT_BUSY (1u << 30)
#define BFT_DBG_SBT_DONE (1u << 31)
#define BFT_SBT_VCOUNT(lo) ((lo) & 0x000FFFFFu)
#define BFT_SBT_STATE(lo) (((lo) >> 20) & 0xFu)
#define BFT_SBT_UNCLEAN(lo) (((lo) >> 24) & 0x1u)
#define BFT_SBT_ECOUNT(hi) ((hi) & 0x0000FFFFu)
#define BFT_SBT_BADCOUNT(hi) (((hi) >> 16) & 0xFFu)

/* Debug window: clean every dirty map segment */
#define BFT_REG_DBG_CLEAN 0x310u
#define BFT_DBG_CLEAN_START (1u << 0)
#define BFT_DBG_CLEAN_BUSY (1u << 30)
#define BFT_DBG_CLEAN_DONE (1u << 31)

/* Config completion FIFO: reading DATA_HI pops */
#define BFT_REG_CFGC_STATUS 0x400u
#define BFT_REG_CFGC_DATA_LO 0x404u
#define BFT_REG_CFGC_DATA_HI 0x408u
#define BFT_CFGC_COUNT(status) ((status) & 0x1Fu)
#define BFT_CFGC_DEPTH 16u

/* Config completion fields, in the 64-bit record {DATA_HI, DATA_LO} */
#define BFT_CFGC_SEQ(lo) ((lo) & 0xFFFFu)
#define BFT_CFGC_OP(lo) (((lo) >> 16) & 0xFFu)
#define BFT_CFGC_STATUS(lo) (((lo) >> 24) & 0xFu)
#define BFT_CFGC_SECOND(lo) (((lo) >> 28) & 0x1u)
#define BFT_CFGC_INFO(hi) (hi)

#endif
