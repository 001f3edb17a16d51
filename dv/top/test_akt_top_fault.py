"""Stall-count edges, short resets and MAP_CLEAR against a nominating hit."""

from akt_top_fault_tests import (  # noqa: F401
    test_map_clear_meets_a_nominating_hit,
    test_short_reset_clears_every_counter,
    test_short_reset_while_a_bank_reads_an_error,
    test_stall_count_at_the_limit_across_an_enable,
    test_stall_count_edges_in_plain_traffic,
)
