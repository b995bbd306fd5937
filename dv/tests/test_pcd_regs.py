"""Photon-counting engine registers, events and interrupt."""

from __future__ import annotations

import json
import os
import random
import zlib
from collections import deque
from dataclasses import dataclass
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from model import vhc_pcd_model as pm
from tb.apb import ApbMaster
from tb.runner import SimConfig, run_test, seed_value
from tests.cases import pcd_data

MODULE = Path(__file__).stem
CLOCK_NS = 2
RESET_CYCLES = 5
SYNC_CYCLES = 2
IDLE_QUIET_CYCLES = 120
IDLE_TIMEOUT_CYCLES = 40_000
EVENT_SETTLE_CYCLES = 24
IRQ_SEARCH_CYCLES = 64
MAX_MESSAGES = 40
TABLE_ACCESS_CYCLES = 8

# Builds: the small one (its counters saturate early) for most tests, and the default size
PCD_SMALL = SimConfig(build="pcd", parameters={"MAX_ROW_LEN": 16, "MAX_PIXELS": 256, "COUNT_W": 8})
PCD_DEFAULT = SimConfig(build="pcd")

# Register map
REG_ID = 0x000
REG_MAX_ROW_LEN = 0x004
REG_MAX_PIXELS = 0x008
REG_CTRL = 0x010
REG_STATUS = 0x014
REG_ROW_LEN = 0x018
REG_NUM_ROWS = 0x01C
REG_RATE_SCALE = 0x020
REG_TABLE_ID = 0x024
REG_ACTIVE_TABLE_ID = 0x028
REG_SWAP = 0x02C
REG_TABLE_SEL = 0x030
REG_TABLE_ADDR = 0x034
REG_TABLE_DATA = 0x038
REG_TABLE_VALID = 0x03C
REG_IRQ_STATUS = 0x100
REG_IRQ_ENABLE = 0x104
REG_COUNT_BASE = 0x200
TABLE_GROUP = range(0x024, 0x040)
ID_VALUE = 0x56484401

STATUS_IDLE = 1 << 0
STATUS_SWAP_PENDING = 1 << 1
STATUS_SHADOW_BUSY = 1 << 2
STATUS_ACTIVE_VALID = 1 << 3
STATUS_SHADOW_VALID = 1 << 4
STATUS_VIEW_OPEN = 1 << 5
STATUS_ACTIVE_SET = 1 << 6

TABLE_PIXEL = 0
TABLE_CURVE = 1
TABLE_COEF = 2
CURVE_WORDS = 2048
COEF_WORDS = 32

EVENT_NAMES = pm.EVENT_NAMES
EV = {name: index for index, name in enumerate(EVENT_NAMES)}
NUM_EVENTS = len(EVENT_NAMES)
EVENT_MASK = (1 << NUM_EVENTS) - 1

# Output flags and view status bits
FLAG_NAMES = ("BAD", "SATURATED", "ORDER", "RANGE", "INTERPOLATED", "UNRECOVERED", "SUBSTITUTED", "CLIPPED", "NO_CAL")
FLAG = {name: 1 << index for index, name in enumerate(FLAG_NAMES)}
VIEW_CRC_ERROR = 1 << 0
VIEW_GAP = 1 << 1
VIEW_SHORT = 1 << 2
VIEW_LONG = 1 << 3
VIEW_UNTERMINATED = 1 << 4
VIEW_NO_CAL = 1 << 5

# Pixel events and the flag that counts each
PIXEL_EVENT_FLAGS = {
    "BAD": "BAD",
    "SATURATED": "SATURATED",
    "ORDER": "ORDER",
    "RANGE": "RANGE",
    "UNRECOVERED": "UNRECOVERED",
    "CLIPPED": "CLIPPED",
}


@dataclass(frozen=True)
class Register:
    name: str
    offset: int
    kind: str
    mask: int


REGISTERS = (
    Register("ID", REG_ID, "RO", 0xFFFFFFFF),
    Register("MAX_ROW_LEN", REG_MAX_ROW_LEN, "RO", 0xFFFF),
    Register("MAX_PIXELS", REG_MAX_PIXELS, "RO", 0x1FFFF),
    Register("CTRL", REG_CTRL, "RW", 0x1),
    Register("STATUS", REG_STATUS, "RO", 0x7F),
    Register("ROW_LEN", REG_ROW_LEN, "RW", 0xFFFF),
    Register("NUM_ROWS", REG_NUM_ROWS, "RW", 0xFFFF),
    Register("RATE_SCALE", REG_RATE_SCALE, "RW", 0xFFFF),
    Register("TABLE_ID", REG_TABLE_ID, "RW", 0xFFFFFFFF),
    Register("ACTIVE_TABLE_ID", REG_ACTIVE_TABLE_ID, "RO", 0xFFFFFFFF),
    Register("SWAP", REG_SWAP, "WO", 0x1),
    Register("TABLE_SEL", REG_TABLE_SEL, "RW", 0x3),
    Register("TABLE_ADDR", REG_TABLE_ADDR, "RW", 0xFFFF),
    Register("TABLE_DATA", REG_TABLE_DATA, "RW", 0xFFFFFFFF),
    Register("TABLE_VALID", REG_TABLE_VALID, "RW", 0x1),
    Register("IRQ_STATUS", REG_IRQ_STATUS, "W1C", EVENT_MASK),
    Register("IRQ_ENABLE", REG_IRQ_ENABLE, "RW", EVENT_MASK),
)
COUNTERS = tuple(Register(f"COUNT_{index}", REG_COUNT_BASE + 4 * index, "WC", 0xFFFFFFFF) for index in range(NUM_EVENTS))
ALL_REGISTERS = REGISTERS + COUNTERS
BY_NAME = {register.name: register for register in ALL_REGISTERS}
DEFINED = {register.offset for register in ALL_REGISTERS}

# Registers read without side effects (a TABLE_DATA read moves TABLE_ADDR)
PLAIN_REGISTERS = tuple(register for register in ALL_REGISTERS if register.name != "TABLE_DATA")


def counter_address(name: str) -> int:
    return REG_COUNT_BASE + 4 * EV[name]


def reset_value(bench: "PcdBench", register: Register) -> int:
    """Reset value from the register table of the specification."""
    values = {
        "ID": ID_VALUE,
        "MAX_ROW_LEN": bench.max_row_len,
        "MAX_PIXELS": bench.max_pixels,
        "STATUS": STATUS_IDLE,
        "ROW_LEN": bench.max_row_len,
        "NUM_ROWS": bench.max_pixels // bench.max_row_len,
    }
    return values.get(register.name, 0)


# Stream beats


def pixel_word(counts) -> int:
    word = 0
    for threshold, count in enumerate(counts):
        word |= (int(count) & 0xFFFF) << (16 * threshold)
    return word


def crc_of(words) -> int:
    """CRC-32 of IEEE 802.3 over 64-bit beats, least significant byte first."""
    return zlib.crc32(b"".join(int(word).to_bytes(8, "little") for word in words)) & 0xFFFFFFFF


def view_beats(number: int, counts, status_word: int = 0, trailer: str | None = "good") -> list[tuple[int, int, int]]:
    """A header, one beat per row of counts and a trailer (good, bad CRC, or None for no trailer)."""
    header = (number & 0xFFFFFFFF) | (status_word & 0xFFFFFFFF) << 32
    words = [header] + [pixel_word(row) for row in counts]
    beats = [(header, 1, 0)] + [(word, 0, 0) for word in words[1:]]
    if trailer is not None:
        crc = crc_of(words)
        if trailer == "bad":
            crc ^= 0x00010000
        beats.append((crc | 0xC0DE << 32, 0, 1))
    return beats


def ordered_counts(rng: np.random.Generator, count: int, high: int = 3000) -> np.ndarray:
    """Valid pixels: C0 >= C1 >= C2 >= C3, none at 65,535."""
    values = np.sort(rng.integers(0, high, size=(count, 4)), axis=1)[:, ::-1]
    return values.astype(np.int64)


@dataclass
class OutBeat:
    cycle: int
    data: int
    user: int
    last: int

    @property
    def kind(self) -> str:
        return "header" if self.user else "trailer" if self.last else "pixel"

    def y(self, threshold: int) -> int:
        value = self.data >> (24 * threshold) & 0xFFFFFF
        return value - (1 << 24) if value & 0x800000 else value

    @property
    def flags(self) -> int:
        return self.data >> 112 & 0xFFFF

    @property
    def raw_count(self) -> int:
        return self.data >> 96 & 0xFFFF

    @property
    def header_word(self) -> int:
        return self.data & 0xFFFFFFFFFFFFFFFF

    @property
    def row_len(self) -> int:
        return self.data >> 64 & 0xFFFF

    @property
    def num_rows(self) -> int:
        return self.data >> 80 & 0xFFFF

    @property
    def table_id(self) -> int:
        return self.data >> 96 & 0xFFFFFFFF

    @property
    def status(self) -> int:
        return self.data & 0xFF

    @property
    def pixels(self) -> int:
        return self.data >> 32 & 0xFFFFFFFF

    @property
    def dropped(self) -> int:
        return self.data >> 64 & 0xFFFFFFFF

    @property
    def view(self) -> int:
        return self.data >> 96 & 0xFFFFFFFF


@dataclass
class Access:
    cycle: int
    first_access: int
    write: bool
    address: int
    wdata: int
    strb: int
    error: bool
    rdata: int


