"""Neighbour stencil unit tests."""

import collections
import time
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

from tb.runner import SimConfig, run_test
from tb.unit_bench import rng, start_bench

MODULE = Path(__file__).stem
MAX_ROW_LEN = 16
MAX_PIXELS = 256

STENCIL = SimConfig(
    name="unit_pcd_stencil_r16",
    top="vhc_pcd_stencil",
    rtl_files=(
        "vhc_pcd_pkg.sv",
        "vhc_pcd_stencil_pkg.sv",
        "vhc_ram_sp.sv",
        "vhc_ram_1r1w.sv",
        "vhc_fifo.sv",
        "vhc_pcd_stencil_window.sv",
        "vhc_pcd_stencil_frame_queue.sv",
        "vhc_pcd_stencil.sv",
    ),
    checkers=(
        "vhc_ram_sp_chk.sv",
        "vhc_ram_1r1w_chk.sv",
        "vhc_fifo_chk.sv",
        "vhc_bind_common.sv",
        "vhc_pcd_stencil_chk.sv",
        "vhc_pcd_stencil_cover.sv",
        "vhc_pcd_bind_stencil.sv",
    ),
    parameters={"MAX_ROW_LEN": MAX_ROW_LEN},
)

# Item formats of the specification and the package
THRESHOLDS = 4
CP_W = 29
SUM_W = 31
COUNT_W = 16
FLAGS_W = 16
FLAG_UNRECOVERED = 5
FLAG_SUBSTITUTED = 6
# Flags that repair can set on a pixel it hands over
INPUT_FLAG_BITS = (0, 1, 2, 3, 4, 8)
KIND_HEADER = 0
KIND_PIXEL = 1
KIND_TRAILER = 2
STENCIL_FIFO_DEPTH = 64
OUT_FIFO_DEPTH = 512

# The harness stands in for ingest, pile-up and repair: an item takes credit A when it is sent
# and reaches the stencil this many cycles later
UPSTREAM_LATENCY = 8

# From the push of the pixel below to the output of the pixel above, at the full rate: one cycle
# in the input FIFO and six from the pop to the output
STREAM_LATENCY = 7

# A pop waits behind at most one row of drain and the output pipeline
DRAIN_LIMIT = 4000


class Layout:
    """Bit layout of a packed struct, fields listed most significant first."""

    def __init__(self, fields):
        self.width = sum(width for _, width in fields)
        self.fields = {}
        position = self.width
        for name, width in fields:
            position -= width
            self.fields[name] = (position, width)

    def pack(self, values):
        word = 0
        for name, (position, width) in self.fields.items():
            value = values.get(name, 0)
            assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
            word |= value << position
        return word

    def unpack(self, word):
        return {
            name: (word >> position) & ((1 << width) - 1) for name, (position, width) in self.fields.items()
        }


CONTEXT_FIELDS = [
    ("kind", 2),
    ("set", 1),
    ("no_cal", 1),
    ("row_len", 16),
    ("num_rows", 16),
    ("row", 16),
    ("column", 16),
    ("index", 16),
    ("status", 8),
]
CP_ITEM = Layout(
    CONTEXT_FIELDS + [("flags", FLAGS_W), ("raw_count", COUNT_W), ("cp", THRESHOLDS * CP_W), ("data", 64)]
)
STENCIL_ITEM = Layout(
    CONTEXT_FIELDS
    + [
        ("flags", FLAGS_W),
        ("raw_count", COUNT_W),
        ("cp", THRESHOLDS * CP_W),
        ("sum", THRESHOLDS * SUM_W),
        ("data", 64),
    ]
)
VIEW_NAMES = [name for name, _ in CONTEXT_FIELDS]

# Fields compared per kind: only pixels carry counts and sums, and a pixel's status and data
# are not used past the stencil
FRAME_COMPARED = VIEW_NAMES + ["data"]
PIXEL_COMPARED = [name for name in VIEW_NAMES if name != "status"] + ["flags", "raw_count", "cp", "sum"]


def pack_lanes(values, width):
    return sum(value << (width * lane) for lane, value in enumerate(values))


def unpack_lanes(word, width):
    return [(word >> (width * lane)) & ((1 << width) - 1) for lane in range(THRESHOLDS)]


# Stimulus


@dataclass
class Pixel:
    flags: int
    raw_count: int
    cp: tuple
    data: int


@dataclass
class View:
    row_len: int
    num_rows: int
    pixels: list
    table_set: int
    no_cal: int
    header_data: int
    header_status: int
    trailer_data: int
    trailer_status: int
    gaps: list  # idle cycles before the header, each pixel and the trailer


