"""Shortened runs of the requirements' targets, for CI."""

from akt_top_measure_tests import test_fair_sharing_shortened, test_lossless_and_isolation_shortened  # noqa: F401
