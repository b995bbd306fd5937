"""Option selection unit tests."""

import time
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

from tb.runner import SimConfig, run_test
from tb.unit_bench import rng, start_bench

MODULE = Path(__file__).stem

SELECT = SimConfig(
    name="unit_pc_select",
    top="vhc_pc_select",
    rtl_files=(
        "vhc_pc_pkg.sv",
        "vhc_ram_1r1w.sv",
        "vhc_pc_select_cost.sv",
        "vhc_pc_select_ring.sv",
        "vhc_pc_select.sv",
    ),
    checkers=(
        "vhc_ram_1r1w_chk.sv",
        "vhc_pc_bind_common.sv",
        "vhc_pc_select_chk.sv",
        "vhc_pc_bind_select.sv",
        "vhc_pc_select_choice_proof_chk.sv",
        "vhc_pc_bind_select_choice_proof.sv",
        "vhc_pc_select_ring_proof_chk.sv",
        "vhc_pc_bind_select_ring_proof.sv",
    ),
)

# Bitstream constants of the specification
BLOCK_LEN = 16
NUM_K = 24
ESCAPE_Q = 16
VALUE_W = 24
SIDE_W = 8
RAW_LEN = 24
ESCAPE_LEN = ESCAPE_Q + VALUE_W
OPT_RAW = 24
OPT_ZERO = 25
COUNT_MASK = 0xFFFF

KIND_HEADER = 0
KIND_SAMPLE = 1
KIND_TRAILER = 2

# Rice 23 can never be the choice: while every m of a block is below 2^23, Rice 22 costs no more
# for any sample and wins the tie, and any larger m makes RAW cheaper than Rice 23.
REACHABLE_OPTIONS = set(range(NUM_K - 1)) | {OPT_RAW, OPT_ZERO}

# Every item leaves within the option latency budget plus two blocks queued ahead of it, counted
# from the cycle in which nothing it waits for is still missing
SELECT_LATENCY_MAX = 16
LATENCY_BOUND = SELECT_LATENCY_MAX + 2 * BLOCK_LEN
DRAIN_LIMIT = 4 * LATENCY_BOUND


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


CLOSE_FIELDS = (("unterminated", 1), ("overlong", 1), ("count", 16))
RESID_ITEM = Layout(
    [
        ("kind", 2),
        ("word", 32),
        ("side_same", 1),
        ("row_len", 12),
        ("force_raw", 1),
        ("block_pos", 4),
        ("close", 18),
    ]
)
SEL_ITEM = Layout(
    [
        ("kind", 2),
        ("word", 32),
        ("side_same", 1),
        ("block_first", 1),
        ("option", 5),
        ("block_short", 1),
        ("short_len", 4),
        ("block_side_same", 1),
        ("row_len", 12),
        ("close", 18),
    ]
)
CLOSE = Layout(list(CLOSE_FIELDS))


# Reference choice


def rice_length(mapped, k):
    quotient = mapped >> k
    return quotient + 1 + k if quotient < ESCAPE_Q else ESCAPE_LEN


def block_costs(mapped):
    """Cost of Rice 0 to 23, then RAW, in code order."""
    return [sum(rice_length(m, k) for m in mapped) for k in range(NUM_K)] + [RAW_LEN * len(mapped)]


def choose_option(mapped, side_same, force_raw):
    if force_raw:
        return OPT_RAW
    if all(m == 0 for m in mapped) and all(side_same):
        return OPT_ZERO
    costs = block_costs(mapped)
    return costs.index(min(costs))


# Stimulus


@dataclass
class View:
    header_word: int
    row_len: int
    force_raw: int
    mapped: list
    sides: list
    trailer_word: int
    unterminated: int
    overlong: int
    gaps: list  # idle cycles before the header, each sample and the trailer


class Stats:
    """What the expected stream exercises, so that a weak stimulus fails instead of passing."""

    def __init__(self):
        self.options = set()
        self.short_lens = set()
        self.empty_views = 0
        self.force_raw_blocks = 0
        self.forced_over_rice = 0
        self.ties = 0
        self.raw_ties = 0
        self.zero_blocked_by_side = 0
        self.longest_trailer_wait = 0