def random_pixel(generator, unrecovered_rate):
    flags = 0
    for bit in INPUT_FLAG_BITS:
        if generator.random() < 0.15:
            flags |= 1 << bit
    if generator.random() < unrecovered_rate:
        flags |= 1 << FLAG_UNRECOVERED
    # Mix full-scale values in, so that the sum of four needs all 31 bits
    if generator.random() < 0.1:
        cp = tuple([(1 << CP_W) - 1] * THRESHOLDS)
    else:
        cp = tuple(int(value) for value in generator.integers(0, 1 << CP_W, THRESHOLDS))
    return Pixel(
        flags=flags,
        raw_count=int(generator.integers(0, 1 << COUNT_W)),
        cp=cp,
        data=int(generator.integers(0, 1 << 63)),
    )


def make_view(generator, row_len, num_rows, count=None, unrecovered_rate=0.1, gap_mean=0.0):
    """A view of row_len x num_rows, short when count is below the full size."""
    assert 2 <= row_len <= MAX_ROW_LEN and row_len * num_rows <= MAX_PIXELS
    full = row_len * num_rows
    count = full if count is None else count
    assert 0 <= count <= full
    gaps = [0] * (count + 2)
    if gap_mean:
        gaps = (generator.geometric(1.0 / (1.0 + gap_mean), count + 2) - 1).tolist()
    return View(
        row_len=row_len,
        num_rows=num_rows,
        pixels=[random_pixel(generator, unrecovered_rate) for _ in range(count)],
        table_set=int(generator.integers(0, 2)),
        no_cal=int(generator.integers(0, 2)),
        header_data=int(generator.integers(0, 1 << 63)) << 1 | int(generator.integers(0, 2)),
        header_status=int(generator.integers(0, 256)),
        trailer_data=int(generator.integers(0, 1 << 63)),
        trailer_status=int(generator.integers(0, 256)),
        gaps=gaps,
    )


def view_fields(view, kind, row=0, column=0, index=0, status=0):
    return {
        "kind": kind,
        "set": view.table_set,
        "no_cal": view.no_cal,
        "row_len": view.row_len,
        "num_rows": view.num_rows,
        "row": row,
        "column": column,
        "index": index,
        "status": status,
    }


def input_items(view, garbage):
    """The items repair hands over for a view, as (gap, packed item)."""
    items = []
    header = view_fields(view, KIND_HEADER, status=view.header_status)
    header.update(data=view.header_data, flags=int(garbage.integers(0, 1 << FLAGS_W)))
    items.append((view.gaps[0], CP_ITEM.pack(header)))
    for index, pixel in enumerate(view.pixels):
        row, column = divmod(index, view.row_len)
        fields = view_fields(view, KIND_PIXEL, row, column, index)
        fields.update(
            flags=pixel.flags, raw_count=pixel.raw_count, cp=pack_lanes(pixel.cp, CP_W), data=pixel.data
        )
        items.append((view.gaps[1 + index], CP_ITEM.pack(fields)))
    trailer = view_fields(view, KIND_TRAILER, status=view.trailer_status)
    trailer.update(data=view.trailer_data, raw_count=int(garbage.integers(0, 1 << COUNT_W)))
    items.append((view.gaps[-1], CP_ITEM.pack(trailer)))
    return items


# Reference model of the neighbour sum


class Stats:
    """Substitution cases the expected stream contains, so that a weak stimulus fails."""

    CASES = (
        "left_edge",
        "right_edge",
        "top_edge",
        "bottom_edge",
        "short_below",
        "short_right",
        "unrecovered_left",
        "unrecovered_right",
        "unrecovered_above",
        "unrecovered_below",
        "no_substitution",
    )

    def __init__(self):
        self.cases = collections.Counter()
        self.views = 0
        self.short_views = 0
        self.empty_views = 0
        self.short_end_columns = set()

    def missing(self):
        return [case for case in self.CASES if not self.cases[case]]


