/* Prints the register map of sw/akt_regs.h for one build, one register a line:
 * family name offset access reset min max (a '-' where a column does not apply).
 */
#include <stdio.h>
#include <stdlib.h>

#include "akt_regs.h"

#define NONE (-1L)

static void row(const char *family, const char *name, unsigned offset, const char *access,
                long reset, long min, long max) {
  printf("%s %s 0x%04X %s", family, name, offset, access);
  if (reset == NONE) {
    printf(" -");
  } else {
    printf(" 0x%08lX", reset);
  }
  if (min == NONE) {
    printf(" - -\n");
  } else {
    printf(" %ld %ld\n", min, max);
  }
}

static void plain(const char *name, unsigned offset, const char *access, long reset, long min,
                  long max) {
  row(name, name, offset, access, reset, min, max);
}

int main(int argc, char **argv) {
  static const char *const global_names[AKT_NUM_GLOBAL_COUNTERS] = {
      [AKT_CNT_ACCEPT] = "ACCEPT",           [AKT_CNT_FRAG_PHYS] = "FRAG_PHYS",
      [AKT_CNT_FRAG_SPY] = "FRAG_SPY",       [AKT_CNT_EXPIRED] = "EXPIRED",
      [AKT_CNT_CMD_ERROR] = "CMD_ERROR",     [AKT_CNT_CMD_UNKNOWN] = "CMD_UNKNOWN",
      [AKT_CNT_ORBIT_ERROR] = "ORBIT_ERROR", [AKT_CNT_ROI_ACCEPT] = "ROI_ACCEPT",
  };
  static const char *const link_names[AKT_NUM_LINK_COUNTERS] = {
      [AKT_LINK_CNT_STORED] = "STORED",
      [AKT_LINK_CNT_QUOTA_DROP] = "QUOTA_DROP",
      [AKT_LINK_CNT_POLICE_DROP] = "POLICE_DROP",
      [AKT_LINK_CNT_OVERFLOW_DROP] = "OVERFLOW_DROP",
      [AKT_LINK_CNT_LATE] = "LATE",
      [AKT_LINK_CNT_ERROR] = "ERROR",
      [AKT_LINK_CNT_UNLOCKED_DROP] = "UNLOCKED_DROP",
  };
  static const char *const bank_names[AKT_NUM_BANK_COUNTERS] = {
      [AKT_BANK_CNT_DATA_CORRECTED] = "DATA_CORRECTED",
      [AKT_BANK_CNT_DATA_UNCORRECTABLE] = "DATA_UNCORRECTABLE",
      [AKT_BANK_CNT_POINTER_CORRECTED] = "POINTER_CORRECTED",
      [AKT_BANK_CNT_POINTER_UNCORRECTABLE] = "POINTER_UNCORRECTABLE",
  };
  static const char *const cluster_names[AKT_NUM_CLUSTER_COUNTERS] = {
      [AKT_CLU_CNT_CLUSTERS_SENT] = "CLUSTERS_SENT",
      [AKT_CLU_CNT_SPLITS_FULL] = "SPLITS_FULL",
      [AKT_CLU_CNT_SPLITS_SIZE] = "SPLITS_SIZE",
  };
  static const char *const monitor_names[AKT_NUM_MONITOR_COUNTERS] = {
      [AKT_MON_CNT_MASKED_HITS] = "MASKED_HITS",
      [AKT_MON_CNT_NOMINATIONS] = "NOMINATIONS",
      [AKT_MON_CNT_NOMINATIONS_LOST] = "NOMINATIONS_LOST",
      [AKT_MON_CNT_HOT_MASKED] = "HOT_MASKED",
      [AKT_MON_CNT_MASK_FULL] = "MASK_FULL",
      [AKT_MON_CNT_MAP_MISSED] = "MAP_MISSED",
  };
  char name[64];
  unsigned num_links;
  unsigned max_trig;
  unsigned ring_depth;

  if (argc != 4) {
    fprintf(stderr, "usage: %s NUM_LINKS MAX_TRIG RING_DEPTH\n", argv[0]);
    return 2;
  }
  num_links = (unsigned)strtoul(argv[1], NULL, 0);
  max_trig = (unsigned)strtoul(argv[2], NULL, 0);
  ring_depth = (unsigned)strtoul(argv[3], NULL, 0);

  plain("ID", AKT_ID_OFFSET, "RO", AKT_ID_VALUE, NONE, NONE);
  plain("BUILD", AKT_BUILD_OFFSET, "RO", AKT_BUILD_VALUE(num_links, max_trig, ring_depth), NONE,
        NONE);
  plain("CTRL", AKT_CTRL_OFFSET, "CTRL", AKT_CTRL_RESET, NONE, NONE);
  plain("RESYNC", AKT_RESYNC_OFFSET, "WO", AKT_RESYNC_RESET, 0, (1L << num_links) - 1);
  plain("STATUS", AKT_STATUS_OFFSET, "RO", NONE, NONE, NONE);
  plain("LOCKED", AKT_LOCKED_OFFSET, "RO", NONE, NONE, NONE);
  plain("BCID", AKT_BCID_OFFSET, "RO", NONE, NONE, NONE);
  plain("ORBIT", AKT_ORBIT_OFFSET, "RO", NONE, NONE, NONE);
  plain("NOW", AKT_NOW_OFFSET, "RO", NONE, NONE, NONE);
  plain("HORIZON", AKT_HORIZON_OFFSET, "RO", NONE, NONE, NONE);
  plain("SEALED", AKT_SEALED_OFFSET, "RO", NONE, NONE, NONE);
  plain("COLLECT", AKT_COLLECT_OFFSET, "RO", NONE, NONE, NONE);
  plain("USED_CELLS", AKT_USED_CELLS_OFFSET, "RO", NONE, NONE, NONE);
  plain("IN_FLIGHT", AKT_IN_FLIGHT_OFFSET, "RO", NONE, NONE, NONE);
  plain("ENABLE_XING", AKT_ENABLE_XING_OFFSET, "RO", AKT_ENABLE_XING_RESET, NONE, NONE);

  plain("ORBIT_LEN", AKT_ORBIT_LEN_OFFSET, "IDLE", AKT_ORBIT_LEN_RESET, AKT_ORBIT_LEN_MIN,
        AKT_ORBIT_LEN_MAX);
  plain("LATENCY", AKT_LATENCY_OFFSET, "IDLE", AKT_LATENCY_RESET, AKT_LATENCY_MIN,
        AKT_LATENCY_MAX);
  plain("WINDOW", AKT_WINDOW_OFFSET, "IDLE", AKT_WINDOW_RESET, NONE, NONE);
  plain("LATE_MARGIN", AKT_LATE_MARGIN_OFFSET, "IDLE", AKT_LATE_MARGIN_RESET, 0,
        AKT_LATE_MARGIN_MAX);
  plain("CLUSTER_ENABLE", AKT_CLUSTER_ENABLE_OFFSET, "IDLE", AKT_CLUSTER_ENABLE_RESET, 0,
        (1L << num_links) - 1);
  for (unsigned link = 0; link < num_links; link++) {
    snprintf(name, sizeof name, "LINK_RESERVE%u", link);
    row("LINK_RESERVE", name, AKT_LINK_RESERVE_OFFSET(link), "IDLE", AKT_LINK_RESERVE_RESET, 0,
        AKT_LINK_QUOTA_MAX);
    snprintf(name, sizeof name, "LINK_CAP%u", link);
    row("LINK_CAP", name, AKT_LINK_CAP_OFFSET(link), "IDLE", AKT_LINK_CAP_RESET, 0,
        AKT_LINK_QUOTA_MAX);
  }

  plain("SPY_WEIGHT", AKT_SPY_WEIGHT_OFFSET, "RW", AKT_SPY_WEIGHT_RESET, 0, AKT_SPY_WEIGHT_MAX);
  plain("POLICE_RATE", AKT_POLICE_RATE_OFFSET, "RW", AKT_POLICE_RATE_RESET, 0,
        AKT_POLICE_RATE_MAX);
  plain("POLICE_BURST", AKT_POLICE_BURST_OFFSET, "RW", AKT_POLICE_BURST_RESET,
        AKT_POLICE_BURST_MIN, AKT_POLICE_BURST_MAX);
  plain("TRIG_BUSY_LEVEL", AKT_TRIG_BUSY_LEVEL_OFFSET, "RW", AKT_TRIG_BUSY_LEVEL_RESET(max_trig),
        0, AKT_TRIG_BUSY_LEVEL_MAX(max_trig));
  plain("BUF_BUSY_LEVEL", AKT_BUF_BUSY_LEVEL_OFFSET, "RW", AKT_BUF_BUSY_LEVEL_RESET(num_links),
        0, AKT_BUF_BUSY_LEVEL_MAX(num_links));

  plain("ECC_INJECT", AKT_ECC_INJECT_OFFSET, "INJECT", AKT_ECC_INJECT_RESET, NONE, NONE);
  plain("ECC_CAPTURE", AKT_ECC_CAPTURE_OFFSET, "W1C", AKT_ECC_CAPTURE_RESET, NONE, NONE);

  plain("HOT_INTERVAL", AKT_HOT_INTERVAL_OFFSET, "RW", AKT_HOT_INTERVAL_RESET, AKT_HOT_INTERVAL_MIN,
        AKT_HOT_INTERVAL_MAX);
  plain("HOT_NOMINATE", AKT_HOT_NOMINATE_OFFSET, "RW", AKT_HOT_NOMINATE_RESET, AKT_HOT_NOMINATE_MIN,
        AKT_HOT_NOMINATE_MAX);
  plain("HOT_THRESHOLD", AKT_HOT_THRESHOLD_OFFSET, "RW", AKT_HOT_THRESHOLD_RESET,
        AKT_HOT_THRESHOLD_MIN, AKT_HOT_THRESHOLD_MAX);
  plain("MASK_LINKS", AKT_MASK_LINKS_OFFSET, "RW", AKT_MASK_LINKS_RESET, 0,
        AKT_LINKS_MAX(num_links));
  plain("AUTO_LINKS", AKT_AUTO_LINKS_OFFSET, "RW", AKT_AUTO_LINKS_RESET, 0,
        AKT_LINKS_MAX(num_links));
  plain("HOT_CLEAR", AKT_HOT_CLEAR_OFFSET, "WO", AKT_HOT_CLEAR_RESET, 0, AKT_LINKS_MAX(num_links));
  plain("MAP_CLEAR", AKT_MAP_CLEAR_OFFSET, "WO", AKT_MAP_CLEAR_RESET, 0, AKT_LINKS_MAX(num_links));
  for (unsigned link = 0; link < num_links; link++) {
    for (unsigned entry = 0; entry < AKT_MASK_ENTRIES; entry++) {
      snprintf(name, sizeof name, "MASK%u_%u", link, entry);
      row("MASK", name, AKT_MASK_OFFSET(link, entry), "MASK", AKT_MASK_RESET, NONE, NONE);
      snprintf(name, sizeof name, "MASK_COUNT%u_%u", link, entry);
      row("MASK_COUNT", name, AKT_MASK_COUNT_OFFSET(link, entry), "RO", AKT_MASK_COUNT_RESET, NONE,
          NONE);
    }
    for (unsigned region = 0; region < AKT_MAP_REGIONS; region++) {
      snprintf(name, sizeof name, "OCC%u_%u", link, region);
      row("OCC", name, AKT_OCC_OFFSET(link, region), "RO", AKT_OCC_RESET, NONE, NONE);
    }
  }

  for (unsigned index = 0; index < AKT_NUM_GLOBAL_COUNTERS; index++) {
    snprintf(name, sizeof name, "CNT_%s", global_names[index]);
    row("GLOBAL_COUNTER", name, AKT_GLOBAL_COUNTER_OFFSET(index), "RO", AKT_COUNTER_RESET, NONE,
        NONE);
  }
  for (unsigned link = 0; link < num_links; link++) {
    for (unsigned index = 0; index < AKT_NUM_LINK_COUNTERS; index++) {
      snprintf(name, sizeof name, "LINK%u_CNT_%s", link, link_names[index]);
      row("LINK_COUNTER", name, AKT_LINK_COUNTER_OFFSET(link, index), "RO", AKT_COUNTER_RESET,
          NONE, NONE);
    }
  }
  for (unsigned link = 0; link < num_links; link++) {
    for (unsigned index = 0; index < AKT_NUM_CLUSTER_COUNTERS; index++) {
      snprintf(name, sizeof name, "LINK%u_CNT_%s", link, cluster_names[index]);
      row("CLUSTER_COUNTER", name, AKT_CLUSTER_COUNTER_OFFSET(link, index), "RO",
          AKT_COUNTER_RESET, NONE, NONE);
    }
  }
  for (unsigned link = 0; link < num_links; link++) {
    for (unsigned index = 0; index < AKT_NUM_MONITOR_COUNTERS; index++) {
      snprintf(name, sizeof name, "LINK%u_CNT_%s", link, monitor_names[index]);
      row("MONITOR_COUNTER", name, AKT_MONITOR_COUNTER_OFFSET(link, index), "RO",
          AKT_COUNTER_RESET, NONE, NONE);
    }
  }
  for (unsigned bank = 0; bank < num_links; bank++) {
    for (unsigned index = 0; index < AKT_NUM_BANK_COUNTERS; index++) {
      snprintf(name, sizeof name, "BANK%u_CNT_%s", bank, bank_names[index]);
      row("BANK_COUNTER", name, AKT_BANK_COUNTER_OFFSET(bank, index), "RO", AKT_COUNTER_RESET,
          NONE, NONE);
    }
    snprintf(name, sizeof name, "RETIRED_CELLS%u", bank);
    row("RETIRED_CELLS", name, AKT_RETIRED_CELLS_OFFSET(bank), "RO", AKT_RETIRED_CELLS_RESET, NONE,
        NONE);
  }
  return 0;
}
