/* Pasubio-PLP register map, byte offsets from the block's APB base */
#ifndef PSB_REGS_H
#define PSB_REGS_H

#define PSB_ID_VALUE 0x50534C01u

/* Identification and commands */
#define PSB_REG_ID         0x0000u
#define PSB_REG_BUILD      0x0004u
#define PSB_REG_CMD        0x0010u
#define PSB_REG_CMD_STATUS 0x0014u

#define PSB_BUILD_CHANNELS_SHIFT 0
#define PSB_BUILD_CHANNELS_MASK  0x000000FFu
#define PSB_BUILD_DIES_SHIFT     8
#define PSB_BUILD_DIES_MASK      0x00000F00u
#define PSB_BUILD_LANES_SHIFT    12
#define PSB_BUILD_LANES_MASK     0x00003000u
#define PSB_BUILD_DECODERS_SHIFT 14
#define PSB_BUILD_DECODERS_MASK  0x0000C000u
#define PSB_BUILD_ENTRIES_SHIFT  16
#define PSB_BUILD_ENTRIES_MASK   0xFFFF0000u

#define PSB_CMD_ARM     0u
#define PSB_CMD_RELEASE 1u
#define PSB_CMD_RESUME  2u
#define PSB_CMD_MASK    0x00000003u

#define PSB_CMD_STATUS_STATUS_SHIFT 0
#define PSB_CMD_STATUS_STATUS_MASK  0x00000007u
#define PSB_CMD_STATUS_CMD_SHIFT    4
#define PSB_CMD_STATUS_CMD_MASK     0x00000030u
#define PSB_CMD_STATUS_BUSY         0x80000000u

/* Command status codes */
#define PSB_CMD_OK           0u
#define PSB_CMD_BAD_MODE     1u
#define PSB_CMD_BAD_CONFIG   2u
#define PSB_CMD_EMPTY_POOL   3u
#define PSB_CMD_POWER_NOT_OK 4u
#define PSB_CMD_NOT_READY    5u

/* Status */
#define PSB_REG_STATUS            0x0020u
#define PSB_REG_VFILT             0x0024u
#define PSB_REG_ENERGY            0x0028u
#define PSB_REG_TAGS_IN_FLIGHT    0x002Cu
#define PSB_REG_HEALTH_CAP        0x0030u
#define PSB_REG_CLASS_COUNT(c)    (0x0040u + 4u * (c))
#define PSB_REG_DUMP_PERSISTED    0x0050u
#define PSB_REG_DUMP_SKIPPED      0x0054u
#define PSB_REG_DUMP_POISONED     0x0058u
#define PSB_REG_DUMP_PAGES        0x005Cu
#define PSB_REG_RESUME_STATUS     0x0060u
#define PSB_REG_RESUME_GENERATION 0x0064u
#define PSB_REG_RESUME_PAGES      0x0068u
#define PSB_REG_DUMP_GENERATION   0x006Cu
#define PSB_REG_DUMP_LINKS        0x0070u
#define PSB_REG_RESUME_NEWEST     0x0074u
#define PSB_REG_RESUME_RETRIED    0x0078u
#define PSB_REG_RESUME_RECOVERED  0x007Cu
#define PSB_REG_RESUME_COUNTER(i) (0x0080u + 4u * (i))

#define PSB_STATUS_MODE_SHIFT   0
#define PSB_STATUS_MODE_MASK    0x0000000Fu
#define PSB_STATUS_PWR_OK       0x00000010u
#define PSB_STATUS_ENERGY_VALID 0x00000020u
#define PSB_STATUS_STALE        0x00000040u
#define PSB_STATUS_CFG_OK       0x00000080u
#define PSB_STATUS_HEALTH_BUSY  0x00000100u
#define PSB_STATUS_SEAL_FAILED  0x00000200u
#define PSB_STATUS_INCOMPLETE   0x00000400u
#define PSB_STATUS_RESUME_BUSY  0x00000800u

#define PSB_MODE_IDLE    0u
#define PSB_MODE_RESUME  1u
#define PSB_MODE_ARMED   2u
#define PSB_MODE_FENCE   3u
#define PSB_MODE_SHED    4u
#define PSB_MODE_QUIESCE 5u
#define PSB_MODE_DRAIN   6u
#define PSB_MODE_JOURNAL 7u
#define PSB_MODE_SEAL    8u
#define PSB_MODE_SEALED  9u

