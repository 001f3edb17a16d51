"""Long top-level runs, outside CI."""

from akt_top_cluster_tests import test_cluster_readout_100k_cycles  # noqa: F401
from akt_top_drop_tests import test_spy_stall_alone  # noqa: F401
from akt_top_measure_tests import (  # noqa: F401
    test_fair_sharing_pool_exhausted,
    test_isolation_babbling_link,
    test_roi_accepts_100k_cycles_readout_time,
)
from akt_top_stall_tests import (  # noqa: F401
    test_crossings_past_two_to_the_16,
    test_stall_past_16_bit_crossing_counts,
)
from akt_top_tests import (  # noqa: F401
    test_lossless_100k_cycles_readout_time,
    test_stalled_port_with_triggers_arriving,
)
