"""Top-level testbench environment."""

from __future__ import annotations

import hashlib
import json
import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from model import vhc_model as vm
from tb.apb import ApbMaster
from tb.axi import AxiMaster
from tb.axis import AxisSink, AxisSource, LinkModel
from tb.scoreboard import Scoreboard

CLOCK_NS = 2
RESET_CYCLES = 5
RESET_SYNC_CYCLES = 2
AXI_BURST = 256
QUIET_CYCLES = 64
SWAP_POLL_LIMIT = 20_000
TRACKER_POLL_LIMIT = 2_000


# Units the model predicts beyond the main path; VHC_MODEL_UNITS (comma-separated, or none)
# overrides the default, which follows the units in the build
MODEL_UNITS = ("badchan", "capture", "tracker")
DEFAULT_UNITS = "badchan"


def model_units(units=None) -> set:
    if units is None:
        names = os.environ.get("VHC_MODEL_UNITS", DEFAULT_UNITS)
        units = [name for name in names.split(",") if name and name != "none"]
    unknown = set(units) - set(MODEL_UNITS)
    assert not unknown, f"unknown model units {unknown}"
    return set(units)


def seed_int(name: str) -> int:
    return int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little")


def build_of(dut) -> str:
    return "de" if dut._name.endswith("_de") else "se"


def num_conv_of() -> int:
    return int(json.loads(os.environ.get("VHC_PARAMS", "{}")).get("NUM_CONV", 4))


