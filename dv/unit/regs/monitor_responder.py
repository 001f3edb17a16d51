"""Test harness stand-in for the pixel monitors' side of akt_mon_if.

It answers mask writes and monitor reads after a programmable number of
cycles, keeps its own mask tables, entry counts and map counts, and can log
every cycle of the register block's monitor outputs and write and read
channels. It is a testbench responder only and models none of the monitors'
hit processing.
"""
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

READ_MASK = 0
READ_MASK_COUNT = 1
READ_MAP = 2
PIXEL_MASK = (1 << 23) - 1
ENTRIES = 16
REGIONS = 128


@dataclass
class Request:
    cycle: int
    due: int
    kind: str
    link: int
    index: int
    set: int = 0
    pixel: int = 0
    answer_cycle: int | None = None
    refused: bool = False
    data: int = 0


@dataclass
class Cycle:
    """What the register block showed in one cycle."""
    number: int
    bvalid: int
    bready: int
    bresp: int
    rvalid: int
    rready: int
    ar_fire: int
    aw_fire: int
    w_fire: int
    write_valid: int
    write_done: int
    read_valid: int
    read_done: int
    restart: int
    hot_clear: int
    map_clear: int
    mask_links: int
    auto_links: int
    levels: tuple = field(default_factory=tuple)


class MonitorResponder:
    def __init__(self, dut, num_links):
        self.dut = dut
        self.num_links = num_links
        self.write_delay = 1
        self.read_delay = 2
        # Delays for the next reads, ahead of read_delay
        self.read_delays = []
        self.mask = [[(0, 0, 0)] * ENTRIES for _ in range(num_links)]
        self.count = [[0] * ENTRIES for _ in range(num_links)]
        self.occ = [[0] * REGIONS for _ in range(num_links)]
        self.writes = []
        self.reads = []
        self.cycle = 0
        self.tracing = False
        self.trace = []
        self._write = None
        self._read = None
        dut.mon_write_done.value = 0
        dut.mon_write_refused.value = 0
        dut.mon_read_done.value = 0
        dut.mon_read_data.value = 0
        dut.mon_counter_step.value = 0

    def start(self):
        return cocotb.start_soon(self._run())

    def mask_word(self, link, entry):
        valid, automatic, pixel = self.mask[link][entry]
        return (valid << 31) | (automatic << 30) | pixel

    def _apply_write(self, request):
        link, entry = request.link, request.index
        if request.set:
            held = any(valid and pixel == request.pixel
                       for other, (valid, _, pixel) in enumerate(self.mask[link]) if other != entry)
            if held:
                request.refused = True
                return
            self.mask[link][entry] = (1, 0, request.pixel)
        else:
            self.mask[link][entry] = (0, 0, 0)
        self.count[link][entry] = 0

    def _read_value(self, request):
        if request.kind == READ_MASK:
            return self.mask_word(request.link, request.index)
        if request.kind == READ_MASK_COUNT:
            return self.count[request.link][request.index]
        return self.occ[request.link][request.index]

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            write_done = read_done = 0
            if self._write is not None and self._write.due == self.cycle:
                request = self._write
                self._apply_write(request)
                request.answer_cycle = self.cycle
                write_done = 1
                dut.mon_write_refused.value = int(request.refused)
                self._write = None
            else:
                dut.mon_write_refused.value = 0
            dut.mon_write_done.value = write_done
            if self._read is not None and self._read.due == self.cycle:
                request = self._read
                request.data = self._read_value(request)
                request.answer_cycle = self.cycle
                read_done = 1
                dut.mon_read_data.value = request.data
                self._read = None
            dut.mon_read_done.value = read_done

            await ReadOnly()
            if int(dut.rst.value):
                self._write = None
                self._read = None
                continue
            if int(dut.mon_write_valid.value):
                assert self._write is None, "mask write while one is open"
                request = Request(self.cycle, self.cycle + self.write_delay, "write",
                                  int(dut.mon_write_link.value), int(dut.mon_write_entry.value),
                                  int(dut.mon_write_set.value), int(dut.mon_write_pixel.value))
                self.writes.append(request)
                self._write = request
            if int(dut.mon_read_valid.value):
                assert self._read is None, "monitor read while one is open"
                delay = self.read_delays.pop(0) if self.read_delays else self.read_delay
                request = Request(self.cycle, self.cycle + delay,
                                  int(dut.mon_read_kind.value), int(dut.mon_read_link.value),
                                  int(dut.mon_read_index.value))
                self.reads.append(request)
                self._read = request
            if self.tracing:
                self.trace.append(self._sample(write_done, read_done))

    def _sample(self, write_done, read_done):
        dut = self.dut
        value = lambda name: int(getattr(dut, name).value)
        return Cycle(
            number=self.cycle, bvalid=value("s_axil_bvalid"), bready=value("s_axil_bready"),
            bresp=value("s_axil_bresp"), rvalid=value("s_axil_rvalid"), rready=value("s_axil_rready"),
            ar_fire=value("s_axil_arvalid") & value("s_axil_arready"),
            aw_fire=value("s_axil_awvalid") & value("s_axil_awready"),
            w_fire=value("s_axil_wvalid") & value("s_axil_wready"),
            write_valid=value("mon_write_valid"), write_done=write_done,
            read_valid=value("mon_read_valid"), read_done=read_done,
            restart=value("mon_restart"), hot_clear=value("mon_hot_clear"),
            map_clear=value("mon_map_clear"), mask_links=value("mon_mask_links"),
            auto_links=value("mon_auto_links"),
            levels=(value("mon_hot_interval"), value("mon_hot_nominate"),
                    value("mon_hot_threshold")))
