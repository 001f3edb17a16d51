"""Top-level tests on the default build: enable, drain, lock rules and the register map."""

from akt_top_tests import (  # noqa: F401
    test_accept_after_long_backpressure_expires,
    test_bc0_and_enable_at_any_orbit_phase,
    test_disable_drains_fragments_in_flight,
    test_late_margin_24_with_silent_link,
    test_lock_refused_while_header_bits_are_ambiguous,
    test_register_map_rules,
)
