"""Photon-counting input framing unit tests."""

from __future__ import annotations

import collections
import zlib
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from tb.runner import SimConfig, run_test
from tb.unit_bench import rng, start_bench

MODULE = Path(__file__).stem

MAX_ROW_LEN = 16
MAX_PIXELS = 256

INGEST = SimConfig(
    name="unit_pcd_ingest",
    top="vhc_pcd_ingest",
    rtl_files=("vhc_pcd_pkg.sv", "vhc_crc32.sv", "vhc_pcd_ingest.sv"),
    checkers=("vhc_pcd_ingest_chk.sv", "vhc_pcd_bind_ingest.sv"),
    parameters={"MAX_ROW_LEN": MAX_ROW_LEN, "MAX_PIXELS": MAX_PIXELS},
)

# Interface constants of the specification
STENCIL_FIFO_DEPTH = 64
LATENCY_MAX = 3
COUNT_MAX = 0xFFFF
WORD_MASK = 0xFFFF_FFFF

KIND_HEADER = 0
KIND_PIXEL = 1
KIND_TRAILER = 2

STATUS_CRC_ERROR = 1 << 0
STATUS_GAP = 1 << 1
STATUS_SHORT = 1 << 2
STATUS_LONG = 1 << 3
STATUS_UNTERMINATED = 1 << 4
STATUS_NO_CAL = 1 << 5

EVENTS = (
    "view_in",
    "view_dropped",
    "crc_error",
    "gap",
    "short",
    "long",
    "unterminated",
    "orphan",
    "pixel_in",
)

# Item fields, most significant first
ITEM_FIELDS = (
    ("kind", 2),
    ("set", 1),
    ("no_cal", 1),
    ("row_len", 16),
    ("num_rows", 16),
    ("row", 16),
    ("column", 16),
    ("index", 16),
    ("status", 8),
    ("rate_scale", 16),
    ("saturated", 1),
    ("order", 1),
    ("data", 64),
)

# Fields that every item carries, and those of pixels only
COMMON_FIELDS = ("kind", "set", "no_cal", "row_len", "num_rows", "rate_scale", "data", "status")
PIXEL_FIELDS = ("row", "column", "index", "saturated", "order")


def unpack_item(value: int) -> dict[str, int]:
    fields = {}
    for name, width in reversed(ITEM_FIELDS):
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return fields


def beat_bytes(word: int) -> bytes:
    return word.to_bytes(8, "little")


# Reference framing, written from the Framing and Counter checks sections


@dataclass
class Settings:
    enable: int = 1
    row_len: int = MAX_ROW_LEN
    num_rows: int = MAX_PIXELS // MAX_ROW_LEN
    rate_scale: int = 0
    table_set: int = 0
    table_valid: int = 0


@dataclass
class Expected:
    fields: dict[str, int]
    handshake: int


