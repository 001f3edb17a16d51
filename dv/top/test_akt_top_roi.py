"""Region-of-interest accepts and command errors, run on the 16-, 8- and 4-link builds."""

from akt_top_roi_tests import (  # noqa: F401
    test_bcid_past_the_orbit_before_the_counter_loads,
    test_roi_at_the_trigger_limit,
    test_roi_command_word_after_long_stall,
    test_roi_disable_between_beats,
    test_roi_erroneous_masks,
    test_roi_expired,
    test_roi_mask_beat_held_back,
    test_roi_one_link_and_every_link,
    test_roi_overlapping_windows_different_masks,
    test_roi_random_masks_mixed_with_accepts,
    test_roi_reset_between_beats,
)
