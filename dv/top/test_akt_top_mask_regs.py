"""Hot-pixel masking: detection registers written mid-interval and a pixel masked mid-window."""

from akt_top_mask_tests import (  # noqa: F401
    test_detection_registers_written_mid_interval,
    test_mask_hot_pixel_mid_window,
)