#define PSB_VFILT_MASK          0x00000FFFu
#define PSB_TAGS_IN_FLIGHT_MASK 0x000007FFu
#define PSB_HEALTH_CAP_MASK     0x0000FFFFu
#define PSB_HEALTH_CAP_VALID    0x80000000u
#define PSB_CLASS_COUNT_MASK    0x00003FFFu
#define PSB_DUMP_COUNT_MASK     0x00003FFFu
#define PSB_DUMP_PAGES_MASK     0x00001FFFu
#define PSB_RESUME_PAGES_MASK   0x00001FFFu
#define PSB_RESUME_COUNTER_MASK 0x0000FFFFu

#define PSB_RESUME_RETRIED_MASK   0x0000FFFFu
#define PSB_RESUME_RECOVERED_MASK 0x0000FFFFu

#define PSB_DUMP_LINKS_COUNT_MASK  0x00000007u
#define PSB_DUMP_LINKS_FIRST_SHIFT 16
#define PSB_DUMP_LINKS_FIRST_MASK  0x1FFF0000u

/* Resume counters, by index */
#define PSB_RESUME_CNT_ERASED          0
#define PSB_RESUME_CNT_UNCORRECTABLE   1
#define PSB_RESUME_CNT_HEADER_BAD      2
#define PSB_RESUME_CNT_OUT_OF_RANGE    3
#define PSB_RESUME_CNT_STALE           4
#define PSB_RESUME_CNT_DUPLICATE       5
#define PSB_RESUME_CNT_SEAL_BAD        6
#define PSB_RESUME_CNT_CHUNK_BAD       7

/* Events and interrupts */
#define PSB_REG_EVENT_STATUS     0x00A0u
#define PSB_REG_IRQ_ENABLE       0x00A4u
#define PSB_REG_IRQ_STATUS       0x00A8u
#define PSB_REG_LOG_STATUS       0x00C0u
#define PSB_REG_LOG_DROPPED      0x00C4u
#define PSB_REG_LOG_CYCLE        0x00C8u
#define PSB_REG_LOG_POP          0x00D0u /* a read pops the oldest entry */
#define PSB_REG_LOG_TIME         0x00D4u
#define PSB_REG_LOG_ARG          0x00D8u
#define PSB_REG_EVENT_COUNT(e)   (0x0100u + 4u * (e))
#define PSB_EVENT_COUNT_MASK     0x0000FFFFu

/* Event log */
#define PSB_LOG_DEPTH          64u
#define PSB_LOG_STATUS_MASK    0x0000007Fu
#define PSB_LOG_DROPPED_MASK   0x0000FFFFu
#define PSB_LOG_POP_VALID      0x80000000u
#define PSB_LOG_POP_MODE_SHIFT 8
#define PSB_LOG_POP_MODE_MASK  0x00000F00u
#define PSB_LOG_POP_CODE_SHIFT 0
#define PSB_LOG_POP_CODE_MASK  0x0000001Fu

/* Event log arguments, by event */
#define PSB_LOG_ARG_VFILT_MASK       0x00000FFFu /* STALE */
#define PSB_LOG_ARG_SHED_MASK        0x000000FFu /* SHED_TIMEOUT */
#define PSB_LOG_ARG_ENTRY_MASK       0x00001FFFu /* CLASS_CUT */
#define PSB_LOG_ARG_CLASS_SHIFT      16          /* CLASS_CUT */
#define PSB_LOG_ARG_CLASS_MASK       0x00030000u
#define PSB_LOG_ARG_PAGES_MASK       0x00001FFFu /* DUMP_PAGES */
#define PSB_LOG_ARG_AXI_ID_MASK      0x0000000Fu /* DRAM_ERROR */
#define PSB_LOG_ARG_RESUME_MASK      0x000000FFu /* RESUME_DONE, RESUME_STOPPED */
#define PSB_LOG_ARG_CAP_MASK         0x0000FFFFu /* HEALTH_DONE, HEALTH_ALARM */
#define PSB_LOG_ARG_SEQ_MASK         0x00000FFFu /* PAGE_UNPLACED */
#define PSB_LOG_ARG_FLASH_ADDR_MASK  0x07FFFFFFu /* RETRY_FAIL, as in the manifest */
#define PSB_LOG_ARG_KIND_SHIFT       28          /* RETRY_FAIL */
#define PSB_LOG_ARG_KIND_MASK        0x30000000u

/* Read kinds in the RETRY_FAIL argument */
#define PSB_READ_KIND_TRAILER 0u
#define PSB_READ_KIND_SEAL    1u
#define PSB_READ_KIND_PAGE    2u

