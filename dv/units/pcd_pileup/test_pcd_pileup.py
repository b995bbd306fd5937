"""Pile-up and repair unit tests."""

import time
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from tb.runner import SimConfig, run_test
from tb.unit_bench import CLOCK_NS, RESET_CYCLES, rng

MODULE = Path(__file__).stem

BENCH = SimConfig(
    name="unit_pcd_pileup",
    top="vhc_pcd_pileup_tb",
    rtl_files=("vhc_pcd_pkg.sv", "vhc_mul2.sv", "vhc_pcd_pileup.sv", "vhc_pcd_repair.sv"),
    tb_files=("dv/units/pcd_pileup/vhc_pcd_pileup_tb.sv",),
    checkers=(
        "vhc_pcd_pileup_chk.sv",
        "vhc_pcd_bind_pileup.sv",
        "vhc_pcd_repair_chk.sv",
        "vhc_pcd_bind_repair.sv",
    ),
)

# Depth of the harness's pixel table, so every view keeps ROW_LEN x NUM_ROWS within it
PIXEL_DEPTH = 4096

# Unit timing: pile-up has a fixed latency; repair passes a header or trailer within a few
# cycles and releases a held pixel a few cycles after the next item of its view arrives
PILEUP_LATENCY = 16
PASS_LATENCY_MAX = 3
RELEASE_LATENCY_MAX = 2
EVENT_DELAY_MAX = 3

# Formats and constants of the specification
THRESHOLDS = 4
COUNT_W = 16
COUNT_MAX = (1 << COUNT_W) - 1
DEAD_TIME_W = 12
RATE_SCALE_W = 16
RATE_SHIFT = 24
RATE_LIMIT = 1 << 16
SEGMENTS = 256
CURVE_W = 18
BASE_MAX = (1 << CURVE_W) - 1
STEP_MIN = -(1 << (CURVE_W - 1))
STEP_MAX = (1 << (CURVE_W - 1)) - 1
GAIN_MAX = (1 << 26) - 1
GAIN_ONE = 1 << 24
CP_W = 29
CP_SHIFT = 13

KIND_HEADER = 0
KIND_PIXEL = 1
KIND_TRAILER = 2

FLAG_BAD = 0
FLAG_SATURATED = 1
FLAG_ORDER = 2
FLAG_RANGE = 3
FLAG_INTERPOLATED = 4
FLAG_UNRECOVERED = 5
FLAG_NO_CAL = 8
CAUSES = (FLAG_BAD, FLAG_SATURATED, FLAG_ORDER, FLAG_RANGE)

# Event bits of the harness, in order
EVENT_FLAGS = (FLAG_BAD, FLAG_SATURATED, FLAG_ORDER, FLAG_RANGE, FLAG_UNRECOVERED)
EVENT_NAMES = ("BAD", "SATURATED", "ORDER", "RANGE", "UNRECOVERED")
FLAG_NAMES = ("BAD", "SATURATED", "ORDER", "RANGE", "NO_CAL")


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
        return {name: (word >> position) & ((1 << width) - 1) for name, (position, width) in self.fields.items()}