def split_views(beats: list[OutBeat]) -> list[list[OutBeat]]:
    """Output beats grouped per view, header first, trailer last (an open view at the end)."""
    views = []
    for beat in beats:
        if beat.user or not views or views[-1][-1].last:
            views.append([])
        views[-1].append(beat)
    return views


def _value(signal) -> int | None:
    value = signal.value
    return int(value) if value.is_resolvable else None


# Bench


class PcdBench:
    """Clock, reset, APB master, input source and output sink of vhc_pcd_top, cycle by cycle.

    Cycle n starts at rising edge n. The monitor drives the stream ends just after each edge and
    samples every handshake in the read-only phase after the falling edge, so a beat or an
    access recorded in cycle n takes effect at edge n + 1.
    """

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.seed = os.environ.get("VHC_SEED_NAME", "default")
        params = json.loads(os.environ.get("VHC_PARAMS", "{}"))
        self.max_row_len = int(params.get("MAX_ROW_LEN", 512))
        self.max_pixels = int(params.get("MAX_PIXELS", 16384))
        self.count_w = int(params.get("COUNT_W", 32))
        self.count_mask = (1 << self.count_w) - 1
        self.rng = np.random.default_rng(seed_value(f"{self.seed}/data"))
        self.pyrng = random.Random(seed_value(f"{self.seed}/bench"))
        self.apb = ApbMaster(dut, seed=f"{self.seed}/apb", wait_states=None)
        self.errors: list[str] = []
        self.error_count = 0
        self.cycle = 0
        self.in_reset = True
        self.resets = 0
        self.release_cycle = None

        # Set up the input source
        self.queue: deque = deque()
        self.offer_at = 0
        self.gap_probability = 0.0
        self.offering = False
        self.accepted: list[tuple[int, int, int, int]] = []
        self.trigger = None
        self.triggered_cycle = None
        self.stall_cycles = 0

        # Set up the output sink
        self.ready_low_probability = 0.0
        self.hold_output = False
        self.out: list[OutBeat] = []
        self.expect_header = True
        self.waiting_beat = None
        self.last_out_valid = 0
        self.ready_now = 0

        # Record APB accesses and the irq pin per cycle
        self.accesses: list[Access] = []
        self.access_start = None
        self.refused = 0
        self.irq_trace = bytearray()
        self.irq_base = 0

        self._idle_inputs()

    # Messages

    def error(self, message: str) -> None:
        self.error_count += 1
        if len(self.errors) < MAX_MESSAGES:
            self.errors.append(message)
            self.log.error(message)

    def check(self, condition, message: str) -> None:
        if not condition:
            self.error(message)

    def finish(self) -> None:
        assert not self.error_count, f"{self.error_count} errors, first: {self.errors[0]}"
        self.log.info(f"bench: done at cycle {self.cycle} with no errors")

    # Clock and reset

    def _idle_inputs(self) -> None:
        dut = self.dut
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tdata.value = 0
        dut.s_axis_tuser.value = 0
        dut.s_axis_tlast.value = 0
        dut.m_axis_tready.value = 0
        self.apb.idle()

    async def start(self, reset_cycles: int = RESET_CYCLES) -> None:
        """Start the clock from random initial state with rst_n low, then release it."""
        dut = self.dut

        # Give rst_n a falling edge before the first clock edge, because an asynchronous
        # reset that starts low never fires in the model
        dut.rst_n.value = 1
        dut.clk.value = 0
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        cocotb.start_soon(self._monitor())
        await self.hold_reset(reset_cycles)
        await self.release_reset()
        await self.wait_sync()
        self.log.info(
            f"bench: out of reset at cycle {self.cycle}, MAX_ROW_LEN {self.max_row_len}, "
            f"MAX_PIXELS {self.max_pixels}, COUNT_W {self.count_w}, seed {self.seed}"
        )

    def check_outputs_low(self, when: str, strict: bool = True) -> None:
        """Ready, valid and irq low; with strict, tuser, tlast, pslverr and prdata known 0 too."""
        dut = self.dut
        names = ["s_axis_tready", "pready", "m_axis_tvalid", "irq"]
        if strict:
            names += ["m_axis_tuser", "m_axis_tlast", "pslverr", "prdata"]
        for name in names:
            value = getattr(dut, name).value
            if not value.is_resolvable or int(value) != 0:
                self.error(f"{when}: {name} is {value}, expected 0")

    async def assert_reset(self) -> None:
        """Pull rst_n low between two clock edges and drop everything the bench has in flight."""
        await FallingEdge(self.dut.clk)
        await Timer(self.pyrng.randrange(100, 900), unit="ps")
        self.dut.rst_n.value = 0
        self.in_reset = True
        self.queue.clear()
        self.offering = False
        self.trigger = None
        self.waiting_beat = None
        self._idle_inputs()
        self.log.info(f"bench: rst_n low in cycle {self.cycle}")

    async def hold_reset(self, cycles: int) -> None:
        """Keep rst_n low for the given cycles; the outputs are low from the second edge in reset on."""
        # Skip the first rising edge in reset, at which the outputs may still change, and
        # check before each later edge what a neighbour samples there
        for edge in range(2, cycles + 2):
            await RisingEdge(self.dut.clk)
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            self.check_outputs_low(f"rising edge {edge} in reset")

    async def release_reset(self) -> None:
        """Raise rst_n between two edges; cycle release_cycle is the one in which it rises."""
        await FallingEdge(self.dut.clk)
        await Timer(self.pyrng.randrange(100, 900), unit="ps")
        self.dut.rst_n.value = 1
        self.release_cycle = self.cycle
        self.resets += 1
        self.expect_header = True
        self.access_start = None

    async def wait_sync(self) -> None:
        """The cycle of the release and the next one: nothing is accepted, outputs low."""
        await ReadOnly()
        self.check_outputs_low("cycle of the release", strict=False)
        await self.mid_cycle(self.release_cycle + 1)
        await ReadOnly()
        self.check_outputs_low("cycle after the release", strict=False)
        self.in_reset = False

    # Cycle-by-cycle monitor

    async def _monitor(self) -> None:
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if not self.in_reset:
                self._drive()
            await FallingEdge(dut.clk)
            if self.trigger is not None and not self.in_reset:
                self._check_trigger()
            await ReadOnly()
            self._sample()

    def _drive(self) -> None:
        dut = self.dut
        if not self.offering and self.queue and self.cycle >= self.offer_at:
            data, user, last = self.queue[0]
            dut.s_axis_tdata.value = data
            dut.s_axis_tuser.value = user
            dut.s_axis_tlast.value = last
            dut.s_axis_tvalid.value = 1
            self.offering = True
        elif not self.offering:
            dut.s_axis_tvalid.value = 0
            dut.s_axis_tdata.value = self.pyrng.getrandbits(64)
            dut.s_axis_tuser.value = self.pyrng.getrandbits(1)
            dut.s_axis_tlast.value = self.pyrng.getrandbits(1)
        if self.hold_output:
            ready = 0
        elif self.ready_low_probability > 0:
            ready = int(self.pyrng.random() >= self.ready_low_probability)
        else:
            ready = 1
        dut.m_axis_tready.value = ready
        self.ready_now = ready

    def _check_trigger(self) -> None:
        """Offer the next queued beat in this cycle when the awaited APB moment has come."""
        dut = self.dut
        address, moment = self.trigger
        if not (int(dut.psel.value) and int(dut.penable.value)) or int(dut.paddr.value) & 0xFFC != address:
            return
        if moment == "first" and self.access_start is not None:
            return
        if moment in ("complete", "after") and not int(dut.pready.value):
            return
        self.trigger = None
        self.triggered_cycle = self.cycle
        if moment == "after":
            self.offer_at = self.cycle + 1
            return
        assert not self.offering and self.queue, "trigger without a queued beat"
        data, user, last = self.queue[0]
        dut.s_axis_tdata.value = data
        dut.s_axis_tuser.value = user
        dut.s_axis_tlast.value = last
        dut.s_axis_tvalid.value = 1
        self.offering = True

    def _sample(self) -> None:
        dut = self.dut
        cycle = self.cycle
        irq = _value(dut.irq)
        self.irq_trace.append(2 if irq is None else irq)
        if self.in_reset:
            return

        # Take the input handshake
        if self.offering:
            ready = _value(dut.s_axis_tready)
            if ready is None:
                self.error(f"cycle {cycle}: s_axis_tready is unknown")
            elif ready:
                data, user, last = self.queue.popleft()
                self.accepted.append((cycle, data, user, last))
                self.offering = False
                gap = 0
                if self.gap_probability > 0:
                    while self.pyrng.random() < self.gap_probability:
                        gap += 1
                self.offer_at = cycle + 1 + gap
            else:
                self.stall_cycles += 1

        # Take the output handshake and check stability
        valid = _value(dut.m_axis_tvalid)
        if valid is None:
            self.error(f"cycle {cycle}: m_axis_tvalid is unknown")
            valid = 0
        self.last_out_valid = cycle if valid else self.last_out_valid
        if self.waiting_beat is not None:
            held = self.waiting_beat
            now = (valid, _value(dut.m_axis_tdata), _value(dut.m_axis_tuser), _value(dut.m_axis_tlast))
            if now != (1, held.data, held.user, held.last):
                self.error(f"cycle {cycle}: m_axis changed while stalled, {now} after {held}")
        self.waiting_beat = None
        if valid:
            data = _value(dut.m_axis_tdata)
            user = _value(dut.m_axis_tuser)
            last = _value(dut.m_axis_tlast)
            if data is None or user is None or last is None:
                self.error(f"cycle {cycle}: m_axis_tdata/tuser/tlast unknown with tvalid high")
                data, user, last = data or 0, user or 0, last or 0
            beat = OutBeat(cycle, data, user, last)
            if self.ready_now:
                if self.expect_header and not user:
                    self.error(f"cycle {cycle}: first output beat after reset is not a header: {beat.kind}")
                self.expect_header = False
                self.out.append(beat)
            else:
                self.waiting_beat = beat

        # Record an APB completion
        if int(dut.psel.value) and int(dut.penable.value):
            if self.access_start is None:
                self.access_start = cycle
            pready = _value(dut.pready)
            if pready:
                error = bool(_value(dut.pslverr))
                rdata = _value(dut.prdata) or 0
                self.accesses.append(
                    Access(
                        cycle,
                        self.access_start,
                        bool(int(dut.pwrite.value)),
                        int(dut.paddr.value),
                        int(dut.pwdata.value),
                        int(dut.pstrb.value),
                        error,
                        rdata,
                    )
                )
                self.access_start = None
                if error:
                    self.refused += 1
        else:
            self.access_start = None

    def irq_at(self, cycle: int) -> int:
        return self.irq_trace[cycle - 1]

    # Time

    async def mid_cycle(self, cycle: int) -> None:
        """Wait for the falling edge inside the given cycle (or the next one if it has passed)."""
        while True:
            await FallingEdge(self.dut.clk)
            if self.cycle >= cycle:
                return

    async def cycles(self, count: int) -> None:
        await ClockCycles(self.dut.clk, count)

    # Registers

    async def write(self, address: int, data: int, strb: int = 0xF, now: bool = False) -> bool:
        """Write a word and check the completion timing; returns pslverr."""
        error = await self.apb.write(address, data, strb=strb, now=now)
        self._check_timing(address, "write")
        return error

    async def read(self, address: int, now: bool = False) -> tuple[int, bool]:
        data, error = await self.apb.read(address, now=now)
        self._check_timing(address, "read")
        return data, error

    def _check_timing(self, address: int, what: str) -> None:
        waits = self.apb.last_wait_states
        if address & 0xFFC in TABLE_GROUP:
            self.check(waits <= TABLE_ACCESS_CYCLES - 1, f"{what} of {address:#05x}: {waits} wait states, at most 7 allowed")
        else:
            self.check(waits == 1, f"{what} of {address:#05x}: {waits} wait states, expected 1")

    async def set(self, address: int, data: int, now: bool = False) -> None:
        """Write a word that must be accepted."""
        error = await self.write(address, data, now=now)
        self.check(not error, f"write of {data:#x} to {address:#05x} refused")

    async def get(self, address: int, now: bool = False) -> int:
        """Read a word that must be served."""
        data, error = await self.read(address, now=now)
        self.check(not error, f"read of {address:#05x} refused")
        return data

    async def expect_read(self, address: int, want: int, what: str, now: bool = False) -> int:
        data = await self.get(address, now=now)
        self.check(data == want, f"{what}: read {data:#010x}, expected {want:#010x}")
        return data

    async def counters(self) -> list[int]:
        return [await self.get(REG_COUNT_BASE + 4 * index) for index in range(NUM_EVENTS)]

    async def check_refused(self, when: str) -> None:
        """COUNT_17 against every pslverr seen since it was last cleared."""
        await self.cycles(EVENT_SETTLE_CYCLES)
        got = await self.get(counter_address("REFUSED"))
        want = min(self.refused, self.count_mask)
        self.check(got == want, f"{when}: REFUSED counts {got}, {self.refused} refusals seen")
        if self.refused:
            status = await self.get(REG_IRQ_STATUS)
            self.check(status >> EV["REFUSED"] & 1, f"{when}: IRQ_STATUS {status:#x} without REFUSED after refusals")

    async def clear_counter(self, name: str) -> None:
        await self.set(counter_address(name), 0)
        if name == "REFUSED":
            self.refused = 0

    async def clear_all_events(self) -> None:
        await self.cycles(EVENT_SETTLE_CYCLES)
        for index in range(NUM_EVENTS):
            await self.set(REG_COUNT_BASE + 4 * index, 0)
        await self.set(REG_IRQ_STATUS, EVENT_MASK)
        self.refused = 0

    # Stream

    def send(self, beats, at: int | None = None) -> None:
        """Queue beats; at, if given, is the first cycle the first of them may be offered."""
        if at is not None:
            self.offer_at = at
        self.queue.extend(beats)

    async def wait_idle(self, timeout: int = IDLE_TIMEOUT_CYCLES) -> None:
        """Every queued beat taken and the output quiet for a while."""
        start = self.cycle
        while True:
            await self.cycles(16)
            last_in = self.accepted[-1][0] if self.accepted else 0
            quiet = self.cycle - max(self.last_out_valid, last_in)
            if not self.queue and not self.offering and quiet >= IDLE_QUIET_CYCLES:
                return
            if self.cycle - start > timeout:
                self.error(f"not idle after {timeout} cycles: {len(self.queue)} beats queued, output quiet {quiet}")
                return

    def views_out(self, since: int = 0) -> list[list[OutBeat]]:
        return split_views(self.out[since:])

    # Table port

    async def upload(self, table: int, start: int, words) -> None:
        """Write consecutive words through TABLE_DATA, every one accepted."""
        await self.set(REG_TABLE_SEL, table)
        await self.set(REG_TABLE_ADDR, start)
        for word in words:
            error = await self.write(REG_TABLE_DATA, int(word), now=True)
            self.check(not error, f"table {table}: write of {int(word):#x} refused")

    async def readback(self, table: int, start: int, count: int) -> list[int]:
        await self.set(REG_TABLE_SEL, table)
        await self.set(REG_TABLE_ADDR, start)
        values = []
        for _ in range(count):
            data, error = await self.read(REG_TABLE_DATA, now=True)
            self.check(not error, f"table {table}: read refused")
            values.append(data)
        return values


