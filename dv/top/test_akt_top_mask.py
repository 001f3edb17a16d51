"""Hot-pixel masking: automatic masking, the monitor registers and software entries."""

from akt_top_mask_tests import (  # noqa: F401
    test_hot_pixels_masked_automatically,
    test_mask_register_rules,
    test_mask_software_entries,
    test_monitors_at_reset_change_nothing,
)
