"""Long top-level runs, outside CI."""

from akt_top_tests import (  # noqa: F401
    test_lossless_100k_cycles_readout_time,
    test_stalled_port_with_triggers_arriving,
)
