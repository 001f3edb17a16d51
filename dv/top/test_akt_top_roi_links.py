"""Region-of-interest accepts on the 8- and 4-link builds."""

from akt_top_roi_tests import (  # noqa: F401
    test_roi_erroneous_masks,
    test_roi_one_link_and_every_link,
    test_roi_overlapping_windows_different_masks,
    test_roi_random_masks_mixed_with_accepts,
)
