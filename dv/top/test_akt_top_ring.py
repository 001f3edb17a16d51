"""Top-level tests for a short ring, where a stalled port fills it quickly."""

from akt_top_corner_tests import (  # noqa: F401
    test_both_classes_wait_for_one_window,
    test_hits_queued_when_a_drain_ends_are_discarded,
    test_stalled_port_narrow_trigger_keeps_its_window,
    test_stalled_trigger_keeps_its_crossings,
)
from akt_top_drop_tests import test_spy_stall_alone  # noqa: F401
from akt_top_tests import (  # noqa: F401
    test_main_path_skew_backpressure,
    test_stalled_port_with_triggers_arriving,
    test_trigger_after_collection_expires,
)