#define PSB_EV_FAULT           0
#define PSB_EV_RETURN          1
#define PSB_EV_BOUNCE          2
#define PSB_EV_STALE           3
#define PSB_EV_SHED_TIMEOUT    4
#define PSB_EV_QUIESCE_TIMEOUT 5
#define PSB_EV_CLASS_CUT       6
#define PSB_EV_DRAIN_TIMEOUT   7
#define PSB_EV_JOURNAL_TIMEOUT 8
#define PSB_EV_SEAL_TIMEOUT    9
#define PSB_EV_SEALED          10
#define PSB_EV_SEAL_FAIL       11
#define PSB_EV_DRAM_ERROR      12
#define PSB_EV_PROG_FAIL       13
#define PSB_EV_DIE_RETIRED     14
#define PSB_EV_POOL_EXHAUSTED  15
#define PSB_EV_HOST_PROTOCOL   16
#define PSB_EV_FLUSH_PROTOCOL  17
#define PSB_EV_CMD_REFUSED     18
#define PSB_EV_RESUME_DONE     19
#define PSB_EV_RESUME_STOPPED  20
#define PSB_EV_HEALTH_DONE     21
#define PSB_EV_HEALTH_DISCARD  22
#define PSB_EV_HEALTH_ALARM    23
#define PSB_EV_REPEAT_DUMP     24
#define PSB_EV_JOURNAL_TRUNC   25
#define PSB_EV_PAGE_UNPLACED   26
#define PSB_EV_REPEAT_REFUSED  27
#define PSB_EV_RETRY_FAIL      28
#define PSB_EVENTS             32

#define PSB_EV_BIT(e) (1u << (e))

/* Every listed event is an interrupt source and keeps its event bit */
#define PSB_EVENTS_LISTED 29
#define PSB_IRQ_SOURCES   0x1FFFFFFFu

/* Configuration, power monitor */
#define PSB_REG_PG_ENABLE       0x0200u
#define PSB_REG_FAULT_WINDOW    0x0204u
#define PSB_REG_DEBOUNCE_WINDOW 0x0208u
#define PSB_REG_IIR_SHIFT       0x020Cu
#define PSB_REG_V_DROPOUT       0x0210u
#define PSB_REG_CAP_COEFF       0x0214u
#define PSB_REG_STALE_TIMEOUT   0x0218u
#define PSB_REG_HEALTH_INTERVAL 0x021Cu
#define PSB_REG_HEALTH_PULSE    0x0220u
#define PSB_REG_HEALTH_SETTLE   0x0224u
#define PSB_REG_HEALTH_CURRENT  0x0228u
#define PSB_REG_CAP_MIN         0x022Cu
#define PSB_REG_CAP_MAX         0x0230u
#define PSB_REG_CAP_ALARM       0x0234u

/* Configuration, sequencer */
#define PSB_REG_SHED_BUDGET      0x0280u
#define PSB_REG_QUIESCE_BUDGET   0x0284u
#define PSB_REG_DRAIN_BUDGET     0x0288u
#define PSB_REG_JOURNAL_BUDGET   0x028Cu
#define PSB_REG_SEAL_BUDGET      0x0290u
#define PSB_REG_SHED_MASK        0x0294u
#define PSB_REG_ENERGY_PER_ENTRY 0x0298u
#define PSB_REG_ENERGY_RESERVE   0x029Cu
#define PSB_REG_GENERATION       0x02A0u

/* Configuration, flash geometry */
#define PSB_REG_CHAN_ENABLE     0x0300u
#define PSB_REG_DIES            0x0304u
#define PSB_REG_PAGES_PER_BLOCK 0x0308u

/* Configuration, DRAM ranges */
#define PSB_REG_CACHE_BASE_LO   0x0380u
#define PSB_REG_CACHE_BASE_HI   0x0384u
#define PSB_REG_JOURNAL_BASE_LO 0x0388u
#define PSB_REG_JOURNAL_BASE_HI 0x038Cu
#define PSB_REG_JOURNAL_SIZE    0x0390u
#define PSB_REG_JOURNAL_START   0x0394u
#define PSB_REG_JOURNAL_END     0x0398u
#define PSB_REG_JOURNAL_FULL    0x039Cu
#define PSB_REG_BITMAP_BASE_LO  0x03A0u
#define PSB_REG_BITMAP_BASE_HI  0x03A4u
#define PSB_REG_BITMAP_LEN      0x03A8u

