"""Top-level tests of bank errors on the default build."""

from akt_top_ecc_tests import test_bank_errors_in_hits_and_list_pointers, test_inject_register_rules  # noqa: F401