class VhcEnv:
    """Clock, reset, bus masters, stream drivers, model and scoreboard of one top-level run."""

    def __init__(
        self,
        dut,
        build: str | None = None,
        num_conv: int | None = None,
        seed: str | None = None,
        units=None,
    ):
        self.dut = dut
        self.build = build or build_of(dut)
        self.num_sets = 2 if self.build == "de" else 1
        self.num_conv = num_conv or num_conv_of()
        self.num_chan = vm.CHAN_PER_CONV * self.num_conv
        self.seed = seed or os.environ.get("VHC_SEED_NAME", "default")
        self.rng = np.random.default_rng(seed_int(self.seed))
        self.log = dut._log
        self.units = model_units(units)
        self.model = vm.VhcModel(
            self.num_sets,
            self.num_conv,
            capture_built="capture" in self.units,
            tracker_built="tracker" in self.units,
            badchan_built="badchan" in self.units,
        )
        self.apb = ApbMaster(dut)
        self.axi = AxiMaster(dut, seed=f"{self.seed}/axi", gap_prob=0.0, ready_prob=1.0)
        self.link = LinkModel("random", seed=f"{self.seed}/link")
        self.source = AxisSource(dut, self.link)
        self.sink = AxisSink(dut, seed=f"{self.seed}/sink", low=0.1)
        self.scoreboard = Scoreboard(self.model, log=self.log.info)
        self.cycle = 0
        self.view_number = 0
        self.next_kv = 0
        self.out_order = []

    # Clock and reset

    async def start(self) -> None:
        # Give rst_n a real falling edge before the first rising clock edge, because the
        # asynchronous reset of a flop that starts with rst_n already low never fires
        self.dut.rst_n.value = 1
        self.dut.clk.value = 0
        await Timer(1, unit="ns")
        self.dut.rst_n.value = 0
        await Timer(1, unit="ns")
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        cocotb.start_soon(self._stream_loop())
        await self.reset()

    async def _stream_loop(self) -> None:
        edge = RisingEdge(self.dut.clk)
        source_step = self.source.step
        sink_step = self.sink.step
        while True:
            await edge
            self.cycle += 1
            cycle = self.cycle
            source_step(cycle)
            sink_step(cycle)

    async def reset(self, cycles: int = RESET_CYCLES) -> None:
        """Pulse rst_n; views in flight are lost and every expectation is dropped."""
        self.log.info("env: reset")
        self.scoreboard.check(self.sink)
        self.scoreboard.expected.clear()
        self.source.monitor = False
        self.source.abandon()
        self.sink.protocol_check = False
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1
        await ClockCycles(self.dut.clk, RESET_SYNC_CYCLES + 1)
        self.source.clear()
        errors = self.sink.protocol_errors
        self.sink.clear()
        self.sink.protocol_errors = errors
        self.scoreboard.position = 0
        self.model.reset()
        self.out_order = []

    # Registers

    async def write(self, addr: int, data: int, strb: int = 0xF) -> bool:
        error = await self.apb.write(addr, data, strb)
        expected = self.model.apb_write(addr, data, strb)
        if error != expected:
            self.scoreboard.error(f"APB write {addr:#05x}: pslverr {error}, expected {expected}")
        return error

    async def read(self, addr: int, check: bool = True) -> int:
        data, error = await self.apb.read(addr)
        expected = self.model.apb_read(addr)
        known = ~self.model.unspecified_bits(addr)
        if check and (data & known, error) != (expected[0] & known, expected[1]):
            self.scoreboard.error(
                f"APB read {addr:#05x}: {data:#010x}/{error}, expected {expected[0]:#010x}/{expected[1]}"
            )
        return data

    async def enable(self, on: bool = True) -> None:
        value = self.model.regs[vm.REG_CTRL]
        value = value | vm.CTRL_ENABLE if on else value & ~vm.CTRL_ENABLE
        await self.write(vm.REG_CTRL, value)

    # Table port

    async def axi_write(self, addr: int, words, **options) -> int:
        words = [int(word) for word in words]
        resp = await self.axi.write(addr, words, **options)
        options.pop("awid", None)
        expected = self.model.axi_write(addr, words, **options)
        if resp != expected:
            self.scoreboard.error(f"AXI write {addr:#08x} x{len(words)}: bresp {resp}, expected {expected}")
        return resp

    async def axi_read(self, addr: int, nbeats: int, **options):
        beats = await self.axi.read(addr, nbeats, **options)
        options.pop("arid", None)
        expected = self.model.axi_read(addr, nbeats, **options)
        for number, ((data, resp), (want, want_resp)) in enumerate(zip(beats, expected)):
            if resp != want_resp or (want is not None and data != want):
                self.scoreboard.error(f"AXI read {addr:#08x} beat {number}: {data:#x}/{resp}, expected {want}/{want_resp}")
        return beats

    def shadow(self, table: int) -> int:
        return 1 - self.model.active[table]

    async def upload(self, region: int, set_index: int, words, bank: int | None = None) -> None:
        """Write a whole table region into a bank (the shadow unless told)."""
        if bank is None:
            table = vm.TBL_SLICE if region == vm.REGION_SLICE else (
                vm.dark_table(set_index) if region == vm.REGION_DARK else vm.flat_table(set_index)
            )
            bank = self.shadow(table)
        words = np.asarray(words, dtype=np.uint64)
        for first in range(0, words.size, AXI_BURST):
            address = vm.table_address(region, set_index, bank, first)
            await self.axi_write(address, words[first : first + AXI_BURST].tolist())

    async def load_set(self, set_index: int, offset=None, gain=None, bad=None, slice_offset=None, slice_gain=None):
        """Upload the given tables of one set into their shadow banks."""
        if offset is not None:
            await self.upload(vm.REGION_DARK, set_index, vm.dark_words(offset))
        if gain is not None:
            await self.upload(vm.REGION_FLAT, set_index, vm.flat_words(gain, bad))
        if slice_offset is not None:
            await self.upload(vm.REGION_SLICE, set_index, vm.slice_words(slice_offset, slice_gain))

    def first_unheaded_view(self) -> int:
        """Input index of the first passed view whose output header has not been seen."""
        if self.sink.headers < len(self.out_order):
            return self.out_order[self.sink.headers]
        view = self.model.open_view
        if view is not None and not view.dropped:
            return view.index
        return self.model.views_opened

    async def complete(self, bits: int) -> None:
        await self.write(vm.REG_COMPLETE, bits)

    async def swap(self, bits: int, wait: bool = True) -> None:
        """Request swaps; with wait, poll until the block shows them taken."""
        self.model.first_unfinished_view = self.first_unheaded_view()
        before = list(self.model.pending)
        await self.write(vm.REG_SWAP, bits)
        requested = sum(1 << table for table in range(vm.NUM_TABLES) if self.model.pending[table] and not before[table])
        if wait and requested:
            await self.wait_swaps(requested)

    async def wait_swaps(self, bits: int) -> None:
        for _ in range(SWAP_POLL_LIMIT):
            value, _ = await self.apb.read(vm.REG_SWAP)
            if not value & bits:
                break
        else:
            self.scoreboard.error(f"swaps {bits:#x} still pending after {SWAP_POLL_LIMIT} polls")
            return
        self.model.take_swaps(bits, must_from=self.source.headers_accepted)
        await self.read(vm.REG_TABLE_ACTIVE)
        await self.read(vm.REG_TABLE_VALID)

    async def commit(self, bits: int, wait: bool = True) -> None:
        """Mark shadows complete and swap them in."""
        await self.complete(bits)
        await self.swap(bits, wait)

    # Stream

    def send(self, beats: vm.Beats) -> list:
        """Queue input beats; the model sees them with the registers as they stand now."""
        views = self.model.ingest(beats)
        self.scoreboard.expect(views)
        self.out_order.extend(view.index for view in views if not view.dropped)
        self.source.send(beats, self.cycle)
        return views

    def random_codes(self, count: int | None = None, low: int = 0, high: int = 1 << 20) -> np.ndarray:
        return self.rng.integers(low, high, self.num_chan if count is None else count)

    def next_view(self, codes=None, kv: int | None = None, **options) -> vm.Beats:
        """Frame the next view in sequence; DE alternates the kV tag unless told."""
        if codes is None:
            codes = self.random_codes()
        if kv is None:
            kv = self.next_kv if self.num_sets == 2 else 0
        beats = vm.view_beats(self.view_number, codes, kv=kv, **options)
        self.view_number = (self.view_number + 1) % vm.VIEW_MOD
        self.next_kv = 1 - kv
        return beats

    def views_expected(self) -> int:
        return len(self.out_order)

    async def wait_idle(self, timeout: int | None = None) -> None:
        """Wait until every queued beat is in and every closed view is out, then check."""
        limit = timeout or (40 * self.source.pending + 20 * self.num_chan + 20_000)
        start = self.cycle
        while self.source.pending or self.sink.trailers < self.views_expected():
            await ClockCycles(self.dut.clk, 32)
            if self.cycle - start > limit:
                self.scoreboard.error(
                    f"not idle after {limit} cycles: {self.source.pending} input beats waiting, "
                    f"{self.sink.trailers} of {self.views_expected()} views out"
                )
                break
        seen = -1
        while seen != len(self.sink.data):
            seen = len(self.sink.data)
            await ClockCycles(self.dut.clk, QUIET_CYCLES)
        await self.wait_tracker()
        if not self.model.in_view:
            self.model.settle()
        self.scoreboard.check(self.sink)

        # Take the swap of the last walk, which the checked views have just requested
        if not self.model.in_view:
            self.model.settle()

    async def wait_tracker(self) -> None:
        """Poll TRK_STATUS until no walk runs and no tracker swap is pending."""
        if self.model.tracker is None:
            return
        for _ in range(TRACKER_POLL_LIMIT):
            value, _ = await self.apb.read(vm.REG_TRK_STATUS)
            if not value & 3:
                return
        self.scoreboard.error(f"tracker still busy after {TRACKER_POLL_LIMIT} polls of TRK_STATUS")

    async def check_counters(self) -> None:
        """Every event counter and the interrupt status against the model."""
        values = []
        for index in range(vm.NUM_EVENTS):
            data, error = await self.apb.read(vm.REG_COUNT_BASE + 4 * index)
            values.append(data)
            expected = self.model.counts[index]
            if error or data != expected:
                self.scoreboard.error(f"counter {vm.EVENT_NAMES[index]}: {data}, expected {expected}")
        await self.read(vm.REG_IRQ_STATUS)
        view_in = values[vm.EV["VIEW_IN"]]
        view_out = values[vm.EV["VIEW_OUT"]]
        dropped = values[vm.EV["VIEW_DROPPED"]]
        if view_in != view_out + dropped:
            self.scoreboard.error(f"VIEW_IN {view_in} != VIEW_OUT {view_out} + VIEW_DROPPED {dropped}")
        self.log.info(
            "env: counters " + ", ".join(f"{vm.EVENT_NAMES[i]}={v}" for i, v in enumerate(values) if v)
        )

    async def finish(self) -> None:
        """Drain, check every view, the table state, the counters and the view invariant."""
        await self.wait_idle()
        self.scoreboard.check(self.sink, final=True)
        if self.scoreboard.expected:
            self.scoreboard.error(f"{len(self.scoreboard.expected)} views never left the block")
        for register in (vm.REG_SWAP, vm.REG_TABLE_ACTIVE, vm.REG_TABLE_VALID, vm.REG_COMPLETE):
            await self.read(register)
        await self.check_counters()
        stats = self.scoreboard.float_stats
        if stats.beyond:
            self.scoreboard.error(
                f"{stats.beyond} samples more than 1 LSB from the float64 reference, worst {stats.worst:.4f} LSB"
            )
        for problem in self.sink.protocol_errors:
            self.scoreboard.error(f"output stream: {problem}")
        self.log.info(f"env: {self.scoreboard.report()}")
        errors = self.scoreboard.errors
        assert not errors, f"{len(errors)} errors, first: {errors[0]}"
