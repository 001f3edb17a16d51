"""Occupancy maps: counts against the model and the bound on a map read."""

from akt_top_mask_tests import test_map_counts_and_clear, test_map_read_bound_no_strobe  # noqa: F401