def expected_items(view, stats):
    """Expected stencil items of a view: the header, each received pixel with its sum, the trailer."""
    row_len, num_rows, pixels = view.row_len, view.num_rows, view.pixels
    received = len(pixels)
    stats.views += 1
    if received < row_len * num_rows:
        stats.short_views += 1
        if received:
            stats.short_end_columns.add((received - 1) % row_len)
        else:
            stats.empty_views += 1

    header = view_fields(view, KIND_HEADER, status=view.header_status)
    header["data"] = view.header_data
    items = [header]

    def neighbour(row, column):
        """The neighbour's C', or the reason it is missing."""
        if column < 0:
            return "left_edge"
        if column >= row_len:
            return "right_edge"
        if row < 0:
            return "top_edge"
        if row >= num_rows:
            return "bottom_edge"
        index = row * row_len + column
        if index >= received:
            return "not_received"
        if pixels[index].flags >> FLAG_UNRECOVERED & 1:
            return "unrecovered"
        return pixels[index].cp

    for index, pixel in enumerate(pixels):
        row, column = divmod(index, row_len)
        sums = [0] * THRESHOLDS
        substituted = False
        positions = {
            "left": (row, column - 1),
            "right": (row, column + 1),
            "above": (row - 1, column),
            "below": (row + 1, column),
        }
        for side, (neighbour_row, neighbour_column) in positions.items():
            value = neighbour(neighbour_row, neighbour_column)
            if isinstance(value, str):
                substituted = True
                if value == "not_received":
                    stats.cases[f"short_{side}"] += 1
                elif value == "unrecovered":
                    stats.cases[f"unrecovered_{side}"] += 1
                else:
                    stats.cases[value] += 1
                value = pixel.cp
            for b in range(THRESHOLDS):
                sums[b] += value[b]
        if not substituted:
            stats.cases["no_substitution"] += 1
        fields = view_fields(view, KIND_PIXEL, row, column, index)
        fields.update(
            flags=pixel.flags | (int(substituted) << FLAG_SUBSTITUTED),
            raw_count=pixel.raw_count,
            cp=pack_lanes(pixel.cp, CP_W),
            sum=pack_lanes(sums, SUM_W),
        )
        items.append(fields)

    trailer = view_fields(view, KIND_TRAILER, status=view.trailer_status)
    trailer["data"] = view.trailer_data
    items.append(trailer)
    return items


# Bench


@dataclass
class Segment:
    """Views driven between resets; a reset cuts the segment after reset_after items are sent."""

    views: list
    reset_after: int | None = None


class CreditPolicy:
    """Probability of an output credit return, per phase of a given number of cycles."""

    def __init__(self, phases):
        self.phases = phases  # list of (cycles, probability)
        self.total = sum(cycles for cycles, _ in phases)

    def probability(self, cycle, downstream):
        del downstream
        if not self.phases:
            return 1.0
        position = cycle % self.total
        for cycles, probability in self.phases:
            if position < cycles:
                return probability
            position -= cycles
        return 1.0


class FillThenTrickle:
    """No credit return until the output FIFO is full, then a slow trickle, so that credit B
    paces every issue and each drain crawls while the next view's first row waits behind it."""

    def __init__(self, trickle):
        self.trickle = trickle
        self.filled = False

    def probability(self, cycle, downstream):
        del cycle
        self.filled = self.filled or downstream == OUT_FIFO_DEPTH
        return self.trickle if self.filled else 0.0


BENCH_INPUTS = ("repair_stencil_valid", "repair_stencil_item", "egress_stencil_credit")
RESET_LOW_OUTPUTS = ("stencil_matrix_valid", "stencil_ingest_credit")
RESET_CYCLES = 3


class Run:
    """What one bench run saw."""

    def __init__(self):
        self.outputs = []  # per segment, list of (cycle, packed item)
        self.pushes = []  # per segment, cycle of each pushed item
        self.source_stalls = 0
        self.max_fifo = 0
        self.max_downstream = 0
        self.credit_exhausted_cycles = 0
        self.cycles = 0