class Schedule:
    """Cycle-by-cycle input with the expected output items and the cycles they wait for."""

    def __init__(self, salt):
        self.garbage = rng(f"{salt}/garbage")
        self.valid = []
        self.data = []
        self.reset = []
        self.expected = []  # (item fields, index of the cycle it waits for)
        self.segments = [0]  # first expected item after each reset
        self.stats = Stats()

    def _idle(self, cycles, reset=False):
        for _ in range(cycles):
            self.valid.append(0)
            self.data.append(int(self.garbage.integers(0, 1 << 62)) << 8 | int(self.garbage.integers(0, 256)))
            self.reset.append(int(reset))

    def _item(self, fields):
        self.valid.append(1)
        self.data.append(RESID_ITEM.pack(fields))
        self.reset.append(0)
        return len(self.valid) - 1

    def _garbage_fields(self, *names):
        """Random values for the fields that an item of its kind does not use."""
        return {
            name: int(self.garbage.integers(0, 1 << RESID_ITEM.fields[name][1])) for name in names
        }

    def idle(self, cycles):
        self._idle(cycles)

    def apply_reset(self, cycles):
        self._idle(cycles, reset=True)
        self.segments.append(len(self.expected))

    def add_view(self, view):
        stats = self.stats
        count = len(view.mapped)
        if count == 0:
            stats.empty_views += 1

        # Header
        self._idle(view.gaps[0])
        cycle = self._item(
            {
                "kind": KIND_HEADER,
                "word": view.header_word,
                "row_len": view.row_len,
                "force_raw": view.force_raw,
                **self._garbage_fields("side_same", "block_pos", "close"),
            }
        )
        header = {"kind": KIND_HEADER, "word": view.header_word, "row_len": view.row_len}
        self.expected.append((header, cycle))

        # Side comparisons start from 0 at every view
        previous = 0
        same = []
        for side in view.sides:
            same.append(int(side == previous))
            previous = side

        # Samples, keeping the cycle of each one
        sample_cycles = []
        for index, (mapped, side) in enumerate(zip(view.mapped, view.sides)):
            self._idle(view.gaps[1 + index])
            sample_cycles.append(
                self._item(
                    {
                        "kind": KIND_SAMPLE,
                        "word": side << VALUE_W | mapped,
                        "side_same": same[index],
                        "block_pos": index % BLOCK_LEN,
                        **self._garbage_fields("row_len", "force_raw", "close"),
                    }
                )
            )

        # Trailer
        self._idle(view.gaps[-1])
        close = CLOSE.pack(
            {"unterminated": view.unterminated, "overlong": view.overlong, "count": count & COUNT_MASK}
        )
        trailer_cycle = self._item(
            {
                "kind": KIND_TRAILER,
                "word": view.trailer_word,
                "close": close,
                **self._garbage_fields("side_same", "row_len", "force_raw", "block_pos"),
            }
        )
        if count:
            stats.longest_trailer_wait = max(stats.longest_trailer_wait, view.gaps[-1])

        # Expected samples block by block, each waiting for the item that closes its block
        for start in range(0, count, BLOCK_LEN):
            end = min(start + BLOCK_LEN, count)
            mapped = view.mapped[start:end]
            block_same = same[start:end]
            short = end - start < BLOCK_LEN
            option = choose_option(mapped, block_same, view.force_raw)
            close_cycle = trailer_cycle if short else sample_cycles[end - 1]
            self._note_block(mapped, block_same, view.force_raw, option, short)
            for index in range(start, end):
                self.expected.append(
                    (
                        {
                            "kind": KIND_SAMPLE,
                            "word": view.sides[index] << VALUE_W | view.mapped[index],
                            "side_same": same[index],
                            "block_first": int(index == start),
                            "option": option,
                            "block_short": int(short),
                            "short_len": (end - start) if short else 0,
                            "block_side_same": int(all(block_same)),
                        },
                        close_cycle,
                    )
                )
        trailer = {"kind": KIND_TRAILER, "word": view.trailer_word, "close": close}
        self.expected.append((trailer, trailer_cycle))

    def _note_block(self, mapped, same, force_raw, option, short):
        stats = self.stats
        stats.options.add(option)
        if short:
            stats.short_lens.add(len(mapped))
        costs = block_costs(mapped)
        best = min(costs)
        if force_raw:
            stats.force_raw_blocks += 1
            stats.forced_over_rice += int(best < costs[OPT_RAW])
            return
        if all(m == 0 for m in mapped):
            stats.zero_blocked_by_side += int(not all(same))
            if all(same):
                return
        if costs.count(best) > 1:
            stats.ties += 1
            stats.raw_ties += int(costs[OPT_RAW] == best)


