"""Cases whose failure is a checker assertion, each run on its own so that the simulator's exit names it."""

from akt_top_fault_tests import (  # noqa: F401
    test_masked_pixel_through_a_short_reset,
    test_spy_weight_lowered_while_both_contexts_read,
)