@dataclass
class FramingModel:
    open: bool = False
    drop: bool = False
    settings: Settings = field(default_factory=Settings)
    view: int = 0
    pixels: int = 0
    dropped: int = 0
    crc: int = 0
    last_good: int | None = None
    items: collections.deque = field(default_factory=collections.deque)
    events: collections.Counter = field(default_factory=collections.Counter)

    def reset(self):
        self.open = False
        self.last_good = None
        self.items.clear()

    def context(self):
        s = self.settings
        return {
            "set": s.table_set,
            "no_cal": 1 - s.table_valid,
            "row_len": s.row_len,
            "num_rows": s.num_rows,
            "rate_scale": s.rate_scale,
        }

    def close(self, cycle, crc_word):
        unterminated = crc_word is None
        if not self.drop:
            limit = self.settings.row_len * self.settings.num_rows
            status = 0
            crc_good = False
            if not unterminated:
                crc_good = crc_word == self.crc
                if not crc_good:
                    status |= STATUS_CRC_ERROR
                elif self.last_good is not None and self.view != (self.last_good + 1) & WORD_MASK:
                    status |= STATUS_GAP
            if self.pixels < limit:
                status |= STATUS_SHORT
            if self.dropped:
                status |= STATUS_LONG
            if unterminated:
                status |= STATUS_UNTERMINATED
            if not self.settings.table_valid:
                status |= STATUS_NO_CAL
            item = self.context() | {
                "kind": KIND_TRAILER,
                "status": status,
                "data": (self.dropped << 32) | self.pixels,
            }
            self.items.append(Expected(item, cycle))
            for bit, name in (
                (STATUS_CRC_ERROR, "crc_error"),
                (STATUS_GAP, "gap"),
                (STATUS_SHORT, "short"),
                (STATUS_LONG, "long"),
                (STATUS_UNTERMINATED, "unterminated"),
            ):
                if status & bit:
                    self.events[name] += 1
            if crc_good:
                self.last_good = self.view
        self.open = False

    def beat(self, cycle, user, last, data, settings):
        if user:
            if self.open:
                self.close(cycle, None)
            self.open = True
            self.drop = not settings.enable
            self.settings = settings
            self.view = data & WORD_MASK
            self.pixels = 0
            self.dropped = 0
            self.crc = zlib.crc32(beat_bytes(data))
            if self.drop:
                self.events["view_dropped"] += 1
            else:
                self.events["view_in"] += 1
                item = self.context() | {"kind": KIND_HEADER, "status": 0, "data": data}
                self.items.append(Expected(item, cycle))
        elif not self.open:
            self.events["orphan"] += 1
        elif last:
            self.close(cycle, data & WORD_MASK)
        else:
            self.crc = zlib.crc32(beat_bytes(data), self.crc)
            limit = self.settings.row_len * self.settings.num_rows
            if self.pixels >= limit:
                self.dropped = min(self.dropped + 1, WORD_MASK)
                return
            counts = [(data >> (16 * b)) & 0xFFFF for b in range(4)]
            if not self.drop:
                item = self.context() | {
                    "kind": KIND_PIXEL,
                    "status": 0,
                    "data": data,
                    "row": self.pixels // self.settings.row_len,
                    "column": self.pixels % self.settings.row_len,
                    "index": self.pixels,
                    "saturated": int(COUNT_MAX in counts),
                    "order": int(any(counts[b] < counts[b + 1] for b in range(3))),
                }
                self.items.append(Expected(item, cycle))
                self.events["pixel_in"] += 1
            self.pixels += 1


# Stimulus


@dataclass
class ViewPlan:
    beats: list
    settings: Settings


def random_geometry(rand):
    row_len = int(rand.integers(2, MAX_ROW_LEN + 1))
    most_rows = MAX_PIXELS // row_len
    if rand.random() < 0.2:
        num_rows = most_rows
    else:
        num_rows = int(rand.integers(1, min(most_rows, 4) + 1))
    return row_len, num_rows


def pixel_word(rand):
    choice = rand.random()
    counts = sorted((int(value) for value in rand.integers(0, 4000, 4)), reverse=True)
    if choice < 0.08:
        counts[int(rand.integers(0, 4))] = COUNT_MAX
    elif choice < 0.16:
        counts = [int(value) for value in rand.integers(0, 1 << 16, 4)]
    elif choice < 0.2:
        counts = [COUNT_MAX] * 4
    return sum(count << (16 * b) for b, count in enumerate(counts))


def make_views(rand, count, view_start=0, orphans=True, errors=True):
    """Views with random geometry, lengths, CRC errors, gaps, drops and orphans."""
    plans = []
    view = view_start
    for _ in range(count):
        row_len, num_rows = random_geometry(rand)
        limit = row_len * num_rows
        settings = Settings(
            enable=int(not errors or rand.random() > 0.1),
            row_len=row_len,
            num_rows=num_rows,
            rate_scale=int(rand.integers(0, 1 << 16)),
        )
        beats = []
        if orphans and errors and rand.random() < 0.1:
            for _ in range(int(rand.integers(1, 3))):
                beats.append((0, int(rand.random() < 0.3), int(rand.integers(0, 1 << 63))))
        if errors and rand.random() < 0.1:
            view += int(rand.integers(2, 5))
        header = (int(rand.integers(0, 1 << 32)) << 32) | (view & WORD_MASK)
        view += 1
        beats.append((1, int(rand.random() < 0.5), header))
        crc = zlib.crc32(beat_bytes(header))

        shape = rand.random() if errors else 1.0
        if shape < 0.15:
            pixels = int(rand.integers(0, limit))
        elif shape < 0.25:
            pixels = limit + int(rand.integers(1, 5))
        else:
            pixels = limit
        for _ in range(pixels):
            word = pixel_word(rand)
            crc = zlib.crc32(beat_bytes(word), crc)
            beats.append((0, 0, word))

        terminated = not errors or rand.random() > 0.1
        if terminated:
            if errors and rand.random() < 0.1:
                crc ^= 1 << int(rand.integers(0, 32))
            beats.append((0, 1, (int(rand.integers(0, 1 << 32)) << 32) | crc))
        plans.append(ViewPlan(beats, settings))
    return plans


