"""Hot-pixel masking and maps: writes that meet a confirmation or a burst of hits."""

from akt_top_mask_tests import (  # noqa: F401
    test_detection_writes_apply_from_bvalid,
    test_hot_clear_applies_from_bvalid,
    test_map_clear_mid_burst,
    test_mask_write_applies_from_bvalid,
    test_mask_write_meets_confirmation,
)
