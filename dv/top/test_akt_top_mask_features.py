"""Hot-pixel masking with clustering, region-of-interest accepts, quota drops and bank errors."""

from akt_top_mask_tests import (  # noqa: F401
    test_mask_clustered_links,
    test_mask_roi_and_cluster_fragments,
    test_masking_with_bank_errors,
    test_masking_with_quota_drops,
)
