"""Cycle watchdog shared by the unit testbenches."""

import contextlib
import itertools

import cocotb
from cocotb.triggers import Event, First, Timer
from cocotb.utils import get_sim_time


class WatchdogExpired(AssertionError):
    pass


class CycleWatchdog:
    """Ends the running test when a wait on the design outlasts its cycle budget.

    The check runs in a task of its own on a simulator timer, so it costs
    nothing per cycle and ends a test stuck in any await, a bus transfer or
    an event included. A task that raises ends the test it belongs to, so a
    bench makes one watchdog per test.
    """

    def __init__(self, period_ns, name):
        self.period_ns = period_ns
        self.name = name
        self.deadlines = {}
        self.keys = itertools.count()
        self.changed = Event()
        self.task = None

    def cycles_now(self):
        return get_sim_time("ns") / self.period_ns

    @contextlib.contextmanager
    def deadline(self, cycles, what):
        """Fail the test unless the block ends within `cycles` clock cycles."""
        if self.task is None or self.task.done():
            self.task = cocotb.start_soon(self.watch())
        key = next(self.keys)
        start = get_sim_time("ns")
        self.deadlines[key] = (start + max(1, cycles) * self.period_ns, start, cycles, what)
        self.changed.set()
        try:
            yield
        finally:
            del self.deadlines[key]
            self.changed.set()

    async def watch(self):
        while True:
            self.changed.clear()
            if not self.deadlines:
                await self.changed.wait()
                continue
            end, start, cycles, what = min(self.deadlines.values())
            now = get_sim_time("ns")
            if now >= end - 1e-6:
                raise WatchdogExpired(
                    f"{self.name}: watchdog: {what} not done {cycles} cycles after cycle "
                    f"{round(start / self.period_ns)}, at cycle {round(now / self.period_ns)}")
            await First(Timer(end - now, "ns", round_mode="ceil"), self.changed.wait())
