"""Top-level tests on the 4-link build: relocks after a late close."""

from akt_top_lock_tests import test_relock_after_late_close_across_the_orbit_wrap  # noqa: F401
