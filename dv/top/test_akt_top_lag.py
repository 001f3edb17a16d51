"""Top-level test of the lag limit, on a build with narrow crossings."""

from akt_top_stall_tests import test_accepts_past_the_lag_limit_expire  # noqa: F401
