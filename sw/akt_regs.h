/* akeley-tm register map (AXI4-Lite, 32-bit registers, byte offsets) */
#ifndef AKT_REGS_H
#define AKT_REGS_H

/* Identification and control */
#define AKT_ID_OFFSET 0x000u
#define AKT_BUILD_OFFSET 0x004u
#define AKT_CTRL_OFFSET 0x008u
#define AKT_RESYNC_OFFSET 0x00Cu

/* Status */
#define AKT_STATUS_OFFSET 0x010u
#define AKT_LOCKED_OFFSET 0x014u
#define AKT_BCID_OFFSET 0x018u
#define AKT_ORBIT_OFFSET 0x01Cu
#define AKT_NOW_OFFSET 0x020u
#define AKT_HORIZON_OFFSET 0x024u
#define AKT_SEALED_OFFSET 0x028u
#define AKT_COLLECT_OFFSET 0x02Cu
#define AKT_USED_CELLS_OFFSET 0x030u
#define AKT_IN_FLIGHT_OFFSET 0x034u
#define AKT_ENABLE_XING_OFFSET 0x038u

/* Geometry, written only while STATUS.IDLE is set */
#define AKT_ORBIT_LEN_OFFSET 0x040u
#define AKT_LATENCY_OFFSET 0x044u
#define AKT_WINDOW_OFFSET 0x048u
#define AKT_LATE_MARGIN_OFFSET 0x04Cu
#define AKT_LINK_RESERVE_OFFSET(n) (0x080u + 4u * (unsigned)(n))
#define AKT_LINK_CAP_OFFSET(n) (0x0C0u + 4u * (unsigned)(n))
#define AKT_CLUSTER_ENABLE_OFFSET 0x06Cu

/* Written at any time */
#define AKT_SPY_WEIGHT_OFFSET 0x050u
#define AKT_POLICE_RATE_OFFSET 0x054u
#define AKT_POLICE_BURST_OFFSET 0x058u
#define AKT_TRIG_BUSY_LEVEL_OFFSET 0x05Cu
#define AKT_BUF_BUSY_LEVEL_OFFSET 0x060u

/* Bank errors, written at any time */
#define AKT_ECC_INJECT_OFFSET 0x064u
#define AKT_ECC_CAPTURE_OFFSET 0x068u

/* Pixel monitors, written at any time */
#define AKT_HOT_INTERVAL_OFFSET 0xF00u
#define AKT_HOT_NOMINATE_OFFSET 0xF04u
#define AKT_HOT_THRESHOLD_OFFSET 0xF08u
#define AKT_MASK_LINKS_OFFSET 0xF0Cu
#define AKT_AUTO_LINKS_OFFSET 0xF10u
#define AKT_HOT_CLEAR_OFFSET 0xF14u
#define AKT_MAP_CLEAR_OFFSET 0xF18u

/* Mask tables and occupancy maps, read and written through the monitors */
#define AKT_MASK_OFFSET(link, k) \
  (0x1000u + 128u * (unsigned)(link) + 8u * (unsigned)(k))
#define AKT_MASK_COUNT_OFFSET(link, k) \
  (0x1004u + 128u * (unsigned)(link) + 8u * (unsigned)(k))
#define AKT_OCC_OFFSET(link, region) \
  (0x8000u + 512u * (unsigned)(link) + 4u * (unsigned)(region))

/* Counters, 32-bit saturating */
#define AKT_GLOBAL_COUNTER_OFFSET(k) (0x100u + 4u * (unsigned)(k))
#define AKT_LINK_COUNTER_OFFSET(link, k) \
  (0x200u + 32u * (unsigned)(link) + 4u * (unsigned)(k))

#define AKT_BANK_COUNTER_OFFSET(bank, k) \
  (0x400u + 32u * (unsigned)(bank) + 4u * (unsigned)(k))

#define AKT_CLUSTER_COUNTER_OFFSET(link, k) \
  (0x600u + 32u * (unsigned)(link) + 4u * (unsigned)(k))

#define AKT_MONITOR_COUNTER_OFFSET(link, k) \
  (0x800u + 32u * (unsigned)(link) + 4u * (unsigned)(k))