async def drive(dut, segments, policy, salt):
    """Drive the segments at falling edges with credit A and random credit returns."""
    generator = rng(f"{salt}/bench")
    garbage = rng(f"{salt}/garbage")
    valid_in = dut.repair_stencil_valid
    item_in = dut.repair_stencil_item
    credit_in = dut.egress_stencil_credit
    rst_n = dut.rst_n
    falling = FallingEdge(dut.clk)
    started = time.monotonic()

    run = Run()
    cycle = 0
    for segment_index, segment in enumerate(segments):
        items = [item for view in segment.views for item in input_items(view, garbage)]
        outputs = []
        pushes = []
        run.outputs.append(outputs)
        run.pushes.append(pushes)
        upstream = collections.deque([None] * UPSTREAM_LATENCY)
        credit_a = STENCIL_FIFO_DEPTH
        in_upstream = 0
        downstream = 0
        next_item = 0
        wait = items[0][0] if items else 0
        last_valid = False
        idle_after_items = 0
        cut = segment.reset_after
        while True:
            await falling
            cycle += 1

            # Observe the edge before
            if int(dut.stencil_ingest_credit.value):
                credit_a += 1
            if int(dut.stencil_matrix_valid.value):
                outputs.append((cycle, dut.stencil_matrix_item.value.to_unsigned()))
                downstream += 1
            assert credit_a <= STENCIL_FIFO_DEPTH, f"cycle {cycle}: more credit A returned than taken"
            fifo = STENCIL_FIFO_DEPTH - credit_a - in_upstream
            run.max_fifo = max(run.max_fifo, fifo)
            run.max_downstream = max(run.max_downstream, downstream)
            assert downstream <= OUT_FIFO_DEPTH, f"cycle {cycle}: {downstream} items issued past credit B"
            if downstream == OUT_FIFO_DEPTH:
                run.credit_exhausted_cycles += 1

            # Send the next item when its gap has passed and credit A allows
            sent = None
            if cut is not None and next_item >= cut:
                break
            if next_item < len(items):
                if wait > 0:
                    wait -= 1
                elif credit_a > 0:
                    sent = items[next_item][1]
                    credit_a -= 1
                    in_upstream += 1
                    next_item += 1
                    if next_item < len(items):
                        wait = items[next_item][0]
                else:
                    run.source_stalls += 1
            upstream.append(sent)
            arriving = upstream.popleft()

            # Drive the stencil input
            if arriving is not None:
                in_upstream -= 1
                valid_in.value = 1
                item_in.value = arriving
                pushes.append(cycle)
                last_valid = True
            else:
                valid_in.value = 0
                if last_valid:
                    item_in.value = int(garbage.integers(0, 1 << 62)) << 200 | int(garbage.integers(0, 1 << 62))
                last_valid = False

            # Return output credits at random
            give = downstream > 0 and generator.random() < policy.probability(cycle, downstream)
            credit_in.value = int(give)
            if give:
                downstream -= 1

            # Finish once every item was sent and has left
            if next_item == len(items) and in_upstream == 0:
                idle_after_items += 1
                expected_count = len(items)
                if len(outputs) >= expected_count and downstream == 0 and idle_after_items > 20:
                    break
                if idle_after_items > DRAIN_LIMIT and policy.probability(cycle, downstream) > 0:
                    break
            if cycle % 20_000 == 0:
                dut._log.info(
                    "cycle %d: segment %d, %d of %d items sent, %d out, %.1f s",
                    cycle,
                    segment_index,
                    next_item,
                    len(items),
                    len(outputs),
                    time.monotonic() - started,
                )

        # Reset in mid-traffic, then start the next segment from empty
        if cut is not None:
            valid_in.value = 0
            credit_in.value = 0
            rst_n.value = 0
            for _ in range(RESET_CYCLES):
                await falling
                cycle += 1
                assert int(dut.stencil_matrix_valid.value) == 0, f"cycle {cycle}: output valid in reset"
                assert int(dut.stencil_ingest_credit.value) == 0, f"cycle {cycle}: credit A in reset"
            rst_n.value = 1
    valid_in.value = 0
    credit_in.value = 0
    run.cycles = cycle
    dut._log.info("drove %d cycles in %.1f s", cycle, time.monotonic() - started)
    return run


def describe(fields, names):
    return " ".join(f"{name}={fields[name]:#x}" for name in names)


def check_items(expected, seen, prefix_only=False):
    """Compare the fields each kind carries, in order; with prefix_only the output may stop early."""
    failures = []
    if len(seen) > len(expected) or (not prefix_only and len(seen) != len(expected)):
        failures.append(f"{len(seen)} items out, expected {len(expected)}")
    for index, (want, (cycle, word)) in enumerate(zip(expected, seen)):
        got = STENCIL_ITEM.unpack(word)
        names = PIXEL_COMPARED if want["kind"] == KIND_PIXEL else FRAME_COMPARED
        want_full = {name: want.get(name, 0) for name in names}
        if any(got[name] != want_full[name] for name in names):
            wrong = [name for name in names if got[name] != want_full[name]]
            failures.append(
                f"item {index} at cycle {cycle}: fields {wrong} differ\n"
                f"  got      {describe(got, names)}\n  expected {describe(want_full, names)}"
            )
            if len(failures) > 8:
                break
    return failures


def release_positions(views):
    """For each item, the position of the input item that lets it leave."""
    release = []
    base = 0
    for view in views:
        count = len(view.pixels)
        trailer = base + count + 1
        release.append(base)
        for index in range(count):
            below = index + view.row_len
            release.append(base + 1 + below if below < count else trailer)
        release.append(trailer)
        base = trailer + 1
    return release