/* Configuration, resume */
#define PSB_REG_GEN_MIN         0x0400u
#define PSB_REG_GEN_MAX         0x0404u
#define PSB_REG_SCAN_COUNT      0x0408u
#define PSB_REG_RETRY_COUNT     0x040Cu
#define PSB_REG_RETRY_OFFSET(k) (0x041Cu + 4u * (k)) /* k from 1 to 8 */

/* Configuration field masks, a write with a bit outside is refused */
#define PSB_PG_ENABLE_MASK       0x00000003u
#define PSB_FAULT_WINDOW_MASK    0x0000FFFFu
#define PSB_DEBOUNCE_WINDOW_MASK 0x0000FFFFu
#define PSB_IIR_SHIFT_MASK       0x0000000Fu
#define PSB_V_DROPOUT_MASK       0x00000FFFu
#define PSB_CAP_COEFF_MASK       0x0000FFFFu
#define PSB_STALE_TIMEOUT_MASK   0x0000FFFFu
#define PSB_HEALTH_PULSE_MASK    0x0000FFFFu
#define PSB_HEALTH_SETTLE_MASK   0x0000FFFFu
#define PSB_HEALTH_CURRENT_MASK  0x0000FFFFu
#define PSB_CAP_MIN_MASK         0x0000FFFFu
#define PSB_CAP_MAX_MASK         0x0000FFFFu
#define PSB_CAP_ALARM_MASK       0x0000FFFFu
#define PSB_SHED_MASK_MASK       0x000000FFu
#define PSB_CHAN_ENABLE_MASK     0x0000FFFFu
#define PSB_DIES_MASK            0x00000007u
#define PSB_PAGES_PER_BLOCK_MASK 0x000003FFu
#define PSB_ADDR_HI_MASK         0x000000FFu
#define PSB_JOURNAL_FULL_MASK    0x00000001u
#define PSB_SCAN_COUNT_MASK      0x000001FFu
#define PSB_RETRY_COUNT_MASK     0x0000000Fu
#define PSB_RETRY_OFFSET_MASK    0x000000FFu

/* Configuration limits */
#define PSB_PAGES_PER_BLOCK_MAX 512u
#define PSB_RANGE_ALIGN         1024u
#define PSB_BITMAP_LEN_MAX      65536u
#define PSB_IIR_SHIFT_MAX       11u
#define PSB_SCAN_COUNT_MAX      256u
#define PSB_RETRY_LEVELS        8u
/* base addresses (low words) must be multiples of PSB_RANGE_ALIGN, and the
   journal pointers must stay below JOURNAL_SIZE */
/* RETRY_COUNT is at most PSB_RETRY_LEVELS, and the offsets in use (1 to
   RETRY_COUNT) must be nonzero and distinct, so set the count to 0 before
   rewriting the table and write it last. An offset is 8-bit two's
   complement (-6 is 0xFA). */

/* Reset values */
#define PSB_RST_PG_ENABLE        0x3u
#define PSB_RST_FAULT_WINDOW     32u
#define PSB_RST_DEBOUNCE_WINDOW  32u
#define PSB_RST_IIR_SHIFT        2u
#define PSB_RST_V_DROPOUT        1024u
#define PSB_RST_CAP_COEFF        256u
#define PSB_RST_STALE_TIMEOUT    4096u
#define PSB_RST_HEALTH_INTERVAL  0u
#define PSB_RST_HEALTH_PULSE     256u
#define PSB_RST_HEALTH_SETTLE    64u
#define PSB_RST_HEALTH_CURRENT   256u
#define PSB_RST_CAP_MIN          0u
#define PSB_RST_CAP_MAX          0xFFFFu
#define PSB_RST_CAP_ALARM        0u
#define PSB_RST_SHED_BUDGET      65536u
#define PSB_RST_QUIESCE_BUDGET   65536u
#define PSB_RST_DRAIN_BUDGET     4194304u
#define PSB_RST_JOURNAL_BUDGET   1048576u
#define PSB_RST_SEAL_BUDGET      1048576u
#define PSB_RST_SHED_MASK        0xFFu
#define PSB_RST_ENERGY_PER_ENTRY 0u
#define PSB_RST_ENERGY_RESERVE   0u
#define PSB_RST_GENERATION       1u
#define PSB_RST_PAGES_PER_BLOCK  64u
#define PSB_RST_CACHE_BASE_LO    0u
#define PSB_RST_CACHE_BASE_HI    0u
#define PSB_RST_JOURNAL_BASE_LO  0u
#define PSB_RST_JOURNAL_BASE_HI  0x01u
#define PSB_RST_JOURNAL_SIZE     0x00100000u
#define PSB_RST_JOURNAL_START    0u
#define PSB_RST_JOURNAL_END      0u
#define PSB_RST_JOURNAL_FULL     0u
#define PSB_RST_BITMAP_BASE_LO   0x00100000u
#define PSB_RST_BITMAP_BASE_HI   0x01u
#define PSB_RST_BITMAP_LEN       0u
#define PSB_RST_GEN_MIN          0u
#define PSB_RST_GEN_MAX          0xFFFFFFFFu
#define PSB_RST_SCAN_COUNT       0u
#define PSB_RST_RETRY_COUNT      0u
#define PSB_RST_RETRY_OFFSET     0u
/* CHAN_ENABLE resets to (1 << CHANNELS) - 1 and DIES to the build's DIES */

