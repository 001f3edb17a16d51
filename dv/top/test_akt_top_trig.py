"""Top-level tests with two triggers in flight."""

from akt_top_tests import test_back_to_back_triggers_sharing_crossings, test_main_path_skew_backpressure  # noqa: F401