async def run_views(dut, name, segments, policy, full_rate=False):
    """Run the segments and check every output item against the model."""
    stats = Stats()
    expected = []
    for segment in segments:
        items = []
        for view in segment.views:
            items += expected_items(view, stats)
        expected.append(items)

    await start_bench(dut, BENCH_INPUTS, RESET_LOW_OUTPUTS)
    run = await drive(dut, segments, policy, name)

    failures = []
    for index, (want, seen) in enumerate(zip(expected, run.outputs)):
        cut = segments[index].reset_after is not None
        failures += [f"segment {index}: {text}" for text in check_items(want, seen, prefix_only=cut)]
    assert not failures, "\n".join(failures)

    # Latency from the releasing push, for the segments that ran to the end
    worst = {"stream": 0, "drain": 0, "header": 0}
    best_stream = None
    for segment, pushes, outputs in zip(segments, run.pushes, run.outputs):
        if segment.reset_after is not None:
            continue
        release = release_positions(segment.views)
        kinds = [item["kind"] for view in segment.views for item in expected_items(view, Stats())]
        for position, (cycle, _) in enumerate(outputs):
            latency = cycle - pushes[release[position]]
            assert latency > 0, f"{name}: item {position} left before the item that releases it"
            if kinds[position] == KIND_HEADER:
                worst["header"] = max(worst["header"], latency)
            elif kinds[position] == KIND_PIXEL and kinds[release[position]] == KIND_PIXEL:
                worst["stream"] = max(worst["stream"], latency)
                best_stream = latency if best_stream is None else min(best_stream, latency)
            else:
                worst["drain"] = max(worst["drain"], latency)
    dut._log.info(
        "%s: %d views (%d short, %d empty), %d items, %d cycles; latency from the releasing push: "
        "pixel below %s to %d, drain and trailer up to %d, header up to %d cycles",
        name,
        stats.views,
        stats.short_views,
        stats.empty_views,
        sum(len(items) for items in expected),
        run.cycles,
        best_stream,
        worst["stream"],
        worst["drain"],
        worst["header"],
    )
    dut._log.info(
        "%s: substitutions %s; input FIFO up to %d, credit A stalls %d, credit B exhausted in %d cycles",
        name,
        dict(stats.cases),
        run.max_fifo,
        run.source_stalls,
        run.credit_exhausted_cycles,
    )
    if full_rate:
        # No pop bubble: the FIFO never holds more than the item in its bypass and the one behind
        assert run.source_stalls == 0, f"{name}: the source waited on credit A {run.source_stalls} times"
        assert run.max_fifo <= 2, f"{name}: the input FIFO held {run.max_fifo} items at the full rate"
        assert worst["stream"] == STREAM_LATENCY and best_stream == STREAM_LATENCY, (
            f"{name}: pixel latency {best_stream} to {worst['stream']}, expected {STREAM_LATENCY}"
        )
    return stats, run


# Stimulus sets


