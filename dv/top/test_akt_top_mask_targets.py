"""Shortened runs of the hot-pixel targets, for CI."""

from akt_top_mask_tests import test_hot_pixel_targets_shortened, test_stuck_pixel_policer_drops_stop  # noqa: F401