# Reference model fed with what happened at the ports


# Reads whose value depends on the cycle an event lands in; tests check them when quiet
TIMED_READS = {REG_STATUS, REG_IRQ_STATUS} | {REG_COUNT_BASE + 4 * index for index in range(NUM_EVENTS)}


class ModelMirror:
    """Feeds the accepted beats, APB accesses and output trailers to the model in cycle order.

    Within one cycle a beat goes before an access, as the model expects, and a trailer that
    left on m_axis goes before both. Every access is checked against the model where the
    model knows the answer, and every closed view's output beats against its expected beats.
    """

    def __init__(self, bench: PcdBench, check_table_reads: bool = True):
        self.bench = bench
        self.model = pm.PcdModel(bench.max_row_len, bench.max_pixels, bench.count_w)
        self.check_table_reads = check_table_reads
        self.restart()

    def restart(self) -> None:
        """Start over after a reset: the model keeps its table contents, as the block does."""
        bench = self.bench
        self.model.reset()
        self.beats_fed = len(bench.accepted)
        self.accesses_fed = len(bench.accesses)
        self.out_base = len(bench.out)
        self.out_fed = len(bench.out)
        self.trailers_seen = 0
        self.views_checked = 0

    def sync(self) -> None:
        bench = self.bench
        events = []
        for cycle, data, user, last in bench.accepted[self.beats_fed :]:
            events.append((cycle, 1, "beat", (data, user, last)))
        for beat in bench.out[self.out_fed :]:
            if beat.last and not beat.user:
                events.append((beat.cycle, 0, "left", None))
        for access in bench.accesses[self.accesses_fed :]:
            events.append((access.cycle, 2, "access", access))
        self.beats_fed = len(bench.accepted)
        self.out_fed = len(bench.out)
        self.accesses_fed = len(bench.accesses)
        events.sort(key=lambda event: (event[0], event[1]))
        model = self.model
        for cycle, _, kind, item in events:
            if kind == "beat":
                model.beat(item[0], bool(item[1]), bool(item[2]), cycle)
            elif kind == "left":
                if self.trailers_seen < len(model.views):
                    model.view_left(self.trailers_seen, cycle)
                else:
                    bench.error(f"cycle {cycle}: a trailer left for a view the model has not opened")
                self.trailers_seen += 1
            else:
                self._access(item)

    def _access(self, access: Access) -> None:
        bench = self.bench
        model = self.model
        window = (access.first_access, access.cycle)
        where = f"cycle {access.cycle}: {'write' if access.write else 'read'} of {access.address & 0xFFC:#05x}"
        if access.write:
            result = model.write(access.address, access.wdata, access.strb, window=window, dut_error=access.error)
        else:
            result = model.read(access.address, window=window, dut_error=access.error)
        if result.error is not None and result.error != access.error:
            bench.error(f"{where}: pslverr {int(access.error)}, the model expects {int(result.error)}")
        if access.write or result.data is None or access.address & 0xFFC in TIMED_READS:
            return
        if access.address & 0xFFC == REG_TABLE_DATA and not self.check_table_reads:
            return
        if (access.rdata ^ result.data) & result.mask:
            bench.error(f"{where}: read {access.rdata:#010x}, the model expects {result.data:#010x}")

    def check_views(self) -> int:
        """Every view closed in the model and complete at the output, beat by beat; returns the count."""
        self.sync()
        bench = self.bench
        outputs = split_views(bench.out[self.out_base :])
        closed = self.model.closed_views()
        checked = 0
        while self.views_checked < len(closed) and self.views_checked < len(outputs):
            number = self.views_checked
            expected = closed[number]
            got = outputs[number]
            if not got[-1].last and number == len(outputs) - 1:
                break
            self.views_checked += 1
            checked += 1
            if len(got) != expected.beat_count:
                bench.error(f"view {number} (VIEW {expected.view}): {len(got)} beats out, expected {expected.beat_count}")
            for position in range(min(len(got), expected.beat_count)):
                beat = got[position]
                want = expected.beat(position)
                if beat.data != want or beat.user != (position == 0) or beat.last != (position == expected.beat_count - 1):
                    bench.error(
                        f"view {number} (VIEW {expected.view}) {expected.position_name(position)}: "
                        f"{beat.data:#034x} user {beat.user} last {beat.last}, expected {want:#034x} "
                        f"({describe_difference(beat, want, position, expected.beat_count)})"
                    )
                    break
        return checked

    def check_all_out(self) -> None:
        """After the stream is idle: every accepted view left, and nothing else."""
        self.check_views()
        outputs = split_views(self.bench.out[self.out_base :])
        closed = self.model.closed_views()
        self.bench.check(
            len(outputs) == len(closed) == self.views_checked,
            f"{len(outputs)} views out, the model closed {len(closed)}, {self.views_checked} checked",
        )

    async def check_counters(self) -> list[int]:
        """Every counter and IRQ_STATUS against the model, read while the block is quiet."""
        bench = self.bench
        await bench.cycles(EVENT_SETTLE_CYCLES)
        self.sync()
        want = self.model.counts()
        want_status = self.model.irq_status
        values = await bench.counters()
        status = await bench.get(REG_IRQ_STATUS)
        enable = await bench.get(REG_IRQ_ENABLE)
        await bench.cycles(2)
        irq = int(bench.dut.irq.value)
        bench.check(irq == int(bool(status & enable)), f"irq {irq} with IRQ_STATUS {status:#x} and IRQ_ENABLE {enable:#x}")
        self.sync()
        for index, name in enumerate(EVENT_NAMES):
            bench.check(values[index] == want[index], f"{name} counts {values[index]}, the model {want[index]}")
        bench.check(status == want_status, f"IRQ_STATUS {status:#x}, the model {want_status:#x}")
        return values