# Bench


class StencilModel:
    """Holds items for a pile-up and repair latency, then queues them and pops on a pattern."""

    DELAY = 12

    def __init__(self):
        self.reset()

    def reset(self):
        self.delay = collections.deque([0] * self.DELAY)
        self.queue = 0
        self.in_flight = 0
        self.peak = 0

    def cycle(self, item_valid, pop_allowed):
        arrived = self.delay.popleft()
        self.delay.append(int(item_valid))
        self.queue += arrived
        self.in_flight += int(item_valid)
        self.peak = max(self.peak, self.in_flight)
        assert self.in_flight <= STENCIL_FIFO_DEPTH, f"{self.in_flight} items exceed the stencil FIFO"
        pop = pop_allowed and self.queue > 0
        if pop:
            self.queue -= 1
            self.in_flight -= 1
        return int(pop)


class IngestBench:
    def __init__(self, dut, salt):
        self.dut = dut
        self.rand = rng(salt)
        self.model = FramingModel()
        self.stencil = StencilModel()
        self.cycle = 0
        self.items = 0
        self.events = collections.Counter()
        self.closing_cycles = set()
        self.offer = None
        self.settings = Settings()

    async def start(self):
        inputs = (
            "s_axis_tvalid",
            "s_axis_tdata",
            "s_axis_tuser",
            "s_axis_tlast",
            "ctrl_ingest_enable",
            "ctrl_ingest_row_len",
            "ctrl_ingest_num_rows",
            "ctrl_ingest_rate_scale",
            "table_ingest_set",
            "table_ingest_set_valid",
            "stencil_ingest_credit",
        )
        self.drive_settings(self.settings)
        await start_bench(self.dut, inputs, ("s_axis_tready", "ingest_pileup_valid"))
        self.drive_settings(self.settings)

    def drive_settings(self, settings):
        dut = self.dut
        dut.ctrl_ingest_enable.value = settings.enable
        dut.ctrl_ingest_row_len.value = settings.row_len
        dut.ctrl_ingest_num_rows.value = settings.num_rows
        dut.ctrl_ingest_rate_scale.value = settings.rate_scale

    def check_item(self):
        dut = self.dut
        if not int(dut.ingest_pileup_valid.value):
            return False
        got = unpack_item(int(dut.ingest_pileup_item.value))
        assert self.model.items, f"cycle {self.cycle}: unexpected item {got}"
        expected = self.model.items.popleft()
        age = self.cycle - expected.handshake
        assert age <= LATENCY_MAX, f"cycle {self.cycle}: item left {age} cycles after its handshake"
        names = COMMON_FIELDS + (PIXEL_FIELDS if expected.fields["kind"] == KIND_PIXEL else ())
        for name in names:
            assert got[name] == expected.fields[name], (
                f"cycle {self.cycle}: item field {name} is {got[name]:#x}, expected "
                f"{expected.fields[name]:#x} (item {got}, expected {expected.fields})"
            )
        self.items += 1
        return True

    async def step(self, beat_source, valid_rate, pop_rate, settings_rate=0.3):
        """One cycle: check outputs, then drive the inputs of the next edge."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        item_valid = self.check_item()
        for name in EVENTS:
            self.events[name] += int(getattr(dut, f"ingest_ctrl_event_{name}").value)
        ready = int(dut.s_axis_tready.value)
        if self.cycle - 1 in self.closing_cycles:
            assert not ready, f"cycle {self.cycle}: s_axis_tready high right after a closing header"
            self.closing_cycles.discard(self.cycle - 1)

        # Offer a beat, holding it until its handshake
        if self.offer is None and self.rand.random() < valid_rate:
            self.offer = beat_source()
        if self.offer is not None:
            user, last, data, plan = self.offer
            if plan is not None and user:
                self.settings = Settings(**vars(plan))
            dut.s_axis_tvalid.value = 1
            dut.s_axis_tuser.value = user
            dut.s_axis_tlast.value = last
            dut.s_axis_tdata.value = data
        else:
            dut.s_axis_tvalid.value = 0
            dut.s_axis_tuser.value = int(self.rand.integers(0, 2))
            dut.s_axis_tlast.value = int(self.rand.integers(0, 2))
            dut.s_axis_tdata.value = int(self.rand.integers(0, 1 << 63))

        # Change settings in random cycles, but hold the plan while its header waits
        if not (self.offer is not None and self.offer[0]) and self.rand.random() < settings_rate:
            row_len, num_rows = random_geometry(self.rand)
            self.settings = Settings(
                enable=int(self.rand.random() < 0.8),
                row_len=row_len,
                num_rows=num_rows,
                rate_scale=int(self.rand.integers(0, 1 << 16)),
            )
        settings = Settings(**vars(self.settings))
        settings.table_set = int(self.rand.integers(0, 2))
        settings.table_valid = int(self.rand.integers(0, 2))
        self.drive_settings(settings)
        dut.table_ingest_set.value = settings.table_set
        dut.table_ingest_set_valid.value = settings.table_valid

        # Return credits from the stencil model
        dut.stencil_ingest_credit.value = self.stencil.cycle(item_valid, self.rand.random() < pop_rate)

        # Take the handshake of this cycle
        await ReadOnly()
        handshake = self.offer is not None and ready
        header_pulse = int(dut.ingest_table_header.value)
        assert header_pulse == int(handshake and self.offer[0]), (
            f"cycle {self.cycle}: ingest_table_header {header_pulse} with handshake {handshake}"
        )
        if handshake:
            user, last, data, _ = self.offer
            if user and self.model.open:
                self.closing_cycles.add(self.cycle)
            self.model.beat(self.cycle, user, last, data, settings)
            self.offer = None
        return handshake

    async def drain(self, cycles=40):
        for _ in range(cycles):
            await self.step(lambda: None, 0.0, 1.0, settings_rate=0.0)
        assert not self.model.items, f"{len(self.model.items)} expected items never left"
        assert int(self.dut.ingest_ctrl_idle.value) == int(not self.model.open), "idle disagrees"

    def check_events(self):
        for name in EVENTS:
            assert self.events[name] == self.model.events[name], (
                f"event {name}: {self.events[name]} pulses, model counts {self.model.events[name]}"
            )


def plan_source(plans):
    """Beat source over a list of view plans; a header carries its view's settings."""
    queue = collections.deque()
    for plan in plans:
        for user, last, data in plan.beats:
            queue.append((user, last, data, plan.settings if user else None))

    def source():
        return queue.popleft() if queue else None

    return source, queue


