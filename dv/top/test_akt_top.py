"""Top-level tests on the default build."""

from akt_top_tests import (  # noqa: F401
    test_accept_after_long_backpressure_expires,
    test_back_to_back_triggers_sharing_crossings,
    test_bc0_and_enable_at_any_orbit_phase,
    test_disable_drains_fragments_in_flight,
    test_hit_after_its_crossing_was_read_is_late,
    test_late_margin_24_with_silent_link,
    test_link_relock_while_others_run,
    test_lock_refused_while_header_bits_are_ambiguous,
    test_main_path_skew_backpressure,
    test_orbit_wrap_non_power_of_two,
    test_register_map_rules,
    test_reset_in_mid_traffic_and_first_cycle_access,
    test_trigger_after_collection_expires,
)