/* Cells retired in a bank after an uncorrectable free-list pointer */
#define AKT_RETIRED_CELLS_OFFSET(bank) (0x410u + 32u * (unsigned)(bank))

/* Global counter indices */
#define AKT_CNT_ACCEPT 0u
#define AKT_CNT_FRAG_PHYS 1u
#define AKT_CNT_FRAG_SPY 2u
#define AKT_CNT_EXPIRED 3u
#define AKT_CNT_CMD_ERROR 4u
#define AKT_CNT_CMD_UNKNOWN 5u
#define AKT_CNT_ORBIT_ERROR 6u
#define AKT_CNT_ROI_ACCEPT 7u
#define AKT_NUM_GLOBAL_COUNTERS 8u

/* Per-link counter indices */
#define AKT_LINK_CNT_STORED 0u
#define AKT_LINK_CNT_QUOTA_DROP 1u
#define AKT_LINK_CNT_POLICE_DROP 2u
#define AKT_LINK_CNT_OVERFLOW_DROP 3u
#define AKT_LINK_CNT_LATE 4u
#define AKT_LINK_CNT_ERROR 5u
#define AKT_LINK_CNT_UNLOCKED_DROP 6u
#define AKT_NUM_LINK_COUNTERS 7u

/* Bank counter indices */
#define AKT_BANK_CNT_DATA_CORRECTED 0u
#define AKT_BANK_CNT_DATA_UNCORRECTABLE 1u
#define AKT_BANK_CNT_POINTER_CORRECTED 2u
#define AKT_BANK_CNT_POINTER_UNCORRECTABLE 3u
#define AKT_NUM_BANK_COUNTERS 4u

/* Cluster counter indices, per link */
#define AKT_CLU_CNT_CLUSTERS_SENT 0u
#define AKT_CLU_CNT_SPLITS_FULL 1u
#define AKT_CLU_CNT_SPLITS_SIZE 2u
#define AKT_NUM_CLUSTER_COUNTERS 3u

/* Monitor counter indices, per link */
#define AKT_MON_CNT_MASKED_HITS 0u
#define AKT_MON_CNT_NOMINATIONS 1u
#define AKT_MON_CNT_NOMINATIONS_LOST 2u
#define AKT_MON_CNT_HOT_MASKED 3u
#define AKT_MON_CNT_MASK_FULL 4u
#define AKT_MON_CNT_MAP_MISSED 5u
#define AKT_NUM_MONITOR_COUNTERS 6u

/* Fields */
#define AKT_BUILD_NUM_LINKS_SHIFT 0u
#define AKT_BUILD_NUM_LINKS_MASK 0x000000FFu
#define AKT_BUILD_MAX_TRIG_SHIFT 8u
#define AKT_BUILD_MAX_TRIG_MASK 0x0000FF00u
#define AKT_BUILD_RING_DEPTH_SHIFT 16u
#define AKT_BUILD_RING_DEPTH_MASK 0xFFFF0000u

#define AKT_CTRL_ENABLE_SHIFT 0u
#define AKT_CTRL_ENABLE_MASK 0x00000001u
#define AKT_CTRL_COUNTER_CLEAR_SHIFT 1u
#define AKT_CTRL_COUNTER_CLEAR_MASK 0x00000002u

#define AKT_STATUS_IDLE_SHIFT 0u
#define AKT_STATUS_IDLE_MASK 0x00000001u
#define AKT_STATUS_LOADED_SHIFT 1u
#define AKT_STATUS_LOADED_MASK 0x00000002u
#define AKT_STATUS_BUSY_SHIFT 2u
#define AKT_STATUS_BUSY_MASK 0x00000004u
#define AKT_STATUS_DRAINING_SHIFT 3u
#define AKT_STATUS_DRAINING_MASK 0x00000008u
#define AKT_STATUS_CMD_HELD_SHIFT 4u
#define AKT_STATUS_CMD_HELD_MASK 0x00000010u

#define AKT_WINDOW_WINDOW_SHIFT 0u
#define AKT_WINDOW_WINDOW_MASK 0x0000000Fu
#define AKT_WINDOW_OFFSET_SHIFT 8u
#define AKT_WINDOW_OFFSET_MASK 0x00000F00u