async def run_plans(bench, plans, valid_rate, pop_rate):
    source, queue = plan_source(plans)
    while queue or bench.offer is not None:
        await bench.step(lambda: source(), valid_rate, pop_rate)
    await bench.drain()


@cocotb.test()
async def framing_random(dut):
    """Random views, errors, orphans, drops and settings, with input gaps and slow pops."""
    bench = IngestBench(dut, "framing_random")
    await bench.start()
    for round_index, (valid_rate, pop_rate) in enumerate(((0.7, 0.9), (1.0, 0.6), (0.5, 1.0), (1.0, 1.0))):
        plans = make_views(bench.rand, 60, view_start=1000 * round_index)
        await run_plans(bench, plans, valid_rate, pop_rate)
        dut._log.info(
            "framing_random: round %d, %d items, %d cycles, events %s",
            round_index,
            bench.items,
            bench.cycle,
            dict(bench.model.events),
        )
    bench.check_events()
    for name in EVENTS:
        assert bench.model.events[name] > 0, f"the run never raised event {name}"


@cocotb.test()
async def full_rate(dut):
    """Back-to-back views at one beat a cycle: ready drops only after a closing header."""
    bench = IngestBench(dut, "full_rate")
    await bench.start()
    plans = make_views(bench.rand, 40, errors=False)
    # Leave some views unterminated so that closing headers come at the full rate too
    for index in range(0, len(plans), 5):
        plans[index].beats.pop()
    source, queue = plan_source(plans)
    handshakes = 0
    steps = 0
    while queue or bench.offer is not None:
        handshakes += await bench.step(lambda: source(), 1.0, 1.0, settings_rate=0.0)
        steps += 1
    closings = len(plans) // 5
    dut._log.info("full_rate: %d beats in %d cycles, %d closing headers", handshakes, steps, closings)
    assert steps - handshakes == closings, (
        f"{steps - handshakes} cycles without a handshake, {closings} closing headers"
    )
    await bench.drain()
    bench.check_events()


