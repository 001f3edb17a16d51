"""Hot-pixel masking: full tables and candidates, HOT_CLEAR, freed entries and refused duplicates."""

from akt_top_mask_tests import (  # noqa: F401
    test_duplicate_mask_write_refused,
    test_full_mask_table_and_candidates,
    test_hot_clear_and_freed_entries,
)