def block_data(generator, kind, length):
    """Mapped residuals of one block of a data class."""
    if kind == "zero":
        return [0] * length
    if kind == "raw":
        return generator.integers(0, 1 << VALUE_W, length).tolist()
    if kind == "small":
        return generator.integers(0, 4, length).tolist()
    if kind == "escape":
        values = [0] * length
        values[int(generator.integers(0, length))] = int(generator.integers(ESCAPE_Q, 1 << VALUE_W))
        return values
    if kind.startswith("rice"):
        k = int(kind[len("rice") :])
        return generator.integers(1 << k, 2 << k, length).tolist()
    # Log-uniform mixture
    bits = generator.integers(0, VALUE_W + 1, length)
    return [int(generator.integers(0, 1 << int(b))) if b else 0 for b in bits]


def block_kinds(generator):
    kinds = ["zero", "raw", "small", "escape", "mixed"] + [f"rice{k}" for k in range(NUM_K)]
    return kinds[int(generator.integers(0, len(kinds)))]


def sides_for(generator, length, style):
    if style == "constant":
        return [0] * length
    if style == "offset":
        return [0x20] * length
    if style == "sparse":
        sides = []
        side = 0
        for _ in range(length):
            if generator.random() < 0.05:
                side = int(generator.integers(0, 1 << SIDE_W))
            sides.append(side)
        return sides
    return generator.integers(0, 1 << SIDE_W, length).tolist()


def random_view(generator, count, gap_mean, trailer_gap=None, force_raw=None):
    mapped = []
    while len(mapped) < count:
        mapped += block_data(generator, block_kinds(generator), min(BLOCK_LEN, count - len(mapped)))
    style = ["constant", "constant", "offset", "sparse", "random"][int(generator.integers(0, 5))]
    gaps = [0] * (count + 2)
    if gap_mean:
        gaps = (generator.geometric(1.0 / (1.0 + gap_mean), count + 2) - 1).tolist()
    if trailer_gap is not None:
        gaps[-1] = trailer_gap
    return View(
        header_word=int(generator.integers(0, 1 << 32)),
        row_len=int(generator.integers(2, 1 << 12)),
        force_raw=int(generator.random() < 0.1) if force_raw is None else force_raw,
        mapped=mapped,
        sides=sides_for(generator, count, style),
        trailer_word=int(generator.integers(0, 1 << 32)),
        unterminated=int(generator.random() < 0.2),
        overlong=int(generator.random() < 0.1),
        gaps=gaps,
    )


def view_of(generator, values, sides=None, force_raw=0, gap=0):
    count = len(values)
    return View(
        header_word=int(generator.integers(0, 1 << 32)),
        row_len=128,
        force_raw=force_raw,
        mapped=list(values),
        sides=list(sides) if sides is not None else [0] * count,
        trailer_word=int(generator.integers(0, 1 << 32)),
        unterminated=0,
        overlong=0,
        gaps=[gap] * (count + 2),
    )


def directed_views(generator):
    """Worked examples of the specification, ties and every reachable option in a full block."""
    views = [
        # Rice 1 and Rice 2 tie at 15 bits
        view_of(generator, [10, 4, 1, 0]),
        # Rice 0 with an escape on the last sample
        view_of(generator, [0] * 15 + [2000]),
        view_of(generator, []),
        # ZERO block, then a short block with a side change
        view_of(generator, [0] * 17, sides=[0] * 16 + [0x20]),
        # Zeros with one side change are not ZERO
        view_of(generator, [0] * 16, sides=[0] * 8 + [1] * 8),
        # RAW ties Rice 21 and Rice 22 and loses to the lower code
        view_of(generator, [1 << 22] * 16),
        # FORCE_RAW over zeros and over cheap Rice data
        view_of(generator, [0] * 16, force_raw=1),
        view_of(generator, [1] * 20, force_raw=1),
    ]
    for k in range(NUM_K):
        views.append(view_of(generator, generator.integers(1 << k, 2 << k, BLOCK_LEN).tolist()))
    views.append(view_of(generator, generator.integers(0, 1 << VALUE_W, BLOCK_LEN).tolist()))
    for length in range(1, BLOCK_LEN):
        views.append(view_of(generator, generator.integers(0, 64, length).tolist(), gap=1))
    return views


# Bench


BENCH_INPUTS = ("predict_select_valid", "predict_select_item")
RESET_LOW_OUTPUTS = ("select_code_valid",)