@cocotb.test()
async def credit_stall(dut):
    """Long stencil stalls fill credit A exactly, and nothing is lost."""
    bench = IngestBench(dut, "credit_stall")
    await bench.start()
    plans = make_views(bench.rand, 50)
    source, queue = plan_source(plans)
    stalled_ready = 0
    while queue or bench.offer is not None:
        stall = (bench.cycle // 300) % 2 == 1
        await bench.step(lambda: source(), 1.0, 0.0 if stall else 0.8)
        if stall and bench.offer is not None and not int(dut.s_axis_tready.value):
            stalled_ready += 1
    await bench.drain(200)
    bench.check_events()
    dut._log.info("credit_stall: peak %d items held, %d stalled cycles", bench.stencil.peak, stalled_ready)
    assert bench.stencil.peak >= STENCIL_FIFO_DEPTH - 2, f"credits held back: peak {bench.stencil.peak}"
    assert stalled_ready > 100, "the stall never held the input"


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset mid-view empties everything, and a header offered as ready rises is served."""
    bench = IngestBench(dut, "reset_in_traffic")
    await bench.start()
    for round_index in range(4):
        plans = make_views(bench.rand, 12, view_start=500 * round_index)
        source, queue = plan_source(plans)
        stop = int(bench.rand.integers(50, 400))
        for _ in range(stop):
            await bench.step(lambda: source(), 0.9, 0.9)
        dut._log.info(
            "reset_in_traffic: reset in cycle %d with %d items due", bench.cycle, len(bench.model.items)
        )

        # Hold reset with a header offered, and check the outputs stay quiet
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.stencil_ingest_credit.value = 0
        dut.s_axis_tvalid.value = 1
        dut.s_axis_tuser.value = 1
        dut.s_axis_tlast.value = 0
        dut.s_axis_tdata.value = 0x1234_5678_0000_0000 | (round_index + 7)
        for _ in range(3):
            await FallingEdge(dut.clk)
            assert int(dut.s_axis_tready.value) == 0, "s_axis_tready high in reset"
            assert int(dut.ingest_pileup_valid.value) == 0, "item valid in reset"
        dut.rst_n.value = 1
        bench.model.reset()
        bench.stencil.reset()
        bench.closing_cycles.clear()
        bench.offer = (1, 0, 0x1234_5678_0000_0000 | (round_index + 7), Settings(**vars(bench.settings)))
        handshake = await bench.step(lambda: None, 1.0, 1.0)
        assert handshake, "the header offered as ready rose was not taken"
        plans = make_views(bench.rand, 8, view_start=round_index * 500 + 250)
        await run_plans(bench, plans, 0.9, 0.9)


def test_framing_random():
    run_test(INGEST, MODULE, "framing_random", seed="pcd_ingest_framing_random")


def test_full_rate():
    run_test(INGEST, MODULE, "full_rate", seed="pcd_ingest_full_rate")


def test_credit_stall():
    run_test(INGEST, MODULE, "credit_stall", seed="pcd_ingest_credit_stall")


def test_reset_in_traffic():
    run_test(INGEST, MODULE, "reset_in_traffic", seed="pcd_ingest_reset_in_traffic")
