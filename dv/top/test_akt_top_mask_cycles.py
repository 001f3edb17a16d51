"""Hot-pixel masking at the cycles of enable, disable, resync and closing strobes."""

from akt_top_mask_tests import (  # noqa: F401
    test_enable_and_disable_take_effect_at_bvalid_masked,
    test_mask_enable_disable_resync_cycles,
    test_masked_hits_in_the_cycle_of_a_closing_strobe,
    test_relock_on_e_carries_the_drops_since_the_unlock_masked,
)
