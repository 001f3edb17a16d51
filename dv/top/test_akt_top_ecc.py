"""Top-level tests of bank errors on the default build."""

from akt_top_ecc_tests import (  # noqa: F401
    test_bank_errors_in_hits_and_list_pointers,
    test_free_list_pointer_corrected,
    test_inject_register_rules,
)
