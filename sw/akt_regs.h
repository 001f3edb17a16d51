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

/* Written at any time */
#define AKT_SPY_WEIGHT_OFFSET 0x050u
#define AKT_POLICE_RATE_OFFSET 0x054u
#define AKT_POLICE_BURST_OFFSET 0x058u
#define AKT_TRIG_BUSY_LEVEL_OFFSET 0x05Cu
#define AKT_BUF_BUSY_LEVEL_OFFSET 0x060u

/* Counters, 32-bit saturating */
#define AKT_GLOBAL_COUNTER_OFFSET(k) (0x100u + 4u * (unsigned)(k))
#define AKT_LINK_COUNTER_OFFSET(link, k) \
  (0x200u + 32u * (unsigned)(link) + 4u * (unsigned)(k))

/* Global counter indices */
#define AKT_CNT_ACCEPT 0u
#define AKT_CNT_FRAG_PHYS 1u
#define AKT_CNT_FRAG_SPY 2u
#define AKT_CNT_EXPIRED 3u
#define AKT_CNT_CMD_ERROR 4u
#define AKT_CNT_CMD_UNKNOWN 5u
#define AKT_CNT_ORBIT_ERROR 6u
#define AKT_NUM_GLOBAL_COUNTERS 7u

/* Per-link counter indices */
#define AKT_LINK_CNT_STORED 0u
#define AKT_LINK_CNT_QUOTA_DROP 1u
#define AKT_LINK_CNT_POLICE_DROP 2u
#define AKT_LINK_CNT_OVERFLOW_DROP 3u
#define AKT_LINK_CNT_LATE 4u
#define AKT_LINK_CNT_ERROR 5u
#define AKT_LINK_CNT_UNLOCKED_DROP 6u
#define AKT_NUM_LINK_COUNTERS 7u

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

#define AKT_WINDOW_WINDOW_SHIFT 0u
#define AKT_WINDOW_WINDOW_MASK 0x0000000Fu
#define AKT_WINDOW_OFFSET_SHIFT 8u
#define AKT_WINDOW_OFFSET_MASK 0x00000F00u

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

/* Build figures */
#define AKT_BANK_CELLS 2048u
#define AKT_TOTAL_CELLS(num_links) (AKT_BANK_CELLS * (unsigned)(num_links))
#define AKT_RING_GUARD 8u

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
#define AKT_SPY_WEIGHT_RESET 2u
#define AKT_POLICE_RATE_RESET 256u
#define AKT_POLICE_BURST_RESET 64u
#define AKT_TRIG_BUSY_LEVEL_RESET(max_trig) ((unsigned)(max_trig))
#define AKT_BUF_BUSY_LEVEL_RESET(num_links) \
  (AKT_TOTAL_CELLS(num_links) / 4u * 3u)
#define AKT_COUNTER_RESET 0u

#endif /* AKT_REGS_H */
