"""Top-level tests on the default build: enable timing, locking, closes, drops and busy."""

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
    test_lock_refused_on_an_alias_near_now_after_enable,
    test_orbit_len_written_after_first_bc0,
    test_relock_after_link_error_carries_dropped_count,
    test_relock_of_the_slowest_link_at_every_strobe_phase,
    test_relock_on_e_carries_the_drops_since_the_unlock,
    test_relock_on_h_carries_unlocked_drops,
    test_relock_refused_on_a_closed_crossing,
    test_unlocked_hits_with_crossings_closed_by_h,
)
