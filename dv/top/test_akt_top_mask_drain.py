"""The pixel monitors across a disable drain and a reset."""

from akt_top_mask_tests import (  # noqa: F401
    test_monitor_disable_drain,
    test_monitor_reset_in_mid_traffic_and_first_cycle,
)
