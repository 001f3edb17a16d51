"""Top-level tests on the default build: the main path, triggers and relocks."""

from akt_top_tests import (  # noqa: F401
    test_back_to_back_triggers_sharing_crossings,
    test_hit_after_its_crossing_was_read_is_late,
    test_link_relock_while_others_run,
    test_main_path_skew_backpressure,
    test_orbit_wrap_non_power_of_two,
    test_reset_in_mid_traffic_and_first_cycle_access,
    test_trigger_after_collection_expires,
)