CONTEXT = [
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
CONTEXT_NAMES = tuple(name for name, _ in CONTEXT)
IN_ITEM = Layout(CONTEXT + [("rate_scale", RATE_SCALE_W), ("saturated", 1), ("order", 1), ("data", 64)])
CP_ITEM = Layout(CONTEXT + [("flags", 16), ("raw_count", COUNT_W), ("cp", THRESHOLDS * CP_W), ("data", 64)])


def pack_counts(counts):
    return sum(count << (COUNT_W * b) for b, count in enumerate(counts))


def unpack_cp(word):
    return [(word >> (CP_W * b)) & ((1 << CP_W) - 1) for b in range(THRESHOLDS)]


# Reference, written from the specification's Corrections section


def counter_checks(counts):
    """Saturated and out-of-order bits of a pixel, as ingest forms them."""
    saturated = any(count == COUNT_MAX for count in counts)
    order = any(counts[b] < counts[b + 1] for b in range(THRESHOLDS - 1))
    return saturated, order


def rate_index(count0, dead_time, rate_scale):
    return (count0 * dead_time * rate_scale) >> RATE_SHIFT


def pileup_factor(base, step, fraction):
    return min(max(base * 256 + step * fraction, 0), GAIN_MAX)


def corrected_count(count, factor):
    return (count * factor + (1 << 12)) >> CP_SHIFT


class Tables:
    """Both table sets as the harness holds them."""

    def __init__(self):
        self.dead_time = [[0] * PIXEL_DEPTH for _ in range(2)]
        self.bad = [[0] * PIXEL_DEPTH for _ in range(2)]
        self.base = [[[0] * THRESHOLDS for _ in range(SEGMENTS)] for _ in range(2)]
        self.step = [[[0] * THRESHOLDS for _ in range(SEGMENTS)] for _ in range(2)]


@dataclass
class PixelResult:
    flags: int
    cp: list | None
    rate: int
    clamp_low: bool = False
    clamp_high: bool = False


def pileup_pixel(tables, view, index, counts):
    """Flags and C' of one pixel. C' is None when the rate is out of range."""
    saturated, order = counter_checks(counts)
    if view.no_cal:
        dead_time, bad = 0, 0
    else:
        dead_time, bad = tables.dead_time[view.set][index], tables.bad[view.set][index]
    rate = rate_index(counts[0], dead_time, view.rate_scale)
    out_of_range = rate >= RATE_LIMIT
    flags = (
        (bad << FLAG_BAD)
        | (int(saturated) << FLAG_SATURATED)
        | (int(order) << FLAG_ORDER)
        | (int(out_of_range) << FLAG_RANGE)
        | (view.no_cal << FLAG_NO_CAL)
    )
    if out_of_range:
        return PixelResult(flags, None, rate)
    segment, fraction = rate >> 8, rate & 0xFF
    cp = []
    result = PixelResult(flags, cp, rate)
    for b in range(THRESHOLDS):
        if view.no_cal:
            factor = GAIN_ONE
        else:
            base = tables.base[view.set][segment][b]
            step = tables.step[view.set][segment][b]
            unclamped = base * 256 + step * fraction
            result.clamp_low |= unclamped < 0
            result.clamp_high |= unclamped > GAIN_MAX
            factor = pileup_factor(base, step, fraction)
        cp.append(corrected_count(counts[b], factor))
    return result


def is_invalid(flags):
    return any(flags >> cause & 1 for cause in CAUSES)


def repair_view(view, results):
    """Final C' and flags of every received pixel of a view, and the source of each replacement."""
    received = {divmod(i, view.row_len): result for i, result in enumerate(results)}
    final = []
    for i, result in enumerate(results):
        row, column = divmod(i, view.row_len)
        if not is_invalid(result.flags):
            final.append((result.flags, result.cp, None))
            continue
        left = received.get((row, column - 1)) if column > 0 else None
        right = received.get((row, column + 1)) if column + 1 < view.row_len else None
        left = left if left is not None and not is_invalid(left.flags) else None
        right = right if right is not None and not is_invalid(right.flags) else None
        if left and right:
            cp = [(a + b + 1) >> 1 for a, b in zip(left.cp, right.cp)]
            flags, source = result.flags | 1 << FLAG_INTERPOLATED, "both"
        elif left or right:
            cp = list((left or right).cp)
            flags, source = result.flags | 1 << FLAG_INTERPOLATED, "left" if left else "right"
        else:
            cp = [0] * THRESHOLDS
            flags, source = result.flags | 1 << FLAG_UNRECOVERED, "neither"
        final.append((flags, cp, source))
    return final


# Stimulus


@dataclass
class View:
    set: int
    no_cal: int
    row_len: int
    num_rows: int
    rate_scale: int
    counts: list
    header_word: int
    trailer_word: int
    status: int
    gaps: list  # idle cycles before the header, each pixel and the trailer
    drain: int = 0  # idle cycles after the trailer


class Stats:
    """What the expected stream exercises, so that a weak stimulus fails instead of passing."""

    def __init__(self):
        self.views = 0
        self.pixels = 0
        self.short_views = 0
        self.short_last_columns = set()
        self.flags = {cause: 0 for cause in CAUSES + (FLAG_NO_CAL,)}
        self.sources = {"left": 0, "right": 0, "both": 0, "neither": 0}
        self.row_end_repairs = 0
        self.row_start_repairs = 0
        self.clamp_low = 0
        self.clamp_high = 0
        self.fraction_top = 0
        self.largest_index = 0
        self.range_edge = 0
        self.largest_base = 0
        self.step_extremes = set()
        self.long_gaps = 0
        self.long_holds = 0

    def report(self, log):
        log.info(
            "%d views (%d short), %d pixels; flags %s; sources %s; row start %d, row end %d",
            self.views,
            self.short_views,
            self.pixels,
            {name: self.flags[flag] for name, flag in zip(FLAG_NAMES, CAUSES + (FLAG_NO_CAL,))},
            self.sources,
            self.row_start_repairs,
            self.row_end_repairs,
        )
        log.info(
            "clamp low %d, clamp high %d, f = 255 %d, u = 2^16 - 1 %d, u = 2^16 %d, K max %d, "
            "D extremes %s, long gaps %d, long holds %d, short views end at columns %s",
            self.clamp_low,
            self.clamp_high,
            self.fraction_top,
            self.largest_index,
            self.range_edge,
            self.largest_base,
            sorted(self.step_extremes),
            self.long_gaps,
            self.long_holds,
            sorted(self.short_last_columns),
        )


class Schedule:
    """Cycle-by-cycle input with the expected outputs of every item."""

    def __init__(self, salt, tables):
        self.garbage = rng(f"{salt}/garbage")
        self.tables = tables
        self.stats = Stats()
        self.valid = []
        self.item = []
        self.write = []  # None or (pixel, curve, set, addr, data)
        self.reset = []
        self.segments = [Segment(0)]

    @property
    def cycle(self):
        return len(self.valid)

    def idle(self, cycles, reset=False):
        for _ in range(cycles):
            self.valid.append(int(reset))
            self.item.append(int(self.garbage.integers(0, 1 << 62)) << 112 | int(self.garbage.integers(0, 1 << 62)))
            self.write.append(None)
            self.reset.append(int(reset))

    def start_reset(self, cycles):
        """Hold reset for some cycles; items in flight are lost and a new segment starts."""
        self.segments[-1].end = self.cycle
        self.idle(cycles, reset=True)
        self.segments.append(Segment(self.cycle))

    def write_pixel(self, table_set, addr, dead_time, bad):
        self.tables.dead_time[table_set][addr] = dead_time
        self.tables.bad[table_set][addr] = bad
        self._write((1, 0, table_set, addr, bad << DEAD_TIME_W | dead_time))

    def write_curve(self, table_set, segment, bases, steps):
        self.tables.base[table_set][segment] = list(bases)
        self.tables.step[table_set][segment] = list(steps)
        word = 0
        for b in range(THRESHOLDS):
            point = ((steps[b] & ((1 << CURVE_W) - 1)) << CURVE_W) | bases[b]
            word |= point << (2 * CURVE_W * b)
        self._write((0, 1, table_set, segment, word))

    def _write(self, write):
        self.valid.append(0)
        self.item.append(0)
        self.write.append(write)
        self.reset.append(0)

    def _item(self, fields):
        self.valid.append(1)
        self.item.append(IN_ITEM.pack(fields))
        self.write.append(None)
        self.reset.append(0)
        return self.cycle - 1

    def _garbage_position(self):
        return {name: int(self.garbage.integers(0, 1 << 16)) for name in ("row", "column", "index")}

    def add_view(self, view):
        """Schedule a view's items and note what each must look like after pile-up and repair."""
        segment = self.segments[-1]
        context = {
            "set": view.set,
            "no_cal": view.no_cal,
            "row_len": view.row_len,
            "num_rows": view.num_rows,
        }
        common = dict(context, rate_scale=view.rate_scale)
        results = [pileup_pixel(self.tables, view, i, counts) for i, counts in enumerate(view.counts)]
        final = repair_view(view, results)
        self._note_stats(view, results, final)

        gaps = iter(view.gaps)

        # Header
        self.idle(next(gaps))
        fields = dict(common, kind=KIND_HEADER, status=int(self.garbage.integers(0, 256)), data=view.header_word)
        fields.update(self._garbage_position())
        cycle = self._item(fields)
        segment.add(cycle, fields, None, None)

        # Pixels
        for i, counts in enumerate(view.counts):
            self.idle(next(gaps))
            row, column = divmod(i, view.row_len)
            saturated, order = counter_checks(counts)
            fields = dict(
                common,
                kind=KIND_PIXEL,
                row=row,
                column=column,
                index=i,
                status=int(self.garbage.integers(0, 256)),
                saturated=int(saturated),
                order=int(order),
                data=pack_counts(counts),
            )
            cycle = self._item(fields)
            segment.add(cycle, fields, results[i], final[i])

        # Trailer
        self.idle(next(gaps))
        fields = dict(common, kind=KIND_TRAILER, status=view.status, data=view.trailer_word)
        fields.update(self._garbage_position())
        cycle = self._item(fields)
        segment.add(cycle, fields, None, None)
        self.idle(view.drain)

    def _note_stats(self, view, results, final):
        stats = self.stats
        stats.views += 1
        stats.pixels += len(results)
        if len(results) < view.row_len * view.num_rows:
            stats.short_views += 1
            stats.short_last_columns.add("none" if not results else str((len(results) - 1) % view.row_len))
        for i, (result, (flags, _, source)) in enumerate(zip(results, final)):
            for flag in stats.flags:
                stats.flags[flag] += flags >> flag & 1
            stats.clamp_low += result.clamp_low
            stats.clamp_high += result.clamp_high
            if result.cp is not None and not view.no_cal:
                stats.fraction_top += (result.rate & 0xFF) == 0xFF
                stats.largest_index += result.rate == RATE_LIMIT - 1
                segment = result.rate >> 8
                bases = self.tables.base[view.set][segment]
                steps = self.tables.step[view.set][segment]
                stats.largest_base += BASE_MAX in bases
                stats.step_extremes.update(step for step in steps if step in (STEP_MIN, STEP_MAX))
            stats.range_edge += result.rate == RATE_LIMIT
            if source is not None:
                stats.sources[source] += 1
                column = i % view.row_len
                stats.row_start_repairs += column == 0
                stats.row_end_repairs += column == view.row_len - 1
        stats.long_gaps += sum(gap >= 20 for gap in view.gaps)
        stats.long_holds += sum(gap >= 20 for gap in view.gaps[2:])


@dataclass
class Expected:
    cycle: int  # cycle in which the item enters pile-up
    fields: dict
    result: PixelResult | None
    final: tuple | None


@dataclass
class Segment:
    """Items between two resets."""

    start: int
    end: int | None = None
    items: list = field(default_factory=list)

    def add(self, cycle, fields, result, final):
        self.items.append(Expected(cycle, fields, result, final))


# Stimulus generators


def random_counts(generator, count0):
    """Counts that keep the threshold order, below saturation."""
    counts = [count0]
    for _ in range(THRESHOLDS - 1):
        counts.append(int(generator.integers(0, counts[-1] + 1)))
    return counts


def count_for_rate(rate, dead_time, rate_scale):
    """Smallest C0 that gives the rate index, or None."""
    product = dead_time * rate_scale
    if product == 0:
        return 0 if rate == 0 else None
    count0 = -(-(rate << RATE_SHIFT) // product)
    if count0 >= COUNT_MAX or rate_index(count0, dead_time, rate_scale) != rate:
        return None
    return count0


def pick_rate(generator):
    """A target rate index, with the segment and fraction edges weighted up."""
    choice = generator.random()
    if choice < 0.45:
        return int(generator.integers(0, RATE_LIMIT))
    if choice < 0.6:
        return int(generator.integers(0, SEGMENTS)) << 8 | 0xFF
    if choice < 0.67:
        return RATE_LIMIT - 1
    if choice < 0.75:
        return int(generator.integers(0, SEGMENTS)) << 8
    if choice < 0.85:
        return int(generator.integers(0, 0x400))
    return int(generator.integers(0xF000, RATE_LIMIT))


def valid_pixel(generator, tables, view, index):
    """Counts of a pixel aimed at a rate index inside the range, when the tables allow it."""
    dead_time = 0 if view.no_cal else tables.dead_time[view.set][index]
    for _ in range(4):
        count0 = count_for_rate(pick_rate(generator), dead_time, view.rate_scale)
        if count0 is not None:
            return random_counts(generator, count0)
    product = dead_time * view.rate_scale
    limit = COUNT_MAX - 1 if product == 0 else min(COUNT_MAX - 1, ((RATE_LIMIT << RATE_SHIFT) - 1) // product)
    return random_counts(generator, int(generator.integers(0, limit + 1)))


def invalid_pixel(generator, tables, view, index):
    """Counts that make a pixel invalid by saturation, order or rate."""
    dead_time = 0 if view.no_cal else tables.dead_time[view.set][index]
    choice = generator.random()
    if choice < 0.35:
        edge = count_for_rate(RATE_LIMIT, dead_time, view.rate_scale)
        if edge is not None and generator.random() < 0.5:
            return random_counts(generator, edge)
        if rate_index(COUNT_MAX - 1, dead_time, view.rate_scale) >= RATE_LIMIT:
            return random_counts(generator, int(generator.integers(COUNT_MAX // 2, COUNT_MAX)))
    if choice < 0.65:
        counts = valid_pixel(generator, tables, view, index)
        counts[int(generator.integers(0, THRESHOLDS))] = COUNT_MAX
        return counts
    counts = valid_pixel(generator, tables, view, index)
    b = int(generator.integers(0, THRESHOLDS - 1))
    counts[b + 1] = int(generator.integers(counts[b] + 1, COUNT_MAX)) if counts[b] < COUNT_MAX - 1 else COUNT_MAX
    return counts


def row_pattern(generator, row_len):
    """Columns of one row made invalid: none, runs at either end, inside, alternating or all."""
    choice = generator.random()
    run = int(generator.integers(1, min(3, row_len) + 1))
    if choice < 0.35:
        return set()
    if choice < 0.45:
        return {int(generator.integers(0, row_len))}
    if choice < 0.55:
        return set(range(run))
    if choice < 0.67:
        return set(range(row_len - run, row_len))
    if choice < 0.77:
        start = int(generator.integers(0, row_len))
        return set(range(start, min(row_len, start + run)))
    if choice < 0.85:
        return set(range(int(generator.integers(0, 2)), row_len, 2))
    if choice < 0.92:
        return {0, row_len - 1}
    return set(range(row_len))


def pick_gaps(generator, count):
    gaps = []
    for _ in range(count):
        choice = generator.random()
        if choice < 0.7:
            gaps.append(0)
        elif choice < 0.9:
            gaps.append(int(generator.integers(1, 4)))
        elif choice < 0.98:
            gaps.append(int(generator.integers(4, 20)))
        else:
            gaps.append(int(generator.integers(20, 60)))
    return gaps


def make_view(generator, tables, *, no_cal=None, geometry=None, rate_scale=None, short=None, busy=False):
    """A random view; invalid pixels follow a row pattern and the rest aim inside the range."""
    if geometry is None:
        row_len = int(generator.choice([2, 2, 3, 4, 5, 7, 8, 13, 16, 32, 64]))
        num_rows = int(generator.integers(1, 7))
    else:
        row_len, num_rows = geometry
    assert row_len * num_rows <= PIXEL_DEPTH
    if rate_scale is None:
        choice = generator.random()
        if choice < 0.05:
            rate_scale = 0
        elif choice < 0.15:
            rate_scale = (1 << RATE_SCALE_W) - 1
        elif choice < 0.3:
            rate_scale = int(generator.integers(1, 1 << RATE_SCALE_W))
        else:
            rate_scale = int(generator.integers(1 << 12, 1 << RATE_SCALE_W))
    if no_cal is None:
        no_cal = int(generator.random() < 0.15)
    view = View(
        set=int(generator.integers(0, 2)),
        no_cal=no_cal,
        row_len=row_len,
        num_rows=num_rows,
        rate_scale=rate_scale,
        counts=[],
        header_word=int(generator.integers(0, 1 << 63)) << 1 | int(generator.integers(0, 2)),
        trailer_word=int(generator.integers(0, 1 << 63)) << 1 | int(generator.integers(0, 2)),
        status=int(generator.integers(0, 256)),
        gaps=[],
    )

    # Cut a short view at a random pixel, sometimes at the start or end of a row
    full = row_len * num_rows
    received = full
    if short if short is not None else generator.random() < 0.25:
        choice = generator.random()
        if choice < 0.2:
            received = int(generator.integers(0, num_rows)) * row_len + 1
        elif choice < 0.4:
            received = int(generator.integers(1, num_rows + 1)) * row_len - 1
        elif choice < 0.5:
            received = int(generator.integers(0, num_rows)) * row_len + 2
        elif choice < 0.55:
            received = 0
        else:
            received = int(generator.integers(0, full))
        received = max(0, min(received, full - 1))

    for row in range(num_rows):
        pattern = row_pattern(generator, row_len)
        for column in range(row_len):
            index = row * row_len + column
            if index >= received:
                break
            make = invalid_pixel if column in pattern else valid_pixel
            view.counts.append(make(generator, tables, view, index))

    view.gaps = [0] * (len(view.counts) + 2) if busy else pick_gaps(generator, len(view.counts) + 2)
    if generator.random() < 0.2:
        view.drain = int(generator.integers(20, 60))
    return view


# Tables


def load_pixel_table(schedule, generator):
    """Dead times over the whole range with runs of bad pixels, different in each set."""
    for table_set in range(2):
        bad_left = 0
        for addr in range(PIXEL_DEPTH):
            if bad_left == 0 and generator.random() < 0.04:
                bad_left = int(generator.integers(1, 5))
            bad = int(bad_left > 0)
            bad_left = max(0, bad_left - 1)
            choice = generator.random()
            if choice < 0.03:
                dead_time = 0
            elif choice < 0.08:
                dead_time = (1 << DEAD_TIME_W) - 1
            else:
                dead_time = int(generator.integers(1, 1 << DEAD_TIME_W))
            schedule.write_pixel(table_set, addr, dead_time, bad)


def typical_curve(generator):
    """Smooth rising factors around 1, with the step to the next point."""
    points = []
    for b in range(THRESHOLDS):
        slope = int(generator.integers(0, 400))
        start = int(generator.integers(60000, 70000))
        points.append([min(BASE_MAX, start + slope * j + int(generator.integers(0, 50))) for j in range(SEGMENTS + 1)])
    bases = [[points[b][j] for b in range(THRESHOLDS)] for j in range(SEGMENTS)]
    steps = [[points[b][j + 1] - points[b][j] for b in range(THRESHOLDS)] for j in range(SEGMENTS)]
    return bases, steps


def random_curve(generator):
    bases = [[int(generator.integers(0, BASE_MAX + 1)) for _ in range(THRESHOLDS)] for _ in range(SEGMENTS)]
    steps = [[int(generator.integers(STEP_MIN, STEP_MAX + 1)) for _ in range(THRESHOLDS)] for _ in range(SEGMENTS)]
    return bases, steps


def extreme_curve(generator):
    """Base and step at their limits in every combination, so both clamps are reached."""
    corners = [(BASE_MAX, STEP_MAX), (0, STEP_MIN), (BASE_MAX, STEP_MIN), (0, STEP_MAX), (BASE_MAX, 0), (0, 0)]
    bases, steps = [], []
    for j in range(SEGMENTS):
        row_bases, row_steps = [], []
        for b in range(THRESHOLDS):
            if generator.random() < 0.8:
                base, step = corners[(j + b) % len(corners)]
            else:
                base = int(generator.integers(0, BASE_MAX + 1))
                step = int(generator.choice([STEP_MIN, STEP_MAX, -1, 1]))
            row_bases.append(base)
            row_steps.append(step)
        bases.append(row_bases)
        steps.append(row_steps)
    return bases, steps


def load_curves(schedule, generator, make_curve):
    for table_set in range(2):
        bases, steps = make_curve(generator)
        for segment in range(SEGMENTS):
            schedule.write_curve(table_set, segment, bases[segment], steps[segment])


# Phases


def identity_views(generator, tables):
    """Views of a set that is not valid: C' is C x 2^11 whatever the tables say."""
    views = []
    for _ in range(10):
        views.append(make_view(generator, tables, no_cal=1))
    return views


def random_views(generator, tables, count):
    return [make_view(generator, tables, busy=generator.random() < 0.3) for _ in range(count)]


def edge_views(generator, tables):
    """The smallest geometries, short views ending at column 0, 1 and ROW_LEN - 1, long rows."""
    views = []
    for row_len in (2, 3):
        for num_rows in (1, 2, 3):
            for _ in range(3):
                views.append(make_view(generator, tables, geometry=(row_len, num_rows)))
    for row_len in (2, 5, 16):
        num_rows = 3
        for received in (1, 2, row_len, row_len + 1, row_len + 2, 2 * row_len - 1, 2 * row_len):
            view = make_view(generator, tables, geometry=(row_len, num_rows), short=False)
            view.counts = view.counts[:received]
            view.gaps = view.gaps[: received + 2]
            views.append(view)
    views.append(make_view(generator, tables, no_cal=0, geometry=(512, 2), short=False, busy=True))
    views.append(make_view(generator, tables, no_cal=0, geometry=(64, 64), short=False, busy=True))
    return views


def gap_views(generator, tables):
    """Long idle stretches inside rows and after trailers."""
    views = []
    for _ in range(8):
        view = make_view(generator, tables)
        view.gaps = [int(generator.choice([0, 0, 1, 25, 40])) for _ in view.gaps]
        view.drain = 50
        views.append(view)
    return views


# Bench


BENCH_INPUTS = (
    "in_valid",
    "in_item",
    "table_write_pixel",
    "table_write_curve",
    "table_write_set",
    "table_write_addr",
    "table_write_data",
)
RESET_LOW_OUTPUTS = ("cp_valid", "out_valid", "out_events")


@dataclass
class Observed:
    pileup: list = field(default_factory=list)  # (cycle, item word)
    repair: list = field(default_factory=list)
    events: list = field(default_factory=lambda: [[] for _ in EVENT_FLAGS])


async def drive(dut, schedule, report_every=10_000):
    """Drive the schedule at falling edges and record every output of every cycle."""
    tail = PILEUP_LATENCY + PASS_LATENCY_MAX + RELEASE_LATENCY_MAX + 8
    schedule.idle(tail)
    in_valid = dut.in_valid
    in_item = dut.in_item
    write_pixel = dut.table_write_pixel
    write_curve = dut.table_write_curve
    write_set = dut.table_write_set
    write_addr = dut.table_write_addr
    write_data = dut.table_write_data
    cp_valid = dut.cp_valid
    cp_item = dut.cp_item
    out_valid = dut.out_valid
    out_item = dut.out_item
    out_events = dut.out_events
    falling = FallingEdge(dut.clk)

    observed = Observed()
    level_reset = 0
    writing = False
    started = time.monotonic()
    for cycle in range(schedule.cycle):
        await falling
        if int(cp_valid.value):
            observed.pileup.append((cycle, cp_item.value.to_unsigned()))
        if int(out_valid.value):
            observed.repair.append((cycle, out_item.value.to_unsigned()))
        events = out_events.value.to_unsigned()
        if events:
            for bit in range(len(EVENT_FLAGS)):
                if events >> bit & 1:
                    observed.events[bit].append(cycle)

        reset = schedule.reset[cycle]
        if reset != level_reset:
            dut.rst_n.value = 1 - reset
            level_reset = reset
        in_valid.value = schedule.valid[cycle]
        in_item.value = schedule.item[cycle]
        write = schedule.write[cycle]
        if write is not None:
            write_pixel.value, write_curve.value, write_set.value, write_addr.value, write_data.value = write
            writing = True
        elif writing:
            write_pixel.value = 0
            write_curve.value = 0
            writing = False

        if cycle and cycle % report_every == 0:
            dut._log.info("cycle %d of %d, %.1f s", cycle, schedule.cycle, time.monotonic() - started)
    dut._log.info("drove %d cycles in %.1f s", schedule.cycle, time.monotonic() - started)
    return observed


def in_window(records, start, end):
    return [record for record in records if start < record[0] <= end]


def describe(fields):
    if fields["kind"] == KIND_PIXEL:
        return f"pixel ({fields['row']}, {fields['column']}) of a {fields['row_len']}-wide view"
    return "header" if fields["kind"] == KIND_HEADER else "trailer"


def check_pileup(segment, pileup, last, failures):
    """Every item leaves pile-up after the fixed latency with its flags and C'."""
    expected = [item for item in segment.items if item.cycle + PILEUP_LATENCY <= last]
    if len(pileup) != len(expected):
        failures.append(f"pile-up gave {len(pileup)} items from cycle {segment.start}, expected {len(expected)}")
    for (cycle, word), item in zip(pileup, expected):
        got = CP_ITEM.unpack(word)
        where = f"pile-up cycle {cycle}, {describe(item.fields)}"
        if cycle != item.cycle + PILEUP_LATENCY:
            failures.append(f"{where}: left at cycle {cycle}, expected {item.cycle + PILEUP_LATENCY}")
        for name in CONTEXT_NAMES + ("data",):
            if got[name] != item.fields[name]:
                failures.append(f"{where}: {name} {got[name]:#x}, expected {item.fields[name]:#x}")
        if item.result is None:
            continue
        if got["flags"] != item.result.flags:
            failures.append(f"{where}: flags {got['flags']:#06x}, expected {item.result.flags:#06x}")
        if got["raw_count"] != item.fields["data"] & COUNT_MAX:
            failures.append(f"{where}: raw count {got['raw_count']}, expected {item.fields['data'] & COUNT_MAX}")
        if item.result.cp is not None and unpack_cp(got["cp"]) != item.result.cp:
            failures.append(
                f"{where}: C' {unpack_cp(got['cp'])}, expected {item.result.cp} "
                f"(counts {[item.fields['data'] >> 16 * b & COUNT_MAX for b in range(THRESHOLDS)]}, "
                f"u {item.result.rate}, set {item.fields['set']}, index {item.fields['index']})"
            )


def check_repair(segment, repair, last, complete, failures):
    """Items leave repair in order with their final C'; a pixel waits for the next item only."""
    items = segment.items
    if complete and len(repair) != len(items):
        failures.append(f"repair gave {len(repair)} items from cycle {segment.start}, expected {len(items)}")
    if len(repair) > len(items):
        failures.append(f"repair gave {len(repair)} items, more than the {len(items)} that entered")
        return
    for position, (cycle, word) in enumerate(repair):
        item = items[position]
        got = CP_ITEM.unpack(word)
        where = f"repair cycle {cycle}, {describe(item.fields)}"
        for name in CONTEXT_NAMES + ("data",):
            if got[name] != item.fields[name]:
                failures.append(f"{where}: {name} {got[name]:#x}, expected {item.fields[name]:#x}")
        arrived = item.cycle + PILEUP_LATENCY
        if item.final is None:
            if not arrived < cycle <= arrived + PASS_LATENCY_MAX:
                failures.append(f"{where}: entered repair at cycle {arrived}, left at {cycle}")
            continue
        flags, cp, _ = item.final
        if got["flags"] != flags:
            failures.append(f"{where}: flags {got['flags']:#06x}, expected {flags:#06x}")
        if unpack_cp(got["cp"]) != cp:
            failures.append(f"{where}: C' {unpack_cp(got['cp'])}, expected {cp}")
        if got["raw_count"] != item.fields["data"] & COUNT_MAX:
            failures.append(f"{where}: raw count {got['raw_count']}")
        following = items[position + 1].cycle + PILEUP_LATENCY
        if not following < cycle <= following + RELEASE_LATENCY_MAX:
            failures.append(f"{where}: next item entered repair at cycle {following}, pixel left at {cycle}")
        if len(failures) > 30:
            return
    if complete:
        return

    # Before a reset, every item whose release was due has left
    required = 0
    for position, item in enumerate(items):
        if item.final is None:
            due = item.cycle + PILEUP_LATENCY + PASS_LATENCY_MAX
        elif position + 1 < len(items):
            due = items[position + 1].cycle + PILEUP_LATENCY + RELEASE_LATENCY_MAX
        else:
            continue
        if due <= last:
            required = position + 1
    if len(repair) < required:
        failures.append(f"repair gave {len(repair)} items before the reset at cycle {last}, expected {required}")


def check_events(segment, repair, events, last, complete, failures):
    """One pulse per pixel and cause, a few cycles at most after the pixel leaves."""
    for bit, flag in enumerate(EVENT_FLAGS):
        flagged = [
            cycle
            for position, (cycle, _) in enumerate(repair)
            if segment.items[position].final is not None and segment.items[position].final[0] >> flag & 1
        ]
        pulses = [cycle for cycle in events[bit] if segment.start < cycle <= last]
        if complete and len(pulses) != len(flagged):
            failures.append(f"{EVENT_NAMES[bit]}: {len(pulses)} pulses for {len(flagged)} pixels")
        if len(pulses) > len(flagged):
            failures.append(f"{EVENT_NAMES[bit]}: {len(pulses)} pulses, more than {len(flagged)} pixels")
        for pulse, cycle in zip(pulses, flagged):
            if not cycle <= pulse <= cycle + EVENT_DELAY_MAX:
                failures.append(f"{EVENT_NAMES[bit]}: pulse at cycle {pulse} for a pixel that left at {cycle}")
                break


def check(schedule, observed):
    failures = []
    segments = schedule.segments
    for number, segment in enumerate(segments):
        complete = number == len(segments) - 1
        last = schedule.cycle if complete else segment.end
        pileup = in_window(observed.pileup, segment.start, last)
        repair = in_window(observed.repair, segment.start, last)
        check_pileup(segment, pileup, last, failures)
        check_repair(segment, repair, last, complete, failures)
        check_events(segment, repair, observed.events, last, complete, failures)
        if not complete:
            following = segments[number + 1].start
            for name, records in (("pile-up", observed.pileup), ("repair", observed.repair)):
                stray = in_window(records, last, following)
                if stray:
                    failures.append(f"{name} output in reset at cycle {stray[0][0]}")
    return failures


async def start(dut):
    """Start the clock low in reset, so that a rising edge in reset comes before the first check."""
    for name in BENCH_INPUTS:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
    await FallingEdge(dut.clk)
    for _ in range(RESET_CYCLES):
        await FallingEdge(dut.clk)
        for name in RESET_LOW_OUTPUTS:
            assert getattr(dut, name).value == 0, f"{name} is {getattr(dut, name).value} in reset"
    dut.rst_n.value = 1


async def run_schedule(dut, schedule):
    await start(dut)
    observed = await drive(dut, schedule)
    schedule.stats.report(dut._log)
    failures = check(schedule, observed)
    dut._log.info(
        "%d pile-up items and %d repair items observed, %d failures",
        len(observed.pileup),
        len(observed.repair),
        len(failures),
    )
    assert not failures, "\n".join(failures[:40])
    return observed


@cocotb.test()
async def pileup_repair_views(dut):
    """Identity, typical, random and extreme curves, invalid runs, short views and idle gaps."""
    generator = rng("views")
    tables = Tables()
    schedule = Schedule("views", tables)
    load_pixel_table(schedule, generator)

    phases = [
        ("identity", typical_curve, lambda: identity_views(generator, tables)),
        ("typical curves", typical_curve, lambda: random_views(generator, tables, 40)),
        ("random curves", random_curve, lambda: random_views(generator, tables, 40)),
        ("extreme curves", extreme_curve, lambda: random_views(generator, tables, 40)),
        ("edge geometries", typical_curve, lambda: edge_views(generator, tables)),
        ("idle gaps", extreme_curve, lambda: gap_views(generator, tables)),
        ("random curves again", random_curve, lambda: random_views(generator, tables, 20)),
    ]
    for name, make_curve, make_views in phases:
        load_curves(schedule, generator, make_curve)
        start = schedule.cycle
        views = make_views()
        for view in views:
            schedule.add_view(view)
        schedule.idle(PILEUP_LATENCY + 8)
        dut._log.info("%s: %d views from cycle %d", name, len(views), start)

    # Refuse a stimulus that misses the cases it is meant to reach
    stats = schedule.stats
    assert all(stats.flags.values()), f"a flag was never set: {stats.flags}"
    assert all(count >= 10 for count in stats.sources.values()), f"replacement sources {stats.sources}"
    assert stats.row_end_repairs >= 10 and stats.row_start_repairs >= 10
    assert stats.clamp_low >= 10 and stats.clamp_high >= 10, (stats.clamp_low, stats.clamp_high)
    assert stats.fraction_top >= 10 and stats.largest_index >= 3 and stats.range_edge >= 3
    assert stats.largest_base >= 10 and stats.step_extremes == {STEP_MIN, STEP_MAX}
    assert stats.long_gaps >= 20 and stats.long_holds >= 10
    assert {"0", "1"} <= stats.short_last_columns, stats.short_last_columns

    await run_schedule(dut, schedule)


@cocotb.test()
async def pileup_repair_reset_in_traffic(dut):
    """Reset with items in pile-up and a pixel held in repair, then a view in the first cycle after."""
    generator = rng("reset")
    tables = Tables()
    schedule = Schedule("reset", tables)
    load_pixel_table(schedule, generator)
    load_curves(schedule, generator, random_curve)
    for round_index in range(4):
        for view in random_views(generator, tables, 3):
            schedule.add_view(view)
        cut = make_view(generator, tables, geometry=(8, 4), short=False, busy=True)
        cut.drain = 0
        segment = schedule.segments[-1]
        schedule.add_view(cut)

        # Drop the schedule back into the middle of the last view
        keep = 10 + 7 * round_index
        drop = len(cut.counts) + 2 - keep
        for _ in range(drop):
            schedule.valid.pop()
            schedule.item.pop()
            schedule.write.pop()
            schedule.reset.pop()
            segment.items.pop()
        schedule.start_reset(1 + round_index)
    for view in random_views(generator, tables, 4):
        schedule.add_view(view)
    observed = await run_schedule(dut, schedule)

    # Each reset must have cut items in pile-up and a pixel held in repair
    for segment in schedule.segments[:-1]:
        pileup = len(in_window(observed.pileup, segment.start, segment.end))
        repair = len(in_window(observed.repair, segment.start, segment.end))
        dut._log.info(
            "reset at cycle %d: %d items entered, %d left pile-up, %d left repair",
            segment.end,
            len(segment.items),
            pileup,
            repair,
        )
        assert pileup < len(segment.items) and repair < pileup, "the reset found nothing in flight"


def test_pcd_pileup_views():
    run_test(BENCH, MODULE, "pileup_repair_views", seed="pcd_pileup_views")


def test_pcd_pileup_reset_in_traffic():
    run_test(BENCH, MODULE, "pileup_repair_reset_in_traffic", seed="pcd_pileup_reset_in_traffic")