#define AKT_ECC_INJECT_BIT0_SHIFT 0u
#define AKT_ECC_INJECT_BIT0_MASK 0x0000003Fu
#define AKT_ECC_INJECT_BIT1_SHIFT 8u
#define AKT_ECC_INJECT_BIT1_MASK 0x00003F00u
#define AKT_ECC_INJECT_DOUBLE_SHIFT 16u
#define AKT_ECC_INJECT_DOUBLE_MASK 0x00010000u
#define AKT_ECC_INJECT_RAM_SHIFT 20u
#define AKT_ECC_INJECT_RAM_MASK 0x00100000u
#define AKT_ECC_INJECT_BANK_SHIFT 24u
#define AKT_ECC_INJECT_BANK_MASK 0x0F000000u
#define AKT_ECC_INJECT_ARM_SHIFT 31u
#define AKT_ECC_INJECT_ARM_MASK 0x80000000u

#define AKT_ECC_CAPTURE_SYNDROME_SHIFT 0u
#define AKT_ECC_CAPTURE_SYNDROME_MASK 0x0000007Fu
#define AKT_ECC_CAPTURE_CELL_SHIFT 8u
#define AKT_ECC_CAPTURE_CELL_MASK 0x0007FF00u
#define AKT_ECC_CAPTURE_BANK_SHIFT 20u
#define AKT_ECC_CAPTURE_BANK_MASK 0x00F00000u
#define AKT_ECC_CAPTURE_RAM_SHIFT 24u
#define AKT_ECC_CAPTURE_RAM_MASK 0x01000000u
#define AKT_ECC_CAPTURE_UNCORRECTABLE_SHIFT 25u
#define AKT_ECC_CAPTURE_UNCORRECTABLE_MASK 0x02000000u
#define AKT_ECC_CAPTURE_VALID_SHIFT 31u
#define AKT_ECC_CAPTURE_VALID_MASK 0x80000000u

#define AKT_HOT_INTERVAL_INTERVAL_SHIFT 0u
#define AKT_HOT_INTERVAL_INTERVAL_MASK 0x0000001Fu
#define AKT_HOT_NOMINATE_LEVEL_SHIFT 0u
#define AKT_HOT_NOMINATE_LEVEL_MASK 0x0000FFFFu
#define AKT_HOT_THRESHOLD_LEVEL_SHIFT 0u
#define AKT_HOT_THRESHOLD_LEVEL_MASK 0x0000FFFFu

#define AKT_MASK_PIXEL_SHIFT 0u
#define AKT_MASK_PIXEL_MASK 0x007FFFFFu
#define AKT_MASK_RESERVED_SHIFT 23u
#define AKT_MASK_RESERVED_MASK 0x3F800000u
#define AKT_MASK_AUTOMATIC_SHIFT 30u
#define AKT_MASK_AUTOMATIC_MASK 0x40000000u
#define AKT_MASK_VALID_SHIFT 31u
#define AKT_MASK_VALID_MASK 0x80000000u

#define AKT_MASK_COUNT_HITS_SHIFT 0u
#define AKT_MASK_COUNT_HITS_MASK 0x0000FFFFu

/* Pixel of a hit word (chip, column, row) and its map region */
#define AKT_HIT_PIXEL_SHIFT 9u
#define AKT_HIT_PIXEL_MASK 0xFFFFFE00u
#define AKT_PIXEL_REGION(pixel)                    \
  ((((unsigned)(pixel) >> 18u) & 0x1Fu) << 2u |    \
   (((unsigned)(pixel) >> 8u) & 0x3u))

/* RAM selects of ECC_INJECT and ECC_CAPTURE */
#define AKT_ECC_RAM_DATA 0u
#define AKT_ECC_RAM_POINTER 1u

/* Fragment words added by bank errors */
#define AKT_FRAG_FILLER 0xFFFFFFFFu
#define AKT_FRAG_TRAILER_MAGIC 0xEu
#define AKT_FRAG_TRAILER_MAGIC_SHIFT 28u
#define AKT_LINK_WORD_DATA_ERROR_SHIFT 23u
#define AKT_LINK_WORD_DATA_ERROR_MASK 0x00800000u

