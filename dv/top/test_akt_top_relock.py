"""Top-level tests on the default build: lock refusals and relocks."""

from akt_top_lock_tests import (  # noqa: F401
    test_late_closes_in_a_row_raced_by_headers,
    test_lock_refused_on_an_alias_near_now_after_enable,
    test_orbit_len_written_after_first_bc0,
    test_relock_after_link_error_carries_dropped_count,
    test_relock_of_the_slowest_link_at_every_strobe_phase,
    test_relock_on_e_carries_the_drops_since_the_unlock,
    test_relock_on_h_carries_unlocked_drops,
    test_relock_refused_on_a_closed_crossing,
    test_unlocked_hits_with_crossings_closed_by_h,
)