async def drive(dut, schedule):
    """Drive the schedule at falling edges, then idle until every expected item has left."""
    valid_in = dut.predict_select_valid
    item_in = dut.predict_select_item
    rst_n = dut.rst_n
    valid_out = dut.select_code_valid
    item_out = dut.select_code_item
    falling = FallingEdge(dut.clk)

    seen = []  # (cycle, item word)
    level_valid = None
    level_reset = 0
    started = time.monotonic()
    cycles = len(schedule.valid)
    total = len(schedule.expected)
    cycle = 0
    while cycle < cycles + DRAIN_LIMIT:
        await falling
        if valid_out.value:
            if cycle and schedule.reset[min(cycle, cycles) - 1]:
                raise AssertionError(f"cycle {cycle}: select_code_valid high in reset")
            seen.append((cycle, item_out.value.to_unsigned()))
        if cycle < cycles:
            reset = schedule.reset[cycle]
            if reset != level_reset:
                rst_n.value = 1 - reset
                level_reset = reset
            valid = schedule.valid[cycle]
            if valid != level_valid:
                valid_in.value = valid
                level_valid = valid
            item_in.value = schedule.data[cycle]
        elif cycle == cycles:
            valid_in.value = 0
        elif len(seen) >= total and cycle > cycles + LATENCY_BOUND:
            break
        if cycle and cycle % 20_000 == 0:
            elapsed = time.monotonic() - started
            dut._log.info("cycle %d of %d, %d items out, %.1f s", cycle, cycles, len(seen), elapsed)
        cycle += 1
    dut._log.info("drove %d cycles, %d items out in %.1f s", cycle, len(seen), time.monotonic() - started)
    return seen


def describe(fields):
    return " ".join(f"{name}={value:#x}" for name, value in fields.items())


def check_items(expected, seen, strict_prefix=False):
    """Compare every field and the order; with strict_prefix the output may stop early."""
    failures = []
    if len(seen) > len(expected) or (not strict_prefix and len(seen) != len(expected)):
        failures.append(f"{len(seen)} items out, expected {len(expected)}")
    for index, ((fields, _), (cycle, word)) in enumerate(zip(expected, seen)):
        want = SEL_ITEM.unpack(SEL_ITEM.pack(fields))
        got = SEL_ITEM.unpack(word)
        if got != want:
            failures.append(f"item {index} at cycle {cycle}: got {describe(got)}, expected {describe(want)}")
            if len(failures) > 10:
                break
    return failures


def check_timing(log, expected, seen, name):
    """A sample never leaves before the item that closes its block, and nothing waits too long."""
    failures = []
    ready = 0
    worst = {KIND_HEADER: 0, KIND_SAMPLE: 0, KIND_TRAILER: 0}
    for index, ((fields, wait_cycle), (cycle, _)) in enumerate(zip(expected, seen)):
        if cycle <= wait_cycle:
            failures.append(f"{name} item {index} left at cycle {cycle}, before its close at {wait_cycle}")
        ready = max(ready, wait_cycle)
        latency = cycle - ready
        worst[fields["kind"]] = max(worst[fields["kind"]], latency)
        if latency > LATENCY_BOUND:
            failures.append(f"{name} item {index} left {latency} cycles after it was ready")
        if len(failures) > 10:
            break
    log.info(
        "%s: worst latency from ready: header %d, sample %d (from its block's close), trailer %d cycles",
        name,
        worst[KIND_HEADER],
        worst[KIND_SAMPLE],
        worst[KIND_TRAILER],
    )
    return failures


def check_run(log, schedule, seen, name):
    failures = check_items(schedule.expected, seen)
    if not failures:
        failures += check_timing(log, schedule.expected, seen, name)
    return failures


def report_stats(log, stats):
    log.info(
        "options %s, short lengths %s, %d empty views, %d forced RAW blocks (%d over a cheaper Rice), "
        "%d ties (%d with RAW), %d zero blocks with a side change, longest trailer wait %d",
        sorted(stats.options),
        sorted(stats.short_lens),
        stats.empty_views,
        stats.force_raw_blocks,
        stats.forced_over_rice,
        stats.ties,
        stats.raw_ties,
        stats.zero_blocked_by_side,
        stats.longest_trailer_wait,
    )


@cocotb.test()
async def select_random_views(dut):
    """Directed and random views with random gaps and trailers held back for thousands of cycles."""
    generator = rng("views")
    schedule = Schedule("views")
    for view in directed_views(generator):
        schedule.add_view(view)
    for index in range(500):
        counts = [0, 1, 2, 3, 7, 15, 16, 17, 31, 32, 33, 48, int(generator.integers(1, 80))]
        count = int(generator.choice(counts))
        trailer_gap = int(generator.integers(2000, 4000)) if index % 100 == 50 else None
        gap_mean = [0.0, 0.3, 2.0][index % 3]
        schedule.add_view(random_view(generator, count, gap_mean, trailer_gap))
    schedule.idle(10)

    stats = schedule.stats
    report_stats(dut._log, stats)
    missing = sorted(REACHABLE_OPTIONS - stats.options)
    assert not missing, f"options never chosen: {missing}"
    assert stats.short_lens == set(range(1, BLOCK_LEN)), f"short lengths covered: {sorted(stats.short_lens)}"
    assert stats.empty_views, "no view without samples"
    assert stats.forced_over_rice, "FORCE_RAW never overrides a cheaper Rice option"
    assert stats.zero_blocked_by_side, "no zero block with a side change"
    assert stats.ties and stats.raw_ties, "stimulus has no tie"
    assert stats.longest_trailer_wait >= 2000, "no trailer held back"
    dut._log.info("%d items over %d cycles", len(schedule.expected), len(schedule.valid))

    await start_bench(dut, BENCH_INPUTS, RESET_LOW_OUTPUTS)
    seen = await drive(dut, schedule)
    failures = check_run(dut._log, schedule, seen, "random views")
    assert not failures, "\n".join(failures)


