"""Clustered links at the top level, run on the 16-, 8- and 4-link builds."""

from akt_top_cluster_tests import (  # noqa: F401
    test_cluster_babbling_link,
    test_cluster_bank_errors_on_pairs,
    test_cluster_counters_and_register,
    test_cluster_disable_with_clusters_open,
    test_cluster_mixed_links_with_roi_accepts,
    test_cluster_order_error_in_strobe_cycle,
    test_cluster_queue_overflow_behind_stalled_port,
    test_cluster_quota_drops_and_truncation,
    test_cluster_reset_in_mid_traffic_and_first_cycle,
)