/* Value ranges */
#define AKT_ORBIT_LEN_MIN 1u
#define AKT_ORBIT_LEN_MAX 4095u
#define AKT_LATENCY_MIN 1u
#define AKT_LATENCY_MAX 4095u
#define AKT_WINDOW_MIN 1u
#define AKT_WINDOW_MAX 15u
#define AKT_OFFSET_MAX 15u
#define AKT_LATE_MARGIN_MAX 24u
#define AKT_LINK_QUOTA_MAX 32768u
#define AKT_SPY_WEIGHT_MAX 16u
#define AKT_POLICE_RATE_MAX 256u
#define AKT_POLICE_BURST_MIN 1u
#define AKT_POLICE_BURST_MAX 4095u
#define AKT_TRIG_BUSY_LEVEL_MAX(max_trig) ((unsigned)(max_trig))
#define AKT_BUF_BUSY_LEVEL_MAX(num_links) AKT_TOTAL_CELLS(num_links)
#define AKT_HOT_INTERVAL_MIN 8u
#define AKT_HOT_INTERVAL_MAX 20u
#define AKT_HOT_NOMINATE_MIN 1u
#define AKT_HOT_NOMINATE_MAX 65535u
#define AKT_HOT_THRESHOLD_MIN 1u
#define AKT_HOT_THRESHOLD_MAX 65535u
#define AKT_LINKS_MAX(num_links) ((1u << (unsigned)(num_links)) - 1u)

/* Build figures */
#define AKT_BANK_CELLS 2048u
#define AKT_TOTAL_CELLS(num_links) (AKT_BANK_CELLS * (unsigned)(num_links))
#define AKT_RING_GUARD 8u
#define AKT_ECC_DATA_BITS 39u
#define AKT_ECC_POINTER_BITS 16u
#define AKT_MASK_ENTRIES 16u
#define AKT_MAP_REGIONS 128u

/* Values after reset */
#define AKT_ID_VALUE 0x414B5401u
#define AKT_BUILD_VALUE(num_links, max_trig, ring_depth)               \
  (((unsigned)(num_links) << AKT_BUILD_NUM_LINKS_SHIFT) |              \
   ((unsigned)(max_trig) << AKT_BUILD_MAX_TRIG_SHIFT) |                \
   ((unsigned)(ring_depth) << AKT_BUILD_RING_DEPTH_SHIFT))
#define AKT_CTRL_RESET 0u
#define AKT_RESYNC_RESET 0u
#define AKT_STATUS_IDLE_RESET 1u
#define AKT_ENABLE_XING_RESET 0u
#define AKT_ORBIT_LEN_RESET 3564u
#define AKT_LATENCY_RESET 400u
#define AKT_WINDOW_RESET                      \
  ((3u << AKT_WINDOW_WINDOW_SHIFT) |          \
   (1u << AKT_WINDOW_OFFSET_SHIFT))
#define AKT_LATE_MARGIN_RESET 16u
#define AKT_LINK_RESERVE_RESET 1024u
#define AKT_LINK_CAP_RESET 4096u
#define AKT_CLUSTER_ENABLE_RESET 0u
#define AKT_SPY_WEIGHT_RESET 2u
#define AKT_POLICE_RATE_RESET 256u
#define AKT_POLICE_BURST_RESET 64u
#define AKT_TRIG_BUSY_LEVEL_RESET(max_trig) ((unsigned)(max_trig))
#define AKT_BUF_BUSY_LEVEL_RESET(num_links) \
  (AKT_TOTAL_CELLS(num_links) / 4u * 3u)
#define AKT_COUNTER_RESET 0u
#define AKT_ECC_INJECT_RESET 0u
#define AKT_ECC_CAPTURE_RESET 0u
#define AKT_RETIRED_CELLS_RESET 0u
#define AKT_HOT_INTERVAL_RESET 12u
#define AKT_HOT_NOMINATE_RESET 128u
#define AKT_HOT_THRESHOLD_RESET 64u
#define AKT_MASK_LINKS_RESET 0u
#define AKT_AUTO_LINKS_RESET 0u
#define AKT_HOT_CLEAR_RESET 0u
#define AKT_MAP_CLEAR_RESET 0u
#define AKT_MASK_RESET 0u
#define AKT_MASK_COUNT_RESET 0u
#define AKT_OCC_RESET 0u

#endif /* AKT_REGS_H */
