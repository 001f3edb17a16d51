"""Shortened runs of the requirements' targets, for CI."""

from akt_top_cluster_tests import test_cluster_readout_shortened  # noqa: F401
from akt_top_measure_tests import (  # noqa: F401
    test_fair_sharing_shortened,
    test_lossless_and_isolation_shortened,
    test_roi_accepts_readout_time_shortened,
)