@cocotb.test()
async def select_full_rate(dut):
    """One item a cycle, with blocks waiting at the head while short views pile up behind them."""
    generator = rng("full_rate")
    schedule = Schedule("full_rate")
    for length in (BLOCK_LEN - 1, BLOCK_LEN, 2 * BLOCK_LEN - 1):
        # A held-back trailer, then one-sample views back to back
        schedule.add_view(random_view(generator, length, 0.0, trailer_gap=3000))
        for _ in range(40):
            schedule.add_view(random_view(generator, 1, 0.0))
        for _ in range(20):
            schedule.add_view(random_view(generator, int(generator.integers(0, 4)), 0.0))
    for _ in range(200):
        schedule.add_view(random_view(generator, int(generator.integers(0, 40)), 0.0))
    schedule.idle(10)
    report_stats(dut._log, schedule.stats)
    dut._log.info("%d items over %d cycles", len(schedule.expected), len(schedule.valid))

    await start_bench(dut, BENCH_INPUTS, RESET_LOW_OUTPUTS)
    seen = await drive(dut, schedule)
    failures = check_run(dut._log, schedule, seen, "full rate")
    assert not failures, "\n".join(failures)


@cocotb.test()
async def select_reset_in_traffic(dut):
    """Reset with blocks waiting and items in flight, then a header in the first cycle after."""
    generator = rng("reset")
    schedule = Schedule("reset")
    for round_index in range(4):
        for _ in range(3):
            schedule.add_view(random_view(generator, int(generator.integers(0, 40)), 0.5))
        # Cut a view short: its remaining items are never sent
        view = random_view(generator, 20 + 7 * round_index, 0.0)
        cut = 5 + 6 * round_index
        partial = Schedule("unused")
        partial.add_view(view)
        sent = [index for index, valid in enumerate(partial.valid) if valid][: cut + 1]
        for index in range(sent[-1] + 1):
            schedule.valid.append(partial.valid[index])
            schedule.data.append(partial.data[index])
            schedule.reset.append(0)
        schedule.expected += partial.expected
        schedule.apply_reset(3)
    for _ in range(5):
        view = random_view(generator, int(generator.integers(0, 40)), 0.5)
        view.gaps[0] = 0
        schedule.add_view(view)
    schedule.idle(10)

    await start_bench(dut, BENCH_INPUTS, RESET_LOW_OUTPUTS)
    seen = await drive(dut, schedule)

    # Items of a cut view may leave before the reset or not at all, and nothing older leaves after it
    reset_cycles = [cycle for cycle, reset in enumerate(schedule.reset) if reset]
    bounds = sorted({cycle + 1 for cycle in reset_cycles if cycle - 1 not in reset_cycles})
    failures = []
    segment_starts = schedule.segments + [len(schedule.expected)]
    edges = [0] + bounds + [len(schedule.valid) + DRAIN_LIMIT]
    for segment in range(len(segment_starts) - 1):
        expected = schedule.expected[segment_starts[segment] : segment_starts[segment + 1]]
        outputs = [entry for entry in seen if edges[segment] <= entry[0] < edges[segment + 1]]
        last = segment == len(segment_starts) - 2
        failures += check_items(expected, outputs, strict_prefix=not last)
        if last:
            failures += check_timing(dut._log, expected, outputs, "after the last reset")
    dut._log.info("%d resets, %d items out", len(bounds), len(seen))
    assert not failures, "\n".join(failures)


def test_pc_select_random_views():
    run_test(SELECT, MODULE, "select_random_views", seed="select_random_views")


def test_pc_select_full_rate():
    run_test(SELECT, MODULE, "select_full_rate", seed="select_full_rate")


def test_pc_select_reset_in_traffic():
    run_test(SELECT, MODULE, "select_reset_in_traffic", seed="select_reset_in_traffic")
