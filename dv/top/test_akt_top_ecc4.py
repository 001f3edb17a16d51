"""Top-level tests of bank errors on the four-link build."""

from akt_top_ecc_tests import test_free_list_pointer_retires_cells, test_inject_register_rules  # noqa: F401
