"""Top-level tests for the 8- and 4-link builds and the longest ring."""

from akt_top_lock_tests import (  # noqa: F401
    test_clean_start_with_skew_keeps_first_lists_clean,
    test_relock_on_e_carries_the_drops_since_the_unlock,
    test_relock_on_h_carries_unlocked_drops,
)
from akt_top_tests import test_link_relock_while_others_run, test_main_path_skew_backpressure  # noqa: F401
