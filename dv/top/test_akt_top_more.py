"""Top-level tests on the default build: enable timing, closes, drops and busy."""

from akt_top_corner_tests import (  # noqa: F401
    test_accept_in_the_last_cycle_before_a_disable,
    test_header_bits_past_a_short_orbit_are_order_errors,
)
from akt_top_drop_tests import (  # noqa: F401
    test_busy_from_buffer_level,
    test_policer_drops_counted_and_flagged,
    test_quota_drops_counted_and_flagged,
)
from akt_top_lock_tests import (  # noqa: F401
    test_clean_start_with_skew_keeps_first_lists_clean,
    test_enable_and_disable_take_effect_at_bvalid,
    test_hits_in_the_cycle_before_a_closing_strobe,
)
