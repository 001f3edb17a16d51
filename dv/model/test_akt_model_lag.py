"""The collector's lag of g behind NOW in the reference model: the expiry limit and the stop."""

import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from akt_model import Lane, Model, Record, Trigger  # noqa: E402
from akt_regs import ADDR, PHYS, SPY, command_word  # noqa: E402

ORBIT_LEN = 300
LATENCY = 40
LATE_MARGIN = 16
RETENTION = LATENCY + 3 + LATE_MARGIN
LIMIT_32 = (1 << 31) - 16


def held_at_lag(first, lag, width=32):
    """An enabled model whose only trigger in flight pins crossing first, with NOW lag crossings past it. The
    pin holds g at first, so the model knows the lag exactly."""
    model = Model(num_links=4, xing_width=width)
    model.regs.update(ORBIT_LEN=ORBIT_LEN, LATENCY=LATENCY, LATE_MARGIN=LATE_MARGIN)
    model.enabled = True
    model.loaded = True
    model.e = first - 100
    model.now = first + lag
    model.bcid = (model.now - 1) % ORBIT_LEN
    model.h = model.now - LATE_MARGIN
    model.lanes = [Lane(link, model.h) for link in range(4)]
    holder = Trigger(0, 10, command_word(1, 0, PHYS), 0, num_links=4)
    holder.first = first
    holder.last = first + 2
    model.triggers.append(holder)
    model.active_triggers.append(holder)
    return model, holder


def accept_recent(model, cycle, trigger_id):
    """A spy accept for the crossing LATENCY before NOW, well inside its retention."""
    bcid = (model.bcid - LATENCY) % ORBIT_LEN
    return model.command(cycle, command_word(trigger_id, bcid, SPY), 0)


@pytest.mark.parametrize("first", [5000, (1 << 32) - 1000], ids=["low", "across_the_wrap"])
@pytest.mark.parametrize("lag, expired", [(LIMIT_32 - 1, False), (LIMIT_32, True), (LIMIT_32 + 1, True)])
def test_accept_at_the_lag_limit(first, lag, expired):
    """g pinned at first, NOW lag crossings on. In the across_the_wrap case NOW has passed 2^32 and g has
    not, and the lag must still count from the crossings."""
    model, _ = held_at_lag(first, lag)
    assert model.lag_bounds(1000, 1001) == (lag, lag)
    trigger = accept_recent(model, 1000, 2)
    assert trigger.first + RETENTION > model.now
    assert trigger.expired is expired
    assert not trigger.expired_either
    assert (model.glb["EXPIRED"].lo, model.glb["EXPIRED"].hi) == (int(expired), int(expired))
    if expired:
        assert model.fragment(trigger).must_expire
        assert any("lag" in note for note in trigger.notes)


def test_accept_with_g_unknown_near_the_limit_may_expire():
    """The pin that holds g may itself have expired, so g lies anywhere from its first crossing up to NOW - R:
    an accept at that point may or may not be expired."""
    model, holder = held_at_lag(5000, LIMIT_32 + 10)
    holder.expired_either = True
    low, high = model.lag_bounds(1000, 1001)
    assert low < LIMIT_32 <= high
    trigger = accept_recent(model, 1000, 2)
    assert not trigger.expired and trigger.expired_either
    assert (model.glb["EXPIRED"].lo, model.glb["EXPIRED"].hi) == (0, 1)


def test_lag_stops_for_good_until_a_disable():
    """The lag reaches 2^32 - 1 at a strobe and stops there: two cycles on, the age test passes everything and
    every accept is expired, even after the pin has gone and g has caught up. A disable starts the count
    again."""
    first = 1000
    model, holder = held_at_lag(first, (1 << 32) - 2)
    model.lag_periods.append([0, None, None, None])
    assert model.lag_state() is None
    model.strobe(2000, 0)
    assert model.now - first == (1 << 32) - 1
    assert model.lag_state(2001) is None
    assert model.lag_state(2002) == "certain"
    assert model.age_retention(2002) == 0

    # the port takes the pinned fragment and the collector catches up
    holder.end_cycle = 2010
    model.active_triggers.remove(holder)
    assert model.lag_bounds(3000, 3001)[1] < model.lag_expiry
    trigger = accept_recent(model, 3000, 2)
    assert trigger.expired and "lag stopped" in trigger.notes

    model.stop(3100)
    assert model.lag_state(3150) is None
    model.start(3200, model.now + 1)
    for cycle in range(3210, 3210 + 10 * 100, 10):
        model.strobe(cycle, 0)
    assert model.lag_state() is None
    assert model.age_retention() == RETENTION
    trigger = accept_recent(model, 4300, 3)
    assert not trigger.expired and not trigger.expired_either
    assert model.lag_state(2500) == "certain"