/* Pool window */
#define PSB_POOL_WIN_BASE     0x4000u
#define PSB_POOL_BLOCKS       16u
#define PSB_POOL_DIES         4u
#define PSB_POOL_BLOCK_WORD(chan, die, k) \
  ((((chan) * PSB_POOL_DIES + (die)) * PSB_POOL_BLOCKS) + (k))
#define PSB_POOL_COUNT_WORD(chan, die) (1024u + (chan) * PSB_POOL_DIES + (die))
#define PSB_POOL_RESERVE_WORD(r)       (1088u + (r))
#define PSB_POOL_RESERVES              4u
#define PSB_POOL_WORDS                 1092u
#define PSB_POOL_ADDR(word)            (PSB_POOL_WIN_BASE + 4u * (word))

#define PSB_POOL_BLOCK_MASK          0x00000FFFu
#define PSB_POOL_COUNT_MASK          0x0000001Fu
#define PSB_POOL_COUNT_MAX           16u
#define PSB_POOL_RESERVE_VALID       0x80000000u
#define PSB_POOL_RESERVE_CHAN_SHIFT  16
#define PSB_POOL_RESERVE_CHAN_MASK   0x000F0000u
#define PSB_POOL_RESERVE_DIE_SHIFT   12
#define PSB_POOL_RESERVE_DIE_MASK    0x00003000u
#define PSB_POOL_RESERVE_BLOCK_SHIFT 0
#define PSB_POOL_RESERVE_BLOCK_MASK  0x00000FFFu

/* Scan list and manifest window, words defined by the resume engine */
#define PSB_SCAN_WIN_BASE  0x8000u
#define PSB_SCAN_WIN_WORDS 8192u
#define PSB_SCAN_ADDR(word) (PSB_SCAN_WIN_BASE + 4u * (word))
#define PSB_SCAN_LIST_WORD(k)      (k)
#define PSB_SCAN_LIST_ENTRIES      256u
#define PSB_SCAN_CHAN_SHIFT        16u
#define PSB_SCAN_CHAN_MASK         0x000F0000u
#define PSB_SCAN_DIE_SHIFT         12u
#define PSB_SCAN_DIE_MASK          0x00003000u
#define PSB_SCAN_BLOCK_MASK        0x00000FFFu
#define PSB_MANIFEST_WORD(i)       (4096u + (i))
#define PSB_MANIFEST_VALID         0x80000000u
#define PSB_MANIFEST_TYPE_SHIFT    28u
#define PSB_MANIFEST_TYPE_MASK     0x70000000u
#define PSB_MANIFEST_EARLIER_LINK  0x08000000u
#define PSB_MANIFEST_ADDR_MASK     0x07FFFFFFu
#define PSB_MANIFEST_LEVEL_WORD(i) (1024u + (i))
#define PSB_MANIFEST_LEVEL_MASK    0x0000000Fu
#define PSB_MANIFEST_OFFSET_SHIFT  8u
#define PSB_MANIFEST_OFFSET_MASK   0x0000FF00u

/* RESUME_STATUS fields */
#define PSB_RESUME_RESULT_MASK      0x00000003u
#define PSB_RESUME_RESULT_NONE      0u
#define PSB_RESUME_RESULT_VALID     1u
#define PSB_RESUME_RESULT_NO_DUMP   2u
#define PSB_RESUME_RESULT_STOPPED   3u
#define PSB_RESUME_FELL_BACK        0x00000004u
#define PSB_RESUME_BUSY             0x00000008u
#define PSB_RESUME_COPIES_SHIFT     4u
#define PSB_RESUME_COPIES_MASK      0x000000F0u

#endif /* PSB_REGS_H */