def describe_difference(beat: OutBeat, want: int, position: int, count: int) -> str:
    other = OutBeat(beat.cycle, want, int(position == 0), int(position == count - 1))
    if beat.kind == "pixel":
        got_y = [beat.y(b) for b in range(4)]
        want_y = [other.y(b) for b in range(4)]
        return (
            f"y {got_y} vs {want_y}, C0 {beat.raw_count} vs {other.raw_count}, "
            f"flags {pm.flag_names(beat.flags)} vs {pm.flag_names(other.flags)}"
        )
    if beat.kind == "trailer":
        return (
            f"status {pm.status_names(beat.status)} vs {pm.status_names(other.status)}, PIXELS {beat.pixels} vs "
            f"{other.pixels}, DROPPED {beat.dropped} vs {other.dropped}, VIEW {beat.view} vs {other.view}"
        )
    return (
        f"geometry {beat.row_len}x{beat.num_rows} vs {other.row_len}x{other.num_rows}, "
        f"TABLE_ID {beat.table_id:#x} vs {other.table_id:#x}"
    )


# Table sets


def random_tables(name: str, bench: PcdBench, table_id: int, bad_share: float = 0.05) -> pm.TableSet:
    """A table set with random dead times, some bad pixels, random curves and coefficients."""
    rng = np.random.default_rng(seed_value(name))
    dead_time = rng.integers(0, 4096, bench.max_pixels)
    bad = rng.random(bench.max_pixels) < bad_share
    base, step = pcd_data.random_curves(f"{name}/curves")
    m, k = pcd_data.random_matrices(f"{name}/matrices")
    return pm.make_tables(bench.max_pixels, dead_time, bad, base, step, m, k, table_id=table_id)