def geometries():
    """Row lengths of the specification's cases and row counts from 1 up to the largest view."""
    shapes = []
    for row_len in (2, 3, 5, 8, MAX_ROW_LEN):
        for num_rows in (1, 2, 3, 4, 7, MAX_PIXELS // row_len):
            shapes.append((row_len, num_rows))
    return shapes


def short_end_columns(row_len):
    return sorted({0, 1, row_len // 2, row_len - 1})


@cocotb.test()
async def stencil_shapes(dut):
    """Full views of every row length and row count, back to back at one item a cycle."""
    generator = rng("shapes")
    views = []
    for row_len, num_rows in geometries():
        views.append(make_view(generator, row_len, num_rows))
        views.append(make_view(generator, row_len, num_rows, unrecovered_rate=0.3))
    stats, _ = await run_views(dut, "shapes", [Segment(views)], CreditPolicy([]))
    missing = [case for case in stats.missing() if not case.startswith("short")]
    assert not missing, f"cases never seen: {missing}"


@cocotb.test()
async def stencil_short_views(dut):
    """Short views ending at columns 0, 1, ROW_LEN/2 and ROW_LEN-1 of several rows, each followed
    at once by a full view, and empty views."""
    generator = rng("short_views")
    views = []
    for row_len in (2, 3, 7, MAX_ROW_LEN):
        for num_rows in (1, 2, 3, 5):
            for end_row in sorted({0, 1, num_rows // 2, num_rows - 1}):
                if end_row >= num_rows:
                    continue
                for end_column in short_end_columns(row_len):
                    count = end_row * row_len + end_column + 1
                    if count == row_len * num_rows:
                        continue
                    views.append(make_view(generator, row_len, num_rows, count))
                    next_len = row_len if generator.random() < 0.5 else int(generator.integers(2, MAX_ROW_LEN + 1))
                    views.append(make_view(generator, next_len, int(generator.integers(1, 5))))
        views.append(make_view(generator, row_len, 3, 0))
        views.append(make_view(generator, row_len, 1, 0))
    stats, _ = await run_views(dut, "short_views", [Segment(views)], CreditPolicy([(300, 1.0), (300, 0.5)]))
    assert not stats.missing(), f"cases never seen: {stats.missing()}"
    assert stats.empty_views >= 4, "too few empty views"


@cocotb.test()
async def stencil_full_rate(dut):
    """Back-to-back views at MAX_ROW_LEN, one item a cycle: no pop waits, so the input FIFO
    never fills and every pixel leaves a fixed time after the pixel below it arrives."""
    generator = rng("full_rate")
    row_len = MAX_ROW_LEN
    views = []
    while len(views) < 60:
        num_rows = int(generator.choice([1, 2, 3, 5, MAX_PIXELS // row_len]))
        full = row_len * num_rows
        shape = generator.random()
        if shape < 0.5:
            count = full
        elif shape < 0.9:
            end_column = int(generator.choice(short_end_columns(row_len)))
            end_row = int(generator.integers(0, num_rows))
            count = min(full, end_row * row_len + end_column + 1)
        else:
            count = int(generator.integers(0, 3))
        views.append(make_view(generator, row_len, num_rows, count))
    stats, _ = await run_views(dut, "full_rate", [Segment(views)], CreditPolicy([]), full_rate=True)
    assert stats.short_views and stats.empty_views, "no short or empty view at the full rate"


@cocotb.test()
async def stencil_unrecovered(dut):
    """Many unrecovered pixels, and whole unrecovered rows, so that every neighbour is one."""
    generator = rng("unrecovered")
    views = []
    for row_len in (2, 3, 6, MAX_ROW_LEN):
        for num_rows in (1, 2, 4):
            views.append(make_view(generator, row_len, num_rows, unrecovered_rate=0.5))
            view = make_view(generator, row_len, num_rows, unrecovered_rate=0.0)
            row = int(generator.integers(0, num_rows))
            for column in range(row_len):
                view.pixels[row * row_len + column].flags |= 1 << FLAG_UNRECOVERED
            views.append(view)
            views.append(make_view(generator, row_len, num_rows, unrecovered_rate=1.0))
    stats, _ = await run_views(dut, "unrecovered", [Segment(views)], CreditPolicy([(100, 1.0), (50, 0.3)]))
    missing = [case for case in stats.missing() if case.startswith("unrecovered")]
    assert not missing, f"cases never seen: {missing}"


def random_views(generator, count, gap_means):
    views = []
    for index in range(count):
        row_len = int(generator.integers(2, MAX_ROW_LEN + 1))
        num_rows = int(generator.integers(1, min(8, MAX_PIXELS // row_len) + 1))
        full = row_len * num_rows
        shape = generator.random()
        if shape < 0.55:
            pixels = full
        elif shape < 0.9:
            pixels = int(generator.integers(1, full + 1))
        else:
            pixels = 0
        gap_mean = gap_means[index % len(gap_means)]
        views.append(make_view(generator, row_len, num_rows, pixels, float(generator.random() * 0.4), gap_mean))
    return views


@cocotb.test()
async def stencil_random_traffic(dut):
    """Random geometry, short and empty views, random gaps and random credit returns."""
    generator = rng("random_traffic")
    views = random_views(generator, 300, [0.0, 0.0, 0.5, 3.0])
    policy = CreditPolicy([(400, 1.0), (300, 0.7), (200, 0.95), (300, 0.4)])
    stats, _ = await run_views(dut, "random_traffic", [Segment(views)], policy)
    assert not stats.missing(), f"cases never seen: {stats.missing()}"


@cocotb.test()
async def stencil_credit_starvation(dut):
    """Output credit held back for long stretches: credit B runs out, the stencil stops issuing,
    the input FIFO fills to its credit A limit, and nothing is lost."""
    generator = rng("credit_starvation")
    views = []
    for _ in range(12):
        views += random_views(generator, 10, [0.0])
        views.append(make_view(generator, MAX_ROW_LEN, MAX_PIXELS // MAX_ROW_LEN))
        views.append(make_view(generator, MAX_ROW_LEN, 4, 2 * MAX_ROW_LEN + 5))
    policy = CreditPolicy([(1500, 0.0), (400, 0.05), (600, 1.0), (800, 0.02), (300, 0.8)])
    stats, run = await run_views(dut, "credit_starvation", [Segment(views)], policy)
    assert run.credit_exhausted_cycles > 100, "credit B never ran out"
    assert run.max_fifo >= STENCIL_FIFO_DEPTH - UPSTREAM_LATENCY - 2, (
        f"the input FIFO reached only {run.max_fifo} entries"
    )
    assert stats.short_views, "no short view"


@cocotb.test()
async def stencil_drain_waits(dut):
    """Short views whose last row is the third or later, each followed by a full view, with
    credit B paced so that the drain crawls: the next view's first-row pixels wait for the drain
    to read the entries they overwrite."""
    generator = rng("drain_waits")
    row_len = MAX_ROW_LEN
    views = [make_view(generator, row_len, MAX_PIXELS // row_len) for _ in range(3)]
    for end_row in (2, 3):
        for end_column in short_end_columns(row_len)[:-1]:
            views.append(make_view(generator, row_len, 5, end_row * row_len + end_column + 1))
            views.append(make_view(generator, row_len, 3))
    views.append(make_view(generator, 5, 4, 2 * 5 + 2))
    views.append(make_view(generator, 9, 2))
    stats, run = await run_views(dut, "drain_waits", [Segment(views)], FillThenTrickle(0.2))
    assert run.credit_exhausted_cycles, "credit B never ran out"
    assert stats.cases["short_below"] and stats.cases["short_right"], "no short drain"


@cocotb.test()
async def stencil_reset_in_traffic(dut):
    """Resets in mid-view and in mid-drain, each followed by traffic from the first cycle."""
    generator = rng("reset_in_traffic")
    segments = []
    for round_index in range(4):
        views = random_views(generator, 6, [0.0, 0.5])
        total = sum(len(view.pixels) + 2 for view in views)
        cut = int(generator.integers(total // 3, total))
        segments.append(Segment(views, reset_after=cut + round_index))
    segments.append(Segment(random_views(generator, 20, [0.0, 1.0])))
    await run_views(dut, "reset_in_traffic", segments, CreditPolicy([(150, 1.0), (100, 0.3)]))


@cocotb.test()
async def stencil_short_then_empty(dut):
    """Views of two rows of two whose last row is short, each followed by an empty view, back to
    back at one item a cycle: every trailer that waits in the frame queue must not cost a pop."""
    generator = rng("short_then_empty")
    views = []
    for _ in range(80):
        views.append(make_view(generator, 2, 2, 3))
        views.append(make_view(generator, 2, 1, 0))
    await run_views(dut, "short_then_empty", [Segment(views)], CreditPolicy([]), full_rate=True)


@cocotb.test()
async def stencil_many_live_rows(dut):
    """Views of one row, of one pixel and empty, at ROW_LEN 2, MAX_ROW_LEN and odd lengths,
    behind short views of another row length, with credit B paced so that the frame queue fills
    and several rows wait in the first pixel registers while the pitch changes."""
    generator = rng("many_live_rows")
    views = [make_view(generator, MAX_ROW_LEN, MAX_PIXELS // MAX_ROW_LEN) for _ in range(2)]
    for row_len, end_column in ((MAX_ROW_LEN, 0), (MAX_ROW_LEN - 1, 1), (7, 3), (MAX_ROW_LEN, MAX_ROW_LEN - 2)):
        views.append(make_view(generator, row_len, 4, 3 * row_len + end_column + 1))
        for number in range(12):
            next_len = (2, MAX_ROW_LEN, 3, 2, MAX_ROW_LEN - 1, 5)[number % 6]
            views.append(make_view(generator, next_len, 1, (next_len, next_len, 1, next_len, 0)[number % 5]))
        views.append(make_view(generator, (3, 2, 9, MAX_ROW_LEN)[len(views) % 4], 3))
    stats, run = await run_views(dut, "many_live_rows", [Segment(views)], FillThenTrickle(0.3))
    assert stats.short_views and stats.empty_views, "no short or empty view"
    assert run.credit_exhausted_cycles, "credit B never ran out"


@cocotb.test()
async def stencil_ring_and_queue_full(dut):
    """Views of one row and empty views while credit B paces every issue, so that first rows
    fill the ring and frames fill the frame queue, and pops wait for room in each."""
    generator = rng("ring_and_queue_full")
    views = [make_view(generator, MAX_ROW_LEN, MAX_PIXELS // MAX_ROW_LEN) for _ in range(3)]
    for round_index in range(4):
        for _ in range(24):
            row_len = int(generator.integers(2, MAX_ROW_LEN + 1))
            views.append(make_view(generator, row_len, 1 + round_index % 2, row_len))
        views += [make_view(generator, MAX_ROW_LEN, 2, 0) for _ in range(80)]
        views.append(make_view(generator, MAX_ROW_LEN, 3, 2 * MAX_ROW_LEN + 1))
    stats, run = await run_views(dut, "ring_and_queue_full", [Segment(views)], FillThenTrickle(0.2))
    assert stats.empty_views >= 320, f"only {stats.empty_views} empty views"
    assert run.credit_exhausted_cycles, "credit B never ran out"


@cocotb.test()
async def stencil_mixed_full_rate(dut):
    """Random geometry, short and empty views, back to back at one item a cycle with every output
    credit returned at once: a first row that pops behind a long drain or a change of row length
    never waits for the ring, and a frame never waits for the queue."""
    generator = rng("mixed_full_rate")
    views = []
    for _ in range(40):
        views.append(make_view(generator, MAX_ROW_LEN, 4, 3 * MAX_ROW_LEN + int(generator.integers(1, MAX_ROW_LEN))))
        views += random_views(generator, 8, [0.0])
    stats, _ = await run_views(dut, "mixed_full_rate", [Segment(views)], CreditPolicy([]))
    assert stats.short_views and stats.empty_views, "no short or empty view"


@cocotb.test()
async def stencil_tiny_views_full_rate(dut):
    """Views whose last row is short, each followed by views shorter than a row (empty ones
    included) and a full view, back to back at one item a cycle with no gap: the frames and
    first rows that pop during each drain never hold the input, so no pop waits and the input
    FIFO never fills."""
    generator = rng("tiny_views_full_rate")
    row_len = MAX_ROW_LEN
    views = [make_view(generator, row_len, 4)]
    for group in range(24):
        last_row = int(generator.integers(1, row_len + 1))
        views.append(make_view(generator, row_len, 4, 3 * row_len + last_row))
        tiny_views = int(generator.integers(1, 2 * row_len))
        for _ in range(tiny_views):
            views.append(make_view(generator, row_len, 4, int(generator.choice([0, 0, 1, 1, 2, row_len - 1]))))
        views.append(make_view(generator, row_len, 2 + group % 3))
    stats, _ = await run_views(dut, "tiny_views_full_rate", [Segment(views)], CreditPolicy([]), full_rate=True)
    assert stats.empty_views >= 24, f"only {stats.empty_views} empty views"


# pytest entry points


def test_pcd_stencil_shapes():
    run_test(STENCIL, MODULE, "stencil_shapes", seed="stencil_shapes")


def test_pcd_stencil_short_views():
    run_test(STENCIL, MODULE, "stencil_short_views", seed="stencil_short_views")


def test_pcd_stencil_full_rate():
    run_test(STENCIL, MODULE, "stencil_full_rate", seed="stencil_full_rate")


def test_pcd_stencil_unrecovered():
    run_test(STENCIL, MODULE, "stencil_unrecovered", seed="stencil_unrecovered")


def test_pcd_stencil_random_traffic():
    run_test(STENCIL, MODULE, "stencil_random_traffic", seed="stencil_random_traffic")


def test_pcd_stencil_credit_starvation():
    run_test(STENCIL, MODULE, "stencil_credit_starvation", seed="stencil_credit_starvation")


def test_pcd_stencil_drain_waits():
    run_test(STENCIL, MODULE, "stencil_drain_waits", seed="stencil_drain_waits")


def test_pcd_stencil_reset_in_traffic():
    run_test(STENCIL, MODULE, "stencil_reset_in_traffic", seed="stencil_reset_in_traffic")


def test_pcd_stencil_short_then_empty():
    run_test(STENCIL, MODULE, "stencil_short_then_empty", seed="stencil_short_then_empty")


def test_pcd_stencil_many_live_rows():
    run_test(STENCIL, MODULE, "stencil_many_live_rows", seed="stencil_many_live_rows")


def test_pcd_stencil_ring_and_queue_full():
    run_test(STENCIL, MODULE, "stencil_ring_and_queue_full", seed="stencil_ring_and_queue_full")


def test_pcd_stencil_mixed_full_rate():
    run_test(STENCIL, MODULE, "stencil_mixed_full_rate", seed="stencil_mixed_full_rate")


def test_pcd_stencil_tiny_views_full_rate():
    run_test(STENCIL, MODULE, "stencil_tiny_views_full_rate", seed="stencil_tiny_views_full_rate")
