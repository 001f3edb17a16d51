"""Long runs of the hot-pixel targets at their own figures, outside CI."""

from akt_top_mask_tests import (  # noqa: F401
    test_hot_pixel_targets,
    test_lossless_with_monitors_100k_cycles,
    test_stuck_pixel_policer_drops_stop_at_interval_12,
)