def sharing_tables(name: str, bench: PcdBench, table_id: int) -> pm.TableSet:
    """A table set as software would load it: dead times near 2,000, measured curves, charge sharing."""
    dead_time = pcd_data.dead_times(f"{name}/dead", bench.max_pixels)
    bad = pcd_data.bad_map("alone", bench.max_row_len, bench.max_pixels // bench.max_row_len, f"{name}/bad")
    base, step = pcd_data.measured_curves(f"{name}/curves")
    m, k = pcd_data.sharing_matrices()
    return pm.make_tables(bench.max_pixels, dead_time, bad, base, step, m, k, table_id=table_id)


async def upload_set(bench: PcdBench, tables: pm.TableSet, segments: int = pm.SEGMENTS) -> None:
    """Write a whole table set (the first segments of its curves) to the shadow, then TABLE_ID and valid."""
    await bench.upload(TABLE_PIXEL, 0, tables.port_words(TABLE_PIXEL).tolist())
    await bench.upload(TABLE_CURVE, 0, tables.port_words(TABLE_CURVE)[: 8 * segments].tolist())
    await bench.upload(TABLE_COEF, 0, tables.port_words(TABLE_COEF).tolist())
    await bench.set(REG_TABLE_ID, tables.table_id)
    await bench.set(REG_TABLE_VALID, 1)
    bench.log.info(f"tables: uploaded set with TABLE_ID {tables.table_id:#x} ({segments} curve segments)")


def limited_counts(name: str, count: int, high: int = 3000, invalid: int = 0) -> np.ndarray:
    """Ordered counts up to high, with a few saturated and out-of-order pixels when invalid > 0."""
    counts = pcd_data.random_counts(name, count, high=high)
    if invalid:
        rng = np.random.default_rng(seed_value(f"{name}/invalid"))
        positions = rng.choice(count, size=min(2 * invalid, count), replace=False)
        counts = pcd_data.inject(counts, "saturated", positions[:invalid])
        counts = pcd_data.inject(counts, "order", positions[invalid:])
    return counts


async def started(dut, reset_cycles: int = RESET_CYCLES) -> PcdBench:
    bench = PcdBench(dut)
    await bench.start(reset_cycles)
    return bench


def orphan_beats(count: int, trailer: bool = False) -> list[tuple[int, int, int]]:
    beats = [(0x0101_0202_0303_0404 + index, 0, 0) for index in range(count)]
    if trailer:
        beats.append((0xDEAD, 0, 1))
    return beats


async def set_geometry(bench: PcdBench, row_len: int, num_rows: int) -> None:
    """Write ROW_LEN and NUM_ROWS in the order that keeps their product legal."""
    current_rows = await bench.get(REG_NUM_ROWS)
    if row_len * current_rows > bench.max_pixels:
        await bench.set(REG_NUM_ROWS, num_rows)
        await bench.set(REG_ROW_LEN, row_len)
    else:
        await bench.set(REG_ROW_LEN, row_len)
        await bench.set(REG_NUM_ROWS, num_rows)


# Reset values and access types


@cocotb.test()
async def reset_values(dut):
    """Every register after reset from random initial state, irq low, TABLE_DATA reads the shadow."""
    bench = await started(dut)
    for register in PLAIN_REGISTERS:
        data, error = await bench.read(register.offset)
        want = reset_value(bench, register)
        bench.check(not error, f"{register.name}: pslverr on a read")
        bench.check(data == want, f"{register.name} resets to {data:#010x}, expected {want:#010x}")

    # Read TABLE_DATA last: table contents are not reset, so only its unused bits and the address step are known
    data, error = await bench.read(REG_TABLE_DATA)
    bench.check(not error and data >> 13 == 0, f"TABLE_DATA after reset: {data:#x}, pslverr {error}")
    await bench.expect_read(REG_TABLE_ADDR, 1, "TABLE_ADDR after one TABLE_DATA read")
    bench.check(int(dut.irq.value) == 0, "irq high after reset")
    bench.log.info(f"regs: {len(ALL_REGISTERS)} registers read after reset")
    bench.finish()


@cocotb.test()
async def read_write_fields(dut):
    """RW registers keep their fields, reserved bits read 0, low address bits are ignored."""
    bench = await started(dut)
    rng = bench.pyrng
    patterns = [0xFFFFFFFF, 0, 0xA5A5A5A5, 0x5A5A5A5A] + [rng.getrandbits(32) for _ in range(4)]
    expected = {}
    for name in ("CTRL", "RATE_SCALE", "TABLE_ID", "TABLE_ADDR", "TABLE_VALID", "IRQ_ENABLE"):
        register = BY_NAME[name]
        for data in patterns:
            error = await bench.write(register.offset, data)
            bench.check(not error, f"{name}: write of {data:#010x} refused")
            got = await bench.get(register.offset)
            expected[name] = data & register.mask
            bench.check(got == expected[name], f"{name}: wrote {data:#010x}, read {got:#010x}, expected {expected[name]:#010x}")

    # Write TABLE_SEL 0 to 2 with reserved bits set
    for data in (2, 1, 0, 0xFFFFFFF9, 0x7FFFFFFE, 0xFFFFFFFC):
        await bench.set(REG_TABLE_SEL, data)
        await bench.expect_read(REG_TABLE_SEL, data & 3, f"TABLE_SEL after {data:#010x}")
    expected["TABLE_SEL"] = 0

    # Try legal ROW_LEN and NUM_ROWS pairs
    max_rows = bench.max_pixels // 2
    pairs = ((2, max_rows), (bench.max_row_len, bench.max_pixels // bench.max_row_len), (3, 1), (5, bench.max_pixels // 5))
    for row_len, num_rows in pairs:
        await set_geometry(bench, row_len, num_rows)
        await bench.expect_read(REG_ROW_LEN, row_len, "ROW_LEN")
        await bench.expect_read(REG_NUM_ROWS, num_rows, "NUM_ROWS")
    expected["ROW_LEN"], expected["NUM_ROWS"] = 5, bench.max_pixels // 5

    # Check that the others kept their values
    for name, want in expected.items():
        got = await bench.get(BY_NAME[name].offset)
        bench.check(got == want, f"{name}: {got:#010x} after writes to other registers, expected {want:#010x}")

    # Ignore address bits 1:0
    for low in (1, 2, 3):
        await bench.set(REG_IRQ_ENABLE | low, 0x100 | low)
        await bench.expect_read(REG_IRQ_ENABLE, 0x100 | low, f"IRQ_ENABLE written at {REG_IRQ_ENABLE | low:#05x}")
        await bench.expect_read(REG_ID | low, ID_VALUE, f"ID read at {REG_ID | low:#05x}")
    await bench.check_refused("after legal writes")
    bench.log.info(f"regs: {len(patterns)} patterns on six RW registers, geometry pairs and address bits 1:0")
    bench.finish()


@cocotb.test()
async def read_only_registers(dut):
    """Writes to RO registers get no error and change nothing; SWAP reads 0."""
    bench = await started(dut)
    rng = bench.pyrng
    await bench.set(REG_TABLE_ID, 0x1234_5678)
    before = {register.name: await bench.get(register.offset) for register in PLAIN_REGISTERS}
    for register in REGISTERS:
        if register.kind != "RO":
            continue
        for data in (0xFFFFFFFF, 0, rng.getrandbits(32)):
            error = await bench.write(register.offset, data)
            bench.check(not error, f"{register.name}: pslverr on a write of {data:#010x}")
    after = {register.name: await bench.get(register.offset) for register in PLAIN_REGISTERS}
    for name, value in before.items():
        bench.check(after[name] == value, f"{name}: {value:#010x} became {after[name]:#010x} after writes to RO registers")
    await bench.expect_read(REG_SWAP, 0, "SWAP")
    await bench.check_refused("after RO writes")
    bench.finish()


@cocotb.test()
async def undefined_addresses(dut):
    """Every word address outside the map: pslverr, read data 0, a write changes nothing, each counted."""
    bench = await started(dut)
    rng = bench.pyrng
    await bench.set(REG_IRQ_ENABLE, 0x5A5)
    await bench.set(REG_RATE_SCALE, 0x4321)
    await bench.set(REG_TABLE_ID, 0xFEED)
    before = {register.name: await bench.get(register.offset) for register in PLAIN_REGISTERS}
    undefined = [address for address in range(0, 0x1000, 4) if address not in DEFINED]
    for address in undefined:
        data, error = await bench.read(address | rng.randrange(4), now=True)
        bench.check(error and data == 0, f"read of undefined {address:#05x}: {data:#010x}, pslverr {error}")
        error = await bench.write(address | rng.randrange(4), rng.getrandbits(32), now=True)
        bench.check(error, f"write to undefined {address:#05x}: no pslverr")
    after = {register.name: await bench.get(register.offset) for register in PLAIN_REGISTERS}
    for name, value in before.items():
        if name in ("IRQ_STATUS", "COUNT_17"):
            continue
        bench.check(after[name] == value, f"{name}: {value:#010x} became {after[name]:#010x} after undefined writes")
    bench.check(bench.refused == 2 * len(undefined), f"{bench.refused} refusals seen for {2 * len(undefined)} accesses")
    await bench.check_refused("after undefined accesses")
    bench.log.info(f"regs: {len(undefined)} undefined word addresses read and written")
    bench.finish()


@cocotb.test()
async def partial_strobe(dut):
    """A write with pstrb other than 4'hF gets pslverr and is not performed, for every register."""
    bench = await started(dut)
    rng = bench.pyrng

    # Give the W1C, WC, SWAP and table registers something to lose
    bench.send(orphan_beats(3))
    await bench.wait_idle()
    await bench.set(REG_IRQ_ENABLE, 0x0F0)
    await bench.set(REG_TABLE_ID, 0xABCD)
    await bench.set(REG_TABLE_VALID, 1)
    await bench.set(REG_TABLE_ADDR, 5)
    await bench.cycles(EVENT_SETTLE_CYCLES)
    before = {register.name: await bench.get(register.offset) for register in PLAIN_REGISTERS}
    bench.check(before["IRQ_STATUS"] == 1 << EV["ORPHAN"], f"IRQ_STATUS {before['IRQ_STATUS']:#x} after three orphans")
    strobes = [0x0, 0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x7, 0xB, 0xD, 0xE]
    count = 0
    for register in ALL_REGISTERS:
        for strobe in rng.sample(strobes, 3):
            for data in (0xFFFFFFFF, 0):
                error = await bench.write(register.offset, data, strb=strobe)
                bench.check(error, f"{register.name}: write with pstrb {strobe:#x} got no pslverr")
                count += 1
    after = {register.name: await bench.get(register.offset) for register in PLAIN_REGISTERS}
    for name, value in before.items():
        if name in ("IRQ_STATUS", "COUNT_17"):
            continue
        bench.check(after[name] == value, f"{name}: {value:#010x} became {after[name]:#010x} after partial writes")
    bench.check(bench.refused == count, f"{bench.refused} refusals seen for {count} partial writes")
    await bench.check_refused("after partial writes")
    bench.log.info(f"regs: {count} partial writes refused")
    bench.finish()


# Geometry and TABLE_SEL checks


@cocotb.test()
async def geometry_limits(dut):
    """ROW_LEN and NUM_ROWS out of range or with a product past MAX_PIXELS are refused; TABLE_SEL 3 too."""
    bench = await started(dut)
    max_row_len = bench.max_row_len
    max_pixels = bench.max_pixels

    async def refused(address: int, value: int, keep: int, name: str) -> None:
        error = await bench.write(address, value)
        bench.check(error, f"{name} {value:#x} not refused")
        await bench.expect_read(address, keep, f"{name} after a refused write of {value:#x}")

    # Check ROW_LEN alone, with NUM_ROWS 1
    await set_geometry(bench, 4, 1)
    for value in (0, 1, max_row_len + 1, 0x10000 | 4, 0x10000 | max_row_len, 0x8000_0002, 0xFFFFFFFF, 0xFFFF):
        await refused(REG_ROW_LEN, value, 4, "ROW_LEN")
    for value in (2, max_row_len):
        await bench.set(REG_ROW_LEN, value)
        await bench.expect_read(REG_ROW_LEN, value, "ROW_LEN")

    # Check NUM_ROWS and its product with ROW_LEN, upper bits included
    await set_geometry(bench, 2, 1)
    for value in (0, max_pixels // 2 + 1, 0x10000 | 1, 0x8000_0000, 0x8000_0001, 0xFFFFFFFF, 0x10000):
        await refused(REG_NUM_ROWS, value, 1, "NUM_ROWS")
    await bench.set(REG_NUM_ROWS, max_pixels // 2)
    await bench.expect_read(REG_NUM_ROWS, max_pixels // 2, "NUM_ROWS at MAX_PIXELS / 2")

    # Check ROW_LEN against the NUM_ROWS in place
    await refused(REG_ROW_LEN, 3, 2, "ROW_LEN 3 with NUM_ROWS MAX_PIXELS / 2")
    await refused(REG_ROW_LEN, 0x20002, 2, "ROW_LEN with bit 17 set")
    await set_geometry(bench, max_row_len, max_pixels // max_row_len)
    await refused(REG_NUM_ROWS, max_pixels // max_row_len + 1, max_pixels // max_row_len, "NUM_ROWS one past the product")

    # Refuse products that wrap 32 bits
    await set_geometry(bench, 2, 1)
    await refused(REG_NUM_ROWS, 0x8000_0000, 1, "NUM_ROWS 2^31 with ROW_LEN 2")
    await set_geometry(bench, 4, 1)
    await refused(REG_NUM_ROWS, 0x4000_0000, 1, "NUM_ROWS 2^30 with ROW_LEN 4")
    await bench.set(REG_NUM_ROWS, max_pixels // 4)
    await refused(REG_ROW_LEN, 0x4000_0004, 4, "ROW_LEN 2^30 + 4")

    # Refuse TABLE_SEL 3, with and without reserved bits
    await bench.set(REG_TABLE_SEL, 2)
    for value in (3, 0xFFFFFFFF, 0x7):
        await refused(REG_TABLE_SEL, value, 2, "TABLE_SEL")

    # Send a view with the kept values
    await bench.set(REG_CTRL, 1)
    await set_geometry(bench, 3, 2)
    await refused(REG_ROW_LEN, max_row_len + 1, 3, "ROW_LEN")
    await refused(REG_NUM_ROWS, 0, 2, "NUM_ROWS")
    start = len(bench.out)
    bench.send(view_beats(7, ordered_counts(bench.rng, 6)))
    await bench.wait_idle()
    views = bench.views_out(start)
    bench.check(len(views) == 1 and len(views[0]) == 8, f"{[len(view) for view in views]} beats out for one view of 6 pixels")
    if views:
        header = views[0][0]
        bench.check((header.row_len, header.num_rows) == (3, 2), f"header geometry {header.row_len} x {header.num_rows}, expected 3 x 2")
        trailer = views[0][-1]
        bench.check(trailer.last and trailer.status == VIEW_NO_CAL, f"trailer status {trailer.status:#x}, expected NO_CAL only")
    await bench.check_refused("after geometry refusals")
    bench.finish()


# Status


@cocotb.test()
async def status_bits(dut):
    """IDLE, VIEW_OPEN, the valid bits, SWAP_PENDING and ACTIVE_SET through views and a swap."""
    bench = await started(dut)

    async def status_is(want: int, when: str) -> None:
        await bench.expect_read(REG_STATUS, want, f"STATUS {when}")

    await status_is(STATUS_IDLE, "after reset")
    await bench.set(REG_CTRL, 1)
    await set_geometry(bench, 4, 2)

    # Leave a view open, then close it with the output held
    beats = view_beats(1, ordered_counts(bench.rng, 8))
    bench.send(beats[:5])
    await bench.cycles(100)
    await status_is(STATUS_VIEW_OPEN, "with a view open")
    bench.hold_output = True
    bench.send(beats[5:])
    await bench.cycles(150)
    await status_is(0, "with a closed view waiting for the output")
    bench.hold_output = False
    await bench.wait_idle()
    await status_is(STATUS_IDLE, "after the view left")

    # Mark the shadow valid and swap it in
    await bench.set(REG_TABLE_VALID, 1)
    await status_is(STATUS_IDLE | STATUS_SHADOW_VALID, "with the shadow valid")
    await bench.set(REG_SWAP, 1)
    await status_is(STATUS_IDLE | STATUS_SHADOW_VALID | STATUS_SWAP_PENDING, "with a swap pending")
    bench.send(view_beats(2, ordered_counts(bench.rng, 8)))
    await bench.wait_idle()
    await status_is(STATUS_IDLE | STATUS_ACTIVE_VALID | STATUS_ACTIVE_SET, "after the swap to set 1")

    # Mark set 0 valid and swap it back in
    await bench.set(REG_TABLE_VALID, 1)
    await status_is(STATUS_IDLE | STATUS_ACTIVE_VALID | STATUS_SHADOW_VALID | STATUS_ACTIVE_SET, "with both sets valid")
    await bench.set(REG_SWAP, 1)
    bench.send(view_beats(3, ordered_counts(bench.rng, 8)))
    await bench.wait_idle()
    await status_is(STATUS_IDLE | STATUS_ACTIVE_VALID | STATUS_SHADOW_VALID, "after the swap back to set 0")

    # Open a dropped view
    await bench.set(REG_CTRL, 0)
    beats = view_beats(4, ordered_counts(bench.rng, 3))
    bench.send(beats[:3])
    await bench.cycles(60)
    got = await bench.get(REG_STATUS)
    bench.check(got & STATUS_VIEW_OPEN and not got & STATUS_IDLE, f"STATUS {got:#x} with a dropped view open")
    bench.send(beats[3:])
    await bench.wait_idle()
    await status_is(STATUS_IDLE | STATUS_ACTIVE_VALID | STATUS_SHADOW_VALID, "after the dropped view")
    bench.finish()


# Interrupts


async def refuse_once(bench: PcdBench) -> None:
    error = await bench.write(0x00C, 0)
    bench.check(error, "write to 0x00C not refused")


async def irq_follows(bench: PcdBench, address: int, data: int, before: int, after: int, what: str) -> None:
    """A write completing in cycle c: irq keeps its value in cycles c and c + 1 and takes the new one in c + 2."""
    await bench.set(address, data)
    done = bench.accesses[-1].cycle
    await bench.mid_cycle(done + 5)
    trace = [bench.irq_at(done + offset) for offset in range(5)]
    want = [before, before, after, after, after]
    bench.check(trace == want, f"{what}: irq {trace} in cycles c to c + 4 of the write, expected {want}")


@cocotb.test()
async def irq_status_and_enable(dut):
    """Status bits set by events and cleared by W1C, and irq one cycle behind status and enable."""
    bench = await started(dut)
    refused = EV["REFUSED"]
    orphan = EV["ORPHAN"]

    # Raise events with every enable clear
    await refuse_once(bench)
    bench.send(orphan_beats(1))
    await bench.wait_idle()
    await bench.cycles(EVENT_SETTLE_CYCLES)
    want = 1 << refused | 1 << orphan
    await bench.expect_read(REG_IRQ_STATUS, want, "IRQ_STATUS after a refusal and an orphan")
    bench.check(int(dut.irq.value) == 0, "irq high with every enable clear")

    # Follow the enable bits
    await irq_follows(bench, REG_IRQ_ENABLE, 1 << EV["VIEW_IN"], 0, 0, "enable of a clear bit")
    await irq_follows(bench, REG_IRQ_ENABLE, 1 << orphan, 0, 1, "enable of ORPHAN")
    await irq_follows(bench, REG_IRQ_ENABLE, EVENT_MASK & ~want, 1, 0, "enable of every other bit")
    await irq_follows(bench, REG_IRQ_ENABLE, 0xFFFFFFFF, 0, 1, "enable of every bit")
    await bench.expect_read(REG_IRQ_ENABLE, EVENT_MASK, "IRQ_ENABLE after writing all ones")

    # Clear status bits one at a time
    await irq_follows(bench, REG_IRQ_STATUS, 0, 1, 1, "W1C of nothing")
    await bench.expect_read(REG_IRQ_STATUS, want, "IRQ_STATUS after writing 0")
    await irq_follows(bench, REG_IRQ_STATUS, 1 << orphan | ~EVENT_MASK & 0xFFFFFFFF, 1, 1, "W1C of ORPHAN")
    await bench.expect_read(REG_IRQ_STATUS, 1 << refused, "IRQ_STATUS after clearing ORPHAN")
    await irq_follows(bench, REG_IRQ_STATUS, 1 << refused, 1, 0, "W1C of REFUSED")
    await bench.expect_read(REG_IRQ_STATUS, 0, "IRQ_STATUS after clearing REFUSED")

    # Raise ORPHAN again and disable it
    bench.send(orphan_beats(2))
    await bench.wait_idle()
    bench.check(int(dut.irq.value) == 1, "irq low after an enabled ORPHAN event")
    await irq_follows(bench, REG_IRQ_ENABLE, 1 << refused, 1, 0, "disable of ORPHAN")
    await bench.expect_read(counter_address("ORPHAN"), 3, "ORPHAN counter")
    await bench.expect_read(REG_IRQ_STATUS, 1 << orphan, "IRQ_STATUS after two more orphans")
    bench.finish()


async def orphan_latency(bench: PcdBench) -> int:
    """Cycles from an orphan beat's handshake to irq high, with ORPHAN the only enabled bit."""
    await bench.set(REG_IRQ_ENABLE, 1 << EV["ORPHAN"])
    await bench.set(REG_IRQ_STATUS, EVENT_MASK)
    await bench.cycles(8)
    bench.send(orphan_beats(1))
    await bench.wait_idle()
    taken = bench.accepted[-1][0]
    for cycle in range(taken, taken + IRQ_SEARCH_CYCLES):
        if bench.irq_at(cycle):
            return cycle - taken
    raise AssertionError("irq never rose after an enabled ORPHAN event")


@cocotb.test()
async def clear_meets_event(dut):
    """A W1C write in the cycle of the event keeps the bit, and a counter written then reads 1.

    irq rises in the cycle after the one in which the status bit is set, so the orphan's
    latency to irq places the event's cycle; the writes are then moved around it.
    """
    bench = await started(dut)
    orphan = EV["ORPHAN"]
    latency = await orphan_latency(bench)
    bench.log.info(f"regs: irq rises {latency} cycles after an orphan handshake")

    # Place both on one edge at offset 0: the status bit is set at edge taken + latency - 1,
    # and a write completing in cycle c acts at edge c + 1
    async def trial(address: int, data: int, offset: int) -> None:
        await bench.set(REG_IRQ_STATUS, 1 << orphan)
        await bench.cycles(8)
        await FallingEdge(dut.clk)
        done = bench.cycle + max(8, latency + 6)
        setup = done - 2
        taken = done + 2 - latency + offset
        bench.send(orphan_beats(1), at=taken)
        await bench.mid_cycle(setup - 1)
        await bench.write(address, data)
        await bench.wait_idle()
        bench.check(bench.accesses[-1].cycle == done, f"write completed in cycle {bench.accesses[-1].cycle}, planned {done}")
        bench.check(bench.accepted[-1][0] == taken, f"orphan taken in cycle {bench.accepted[-1][0]}, planned {taken}")

    for offset in (-2, -1, 0, 1, 2):
        await trial(REG_IRQ_STATUS, 1 << orphan, offset)
        await bench.cycles(EVENT_SETTLE_CYCLES)
        got = await bench.get(REG_IRQ_STATUS) >> orphan & 1
        want = int(offset >= 0)
        bench.check(got == want, f"ORPHAN {offset:+d} cycles from the clearing edge: status bit {got}, expected {want}")
        bench.log.info(f"regs: W1C with the event at offset {offset:+d}: bit {got}")
    for offset in (-2, -1, 0, 1, 2):
        await trial(counter_address("ORPHAN"), 0xFFFFFFFF, offset)
        await bench.cycles(EVENT_SETTLE_CYCLES)
        got = await bench.get(counter_address("ORPHAN"))
        want = int(offset >= 0)
        bench.check(got == want, f"ORPHAN {offset:+d} cycles from the counter write: count {got}, expected {want}")
        bench.log.info(f"regs: counter write with the event at offset {offset:+d}: count {got}")
    bench.finish()


# Counters


@cocotb.test()
async def every_event_counted(dut):
    """A directed run that raises every event, each counter against the stimulus and the output."""
    bench = await started(dut)
    rng = bench.rng
    expected = dict.fromkeys(EVENT_NAMES, 0)
    await bench.set(REG_IRQ_ENABLE, EVENT_MASK)

    # Send orphans and a dropped view
    start = len(bench.out)
    bench.send(orphan_beats(3, trailer=True))
    expected["ORPHAN"] += 4
    bench.send(view_beats(1, ordered_counts(rng, 2)))
    expected["VIEW_DROPPED"] += 1
    await bench.wait_idle()

    # Send views of 4 x 2 pixels with identity tables
    await bench.set(REG_CTRL, 1)
    await set_geometry(bench, 4, 2)
    counts = ordered_counts(rng, 8)
    counts[2] = (65535, 10, 5, 1)
    counts[5] = (100, 200, 50, 0)
    bench.send(view_beats(10, counts))
    bench.send(view_beats(12, ordered_counts(rng, 10)))
    bench.send(view_beats(13, ordered_counts(rng, 3), trailer="bad"))
    bench.send(view_beats(14, ordered_counts(rng, 2), trailer=None))
    saturated_row = ordered_counts(rng, 8)
    saturated_row[4:8, 0] = 65535
    bench.send(view_beats(13, saturated_row))
    expected.update(VIEW_IN=5, VIEW_OUT=5, PIXEL_IN=8 + 8 + 3 + 2 + 8, SATURATED=5, ORDER=1, UNRECOVERED=4)
    expected.update(GAP=1, LONG=1, CRC_ERROR=1, SHORT=2, UNTERMINATED=1)
    await bench.wait_idle()
    views = bench.views_out(start)
    statuses = [view[-1].status if view[-1].last else None for view in views]
    want_statuses = [
        VIEW_NO_CAL,
        VIEW_NO_CAL | VIEW_GAP | VIEW_LONG,
        VIEW_NO_CAL | VIEW_CRC_ERROR | VIEW_SHORT,
        VIEW_NO_CAL | VIEW_SHORT | VIEW_UNTERMINATED,
        VIEW_NO_CAL,
    ]
    bench.check(statuses == want_statuses, f"trailer status {statuses}, expected {want_statuses}")
    pixels = [view[-1].pixels for view in views]
    dropped = [view[-1].dropped for view in views]
    bench.check(pixels == [8, 8, 3, 2, 8], f"trailer PIXELS {pixels}")
    bench.check(dropped == [0, 2, 0, 0, 0], f"trailer DROPPED {dropped}")

    # Swap in tables that raise BAD, RANGE and CLIPPED
    await upload_event_tables(bench)
    await bench.set(REG_TABLE_VALID, 1)
    await bench.set(REG_SWAP, 1)
    await bench.set(REG_RATE_SCALE, 0xFFFF)
    event_counts = np.full((8, 4), 60000, dtype=np.int64)
    event_counts[1] = (1000, 900, 800, 700)
    event_counts[6] = (5000, 4000, 3000, 2000)
    bench.send(view_beats(14, event_counts))
    expected.update(VIEW_IN=6, VIEW_OUT=6, PIXEL_IN=expected["PIXEL_IN"] + 8, SWAP=1)
    await bench.wait_idle()
    table_view = bench.views_out(start)[-1]
    pixels = [beat for beat in table_view if beat.kind == "pixel"]
    flags = [beat.flags for beat in pixels]
    bench.check(len(pixels) == 8, f"{len(pixels)} pixels out of the table view")
    if len(pixels) == 8:
        bench.check(
            flags[0] & FLAG["BAD"] and flags[6] & FLAG["RANGE"],
            f"table view flags {[hex(flag) for flag in flags]}: no BAD on pixel 0 or RANGE on pixel 6",
        )
        bench.check(
            all(flag & FLAG["CLIPPED"] for flag in flags[2:6]),
            f"table view flags {[hex(flag) for flag in flags]}: pixels 2 to 5 not clipped",
        )
        bench.check(table_view[-1].status == 0, f"table view status {table_view[-1].status:#x}, expected 0")

    # Refuse an undefined address and a swap to the invalid set 0
    await refuse_once(bench)
    await bench.write(REG_SWAP, 1)
    expected["REFUSED"] = bench.refused
    bench.check(bench.refused == 2, f"{bench.refused} refusals, expected 2 (0x00C, SWAP to an invalid shadow)")

    # Count pixel events from the flags that left
    flagged = dict.fromkeys(PIXEL_EVENT_FLAGS, 0)
    for beat in bench.out:
        if beat.kind == "pixel":
            for event, flag in PIXEL_EVENT_FLAGS.items():
                flagged[event] += bool(beat.flags & FLAG[flag])
    bench.log.info(f"regs: pixel flags out {flagged}")
    for event in ("BAD", "RANGE", "CLIPPED"):
        expected[event] = flagged[event]
    for event in ("SATURATED", "ORDER", "UNRECOVERED"):
        bench.check(flagged[event] == expected[event], f"{flagged[event]} pixels flagged {event}, expected {expected[event]}")

    # Check every counter and status bit
    await bench.cycles(EVENT_SETTLE_CYCLES)
    values = await bench.counters()
    for index, name in enumerate(EVENT_NAMES):
        bench.check(values[index] == expected[name], f"{name} counts {values[index]}, expected {expected[name]}")
    await bench.expect_read(REG_IRQ_STATUS, EVENT_MASK, "IRQ_STATUS after every event")
    bench.check(int(dut.irq.value) == 1, "irq low with every bit set and enabled")

    # Clear each counter with any data
    for index in range(NUM_EVENTS):
        data = (0, 0xFFFFFFFF, bench.pyrng.getrandbits(32))[index % 3]
        await bench.set(REG_COUNT_BASE + 4 * index, data)
        await bench.expect_read(REG_COUNT_BASE + 4 * index, 0, f"{EVENT_NAMES[index]} after a write of {data:#x}")
    await bench.expect_read(REG_IRQ_STATUS, EVENT_MASK, "IRQ_STATUS after counter writes")
    bench.finish()


async def upload_event_tables(bench: PcdBench) -> None:
    """Shadow tables for the event run: pixel 0 bad, pixel 6 with a long dead time, k = 1, M = -2, K = 2."""
    pixel_words = [0] * 8
    pixel_words[0] = 1 << 12
    pixel_words[6] = 4095
    await bench.upload(TABLE_PIXEL, 0, pixel_words)

    # Load segment 0 only, since pixels with dead time 0 read no other and pixel 6 is out of range
    await bench.upload(TABLE_CURVE, 0, [0x10000, 0] * 4)
    coefficients = [0x8000] * 16 + [0x7FFF] * 16
    await bench.upload(TABLE_COEF, 0, coefficients)


@cocotb.test()
async def counter_saturation(dut):
    """Narrow counters stop at all ones, and a write clears a saturated counter."""
    bench = await started(dut)
    limit = bench.count_mask
    events = limit + 45
    assert events < 1 << 16, "the run is too long for this COUNT_W"

    # Send orphans, refusals and views of one pixel
    bench.send(orphan_beats(events))
    for number in range(events):
        await bench.write(0x00C, 0, now=number > 0)
    await bench.set(REG_CTRL, 1)
    for number in range(events):
        bench.send(view_beats(number, ordered_counts(bench.rng, 1)))
    await bench.wait_idle()
    await bench.cycles(EVENT_SETTLE_CYCLES)
    values = await bench.counters()
    for name in ("ORPHAN", "REFUSED", "VIEW_IN", "VIEW_OUT", "SHORT", "PIXEL_IN"):
        bench.check(values[EV[name]] == limit, f"{name} reads {values[EV[name]]} after {events} events, expected {limit}")
    for name in ("VIEW_DROPPED", "CRC_ERROR", "GAP", "LONG", "UNTERMINATED", "SWAP"):
        bench.check(values[EV[name]] == 0, f"{name} reads {values[EV[name]]}, expected 0")

    # Clear a saturated counter and count again
    await bench.set(counter_address("ORPHAN"), 0x12345678)
    bench.send(orphan_beats(5))
    await bench.wait_idle()
    await bench.cycles(EVENT_SETTLE_CYCLES)
    await bench.expect_read(counter_address("ORPHAN"), 5, "ORPHAN after a clear and 5 orphans")
    await bench.expect_read(counter_address("VIEW_IN"), limit, "VIEW_IN still saturated")
    bench.finish()


# Access timing


@cocotb.test()
async def back_to_back_accesses(dut):
    """Accesses with no idle cycle between them, normal and table group, each with the right answer."""
    bench = await started(dut)
    rng = bench.pyrng
    first = len(bench.accesses)
    await bench.set(REG_ROW_LEN, 4)
    await bench.set(REG_RATE_SCALE, 0x1357, now=True)
    await bench.expect_read(REG_ROW_LEN, 4, "ROW_LEN back to back", now=True)
    data, error = await bench.read(0x0F0, now=True)
    bench.check(error and data == 0, f"undefined read back to back: {data:#x}/{error}")
    await bench.set(REG_TABLE_SEL, TABLE_COEF, now=True)
    await bench.set(REG_TABLE_ADDR, 3, now=True)
    words = [rng.getrandbits(16) for _ in range(6)]
    for word in words:
        error = await bench.write(REG_TABLE_DATA, word, now=True)
        bench.check(not error, "coefficient write refused")
    data = await bench.get(REG_TABLE_ADDR, now=True)
    bench.check(data == 9, f"TABLE_ADDR {data} after six writes from 3")
    await bench.set(REG_TABLE_ADDR, 3, now=True)
    for index, word in enumerate(words):
        got = await bench.get(REG_TABLE_DATA, now=True)
        bench.check(got == word, f"coefficient {3 + index}: {got:#x}, expected {word:#x}")
    await bench.set(REG_TABLE_ID, 0x77, now=True)
    await bench.expect_read(REG_TABLE_ID, 0x77, "TABLE_ID back to back", now=True)
    await bench.expect_read(REG_RATE_SCALE, 0x1357, "RATE_SCALE back to back", now=True)

    # Check that each setup phase follows the previous completion at once
    accesses = bench.accesses[first:]
    for before, after in zip(accesses, accesses[1:]):
        bench.check(
            after.first_access == before.cycle + 2,
            f"access at cycle {after.first_access} after completion {before.cycle}: not back to back",
        )
    waits = sorted({access.cycle - access.first_access for access in accesses if access.address & 0xFFC in TABLE_GROUP})
    bench.log.info(f"regs: {len(accesses)} back-to-back accesses, table group wait states {waits}")
    await bench.check_refused("after back-to-back accesses")
    bench.finish()


@cocotb.test()
async def pready_timing(dut):
    """pready low in the first access cycle of every access, and each group completes in its cycle."""
    bench = await started(dut)
    first = len(bench.accesses)
    for register in ALL_REGISTERS:
        if register.name != "TABLE_DATA":
            await bench.read(register.offset)
    await bench.read(0x00C)
    await bench.read(0x800)
    await bench.write(REG_TABLE_DATA, 1, strb=0x3)
    await bench.write(REG_SWAP, 1)
    await bench.write(REG_TABLE_SEL, 3)
    await bench.set(REG_TABLE_ADDR, 0xFFFF)
    await bench.write(REG_TABLE_DATA, 1)
    await bench.read(REG_TABLE_DATA)
    for access in bench.accesses[first:]:
        waits = access.cycle - access.first_access
        if access.address & 0xFFC in TABLE_GROUP:
            bench.check(waits <= 7, f"{access.address:#05x}: completed in access cycle {waits + 1}, after the eighth")
        else:
            bench.check(waits == 1, f"{access.address:#05x}: completed in access cycle {waits + 1}, expected the second")
    bench.finish()


# Register writes that meet a header


async def header_meeting(bench: PcdBench, address: int, value: int, offset: int, beats) -> tuple[int, int]:
    """A register write completing in cycle c and a view whose header is taken in cycle c + offset."""
    await bench.wait_idle()
    await FallingEdge(bench.dut.clk)
    setup = bench.cycle + 4
    done = setup + 2
    bench.send(beats, at=done + offset)
    await bench.mid_cycle(setup - 1)
    error = await bench.write(address, value)
    bench.check(not error, f"meeting write of {value:#x} to {address:#05x} refused")
    await bench.wait_idle()
    header = [cycle for cycle, _, user, _ in bench.accepted if user][-1]
    written = bench.accesses[-1].cycle
    bench.check(written == done, f"write completed in cycle {written}, planned {done}")
    bench.check(header == done + offset, f"header taken in cycle {header}, planned {done + offset}")
    return written, header


@cocotb.test()
async def registers_meet_header(dut):
    """CTRL, ROW_LEN, NUM_ROWS and RATE_SCALE written in the cycle of a header's handshake: the header keeps the old value."""
    bench = await started(dut)
    rng = bench.rng
    await set_geometry(bench, 4, 2)

    # Read ROW_LEN and NUM_ROWS from the header beat
    for name, address, old, new in (("ROW_LEN", REG_ROW_LEN, 4, 2), ("NUM_ROWS", REG_NUM_ROWS, 2, 1)):
        await bench.set(REG_CTRL, 1)
        for offset in (-1, 0, 1):
            await set_geometry(bench, 4, 2)
            start = len(bench.out)
            await header_meeting(bench, address, new, offset, view_beats(offset & 0xFF, ordered_counts(rng, 8)))
            views = bench.views_out(start)
            got = (views[0][0].row_len, views[0][0].num_rows) if views else None
            want_value = new if offset > 0 else old
            want = (want_value, 2) if name == "ROW_LEN" else (4, want_value)
            bench.check(got == want, f"{name} written {offset:+d} cycles from the header: header geometry {got}, expected {want}")
            bench.log.info(f"regs: {name} meeting at offset {offset:+d}: header geometry {got}")

    # Count the beats of views around a CTRL write, since a dropped view leaves nothing
    await set_geometry(bench, 4, 2)
    for offset in (-1, 0, 1):
        for old, new in ((0, 1), (1, 0)):
            await bench.set(REG_CTRL, old)
            start = len(bench.out)
            await header_meeting(bench, REG_CTRL, new, offset, view_beats(0x40 + offset, ordered_counts(rng, 8)))
            taken = new if offset > 0 else old
            got = len(bench.out) - start
            want = 10 if taken else 0
            bench.check(got == want, f"ENABLE {old}->{new} written {offset:+d} cycles from the header: {got} beats out, expected {want}")
    bench.log.info("regs: CTRL meetings done")

    # Use a long dead time for RATE_SCALE, so only the new scale puts pixels out of range
    await bench.set(REG_CTRL, 1)
    await bench.upload(TABLE_PIXEL, 0, [4095] * 8)
    await bench.upload(TABLE_CURVE, 0, [0x10000, 0] * 4)
    await bench.upload(TABLE_COEF, 0, [0x4000 if index % 5 == 0 and index < 16 else 0 for index in range(32)])
    await bench.set(REG_TABLE_VALID, 1)
    await bench.set(REG_SWAP, 1)
    counts = np.tile(np.array([5000, 4000, 3000, 2000], dtype=np.int64), (8, 1))
    for offset in (-1, 0, 1):
        await bench.set(REG_RATE_SCALE, 0)
        start = len(bench.out)
        await header_meeting(bench, REG_RATE_SCALE, 0xFFFF, offset, view_beats(0x80 + offset, counts))
        pixels = [beat for beat in bench.out[start:] if beat.kind == "pixel"]
        ranged = [bool(beat.flags & FLAG["RANGE"]) for beat in pixels]
        want = offset > 0
        bench.check(
            len(pixels) == 8 and all(flag == want for flag in ranged),
            f"RATE_SCALE written {offset:+d} cycles from the header: RANGE flags {ranged}, expected all {want}",
        )
    bench.finish()


# pytest entry points


def _run(config: SimConfig, case: str, seed: str) -> None:
    run_test(config, MODULE, case, seed=seed)


def test_reset_values():
    _run(PCD_SMALL, "reset_values", "pcd_regs_reset")


def test_reset_values_default_size():
    _run(PCD_DEFAULT, "reset_values", "pcd_regs_reset_default")


def test_read_write_fields():
    _run(PCD_SMALL, "read_write_fields", "pcd_regs_rw")


def test_read_only_registers():
    _run(PCD_SMALL, "read_only_registers", "pcd_regs_ro")


def test_undefined_addresses():
    _run(PCD_SMALL, "undefined_addresses", "pcd_regs_undefined")


def test_partial_strobe():
    _run(PCD_SMALL, "partial_strobe", "pcd_regs_pstrb")


def test_geometry_limits():
    _run(PCD_SMALL, "geometry_limits", "pcd_regs_geometry")


def test_geometry_limits_default_size():
    _run(PCD_DEFAULT, "geometry_limits", "pcd_regs_geometry_default")


def test_status_bits():
    _run(PCD_SMALL, "status_bits", "pcd_regs_status")


def test_irq_status_and_enable():
    _run(PCD_SMALL, "irq_status_and_enable", "pcd_regs_irq")


def test_clear_meets_event():
    _run(PCD_SMALL, "clear_meets_event", "pcd_regs_clear_meeting")


def test_every_event_counted():
    _run(PCD_SMALL, "every_event_counted", "pcd_regs_events")


def test_counter_saturation():
    _run(PCD_SMALL, "counter_saturation", "pcd_regs_saturation")


def test_back_to_back_accesses():
    _run(PCD_SMALL, "back_to_back_accesses", "pcd_regs_back_to_back")


def test_pready_timing():
    _run(PCD_SMALL, "pready_timing", "pcd_regs_pready")


def test_registers_meet_header():
    _run(PCD_SMALL, "registers_meet_header", "pcd_regs_header_meeting")