def test_lag_below_the_limit_does_not_stop():
    """One crossing short of 2^32 - 1 the count goes on, and an accept once the pin has gone is not expired."""
    model, holder = held_at_lag(1000, (1 << 32) - 3)
    model.lag_periods.append([0, None, None, None])
    model.strobe(2000, 0)
    assert model.lag_state(2100) is None
    holder.end_cycle = 2010
    model.active_triggers.remove(holder)
    trigger = accept_recent(model, 3000, 2)
    assert not trigger.expired and not trigger.expired_either


def sixteen_bit_record(spy_lags, stop_lag=None):
    """Strobes every 2 cycles with BC0 on the first, the block enabled at cycle 20 and no link words. A physics
    accept in cycle 300 pins its window and its port never takes the fragment. Spy accepts follow, each when
    NOW is its lag past that window's first crossing."""
    record = Record()
    last = max(spy_lags + [stop_lag or 0]) + 400
    record.strobes = [(5 + 2 * index, int(index == 0)) for index in range(last)]
    record.writes = [(1, ADDR["ORBIT_LEN"], ORBIT_LEN, 0xF, 3), (2, ADDR["LATENCY"], LATENCY, 0xF, 4),
                     (3, ADDR["LATE_MARGIN"], LATE_MARGIN, 0xF, 5), (20, ADDR["CTRL"], 1, 0xF, 23)]

    def cycle_at(now):
        # NOW reads n from the cycle after strobe n, which is in cycle 3 + 2n
        return 4 + 2 * now

    held_now = 148
    held_first = held_now - LATENCY - 1
    record.commands = [(cycle_at(held_now), command_word(1, (held_now - LATENCY - 1) % ORBIT_LEN, PHYS), 0)]
    for index, lag in enumerate(spy_lags):
        now = held_first + lag
        record.commands.append((cycle_at(now), command_word(2 + index, (now - LATENCY - 1) % ORBIT_LEN, SPY), 0))
    record.fragment_ends = {PHYS: [], SPY: []}
    return record, held_first, cycle_at


def test_lag_limit_at_sixteen_bit_crossings():
    """At AKT_XING_W = 16 the limit is 2^15 - 16 and the stop 2^16 - 1, driven by strobes from an enable."""
    limit = (1 << 15) - 16
    lags = [limit - 1, limit, limit + 1, limit + 40]
    record, held_first, cycle_at = sixteen_bit_record(lags, stop_lag=(1 << 16) + 2)
    model = Model(num_links=4, xing_width=16)
    expect = model.run(record)
    assert expect.errors == []
    holder, *spies = expect.triggers
    assert holder.first == held_first and not holder.expired and not holder.expired_either
    assert [trigger.first for trigger in spies] == [held_first + lag - LATENCY - 1 for lag in lags]
    assert [(trigger.expired, trigger.expired_either) for trigger in spies] == [
        (False, False), (True, False), (True, False), (True, False)]
    assert [fragment.must_expire for fragment in expect.fragments[SPY]] == [False, True, True, True]
    assert (expect.global_counters["EXPIRED"].lo, expect.global_counters["EXPIRED"].hi) == (3, 3)

    # the strobe that makes NOW - g = 2^16 - 1 stops the lag two cycles later
    stop_strobe = cycle_at(held_first + (1 << 16) - 1) - 1
    assert model.lag_state(stop_strobe + 1) is None
    assert model.lag_state(stop_strobe + 2) == "certain"


if __name__ == "__main__":
    sys.exit(pytest.main([__file__, "-q"]))
