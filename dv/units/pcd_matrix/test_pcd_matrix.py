"""Photon-counting matrix unit tests."""

from collections import deque
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

from tb.runner import SimConfig, run_test
from tb.unit_bench import rng, start_bench

MODULE = Path(__file__).stem

MATRIX = SimConfig(
    name="unit_pcd_matrix",
    top="vhc_pcd_matrix",
    rtl_files=("vhc_pcd_pkg.sv", "vhc_mul2.sv", "vhc_pcd_matrix_row.sv", "vhc_pcd_matrix.sv"),
    checkers=("vhc_pcd_matrix_chk.sv", "vhc_pcd_bind_matrix.sv"),
)

# Formats of the specification
THRESHOLDS = 4
CP_W = 29
SUM_W = 31
COEF_W = 16
COEF_ONE = 1 << 14
Y_W = 24
Y_SHIFT = 21
Y_MAX = (1 << (Y_W - 1)) - 1
Y_MIN = -(1 << (Y_W - 1))
CP_FRAC = 11
FLAG_CLIPPED = 7
FLAG_NO_CAL = 8
SETS = 2

KIND_HEADER = 0
KIND_PIXEL = 1
KIND_TRAILER = 2

# A fixed latency longer than this is a failure
LATENCY_LIMIT = 16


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


CONTEXT = Layout(
    [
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
)
STENCIL_ITEM = Layout(
    [
        ("view", CONTEXT.width),
        ("flags", 16),
        ("raw_count", 16),
        ("cp", THRESHOLDS * CP_W),
        ("sum", THRESHOLDS * SUM_W),
        ("data", 64),
    ]
)
OUT_ITEM = Layout(
    [
        ("view", CONTEXT.width),
        ("flags", 16),
        ("raw_count", 16),
        ("y", THRESHOLDS * Y_W),
        ("data", 64),
    ]
)


def pack_lanes(values, width):
    """Pack a list with element 0 in the low bits."""
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def unpack_signed(word, width, count):
    lanes = []
    for index in range(count):
        value = (word >> (index * width)) & ((1 << width) - 1)
        lanes.append(value - (1 << width) if value >> (width - 1) else value)
    return lanes


def pack_coef_set(m, k):
    """A coefficient set: M[b][i] at word 4 b + i, K[b][i] at word 16 + 4 b + i."""
    words = [m[b][i] for b in range(THRESHOLDS) for i in range(THRESHOLDS)]
    words += [k[b][i] for b in range(THRESHOLDS) for i in range(THRESHOLDS)]
    return pack_lanes(words, COEF_W)


# Reference arithmetic


def reference(cp, sums, m, k):
    """y_b = sat24((A_b + 2^20) >> 21) with A_b = sum M[b][i] C'_i - sum K[b][i] S_i."""
    y = []
    clipped = False
    for b in range(THRESHOLDS):
        total = sum(m[b][i] * cp[i] for i in range(THRESHOLDS))
        total -= sum(k[b][i] * sums[i] for i in range(THRESHOLDS))
        value = (total + (1 << (Y_SHIFT - 1))) >> Y_SHIFT
        if value > Y_MAX or value < Y_MIN:
            clipped = True
            value = min(max(value, Y_MIN), Y_MAX)
        y.append(value)
    return y, clipped


def identity():
    m = [[COEF_ONE if b == i else 0 for i in range(THRESHOLDS)] for b in range(THRESHOLDS)]
    k = [[0] * THRESHOLDS for _ in range(THRESHOLDS)]
    return m, k


# Stimulus


def random_matrix(gen, style):
    """A 4x4 coefficient matrix of a given style."""
    low, high = -(1 << (COEF_W - 1)), (1 << (COEF_W - 1)) - 1
    if style == "extreme":
        return [[int(gen.choice([low, high, 0, -1, 1])) for _ in range(THRESHOLDS)] for _ in range(THRESHOLDS)]
    if style == "near_identity":
        matrix = [[int(gen.integers(-1500, 1500)) for _ in range(THRESHOLDS)] for _ in range(THRESHOLDS)]
        for b in range(THRESHOLDS):
            matrix[b][b] = COEF_ONE + int(gen.integers(-2000, 2000))
        return matrix
    return [[int(gen.integers(low, high + 1)) for _ in range(THRESHOLDS)] for _ in range(THRESHOLDS)]


def random_counts(gen):
    """C' and S values: small, typical, full range or corner values."""
    style = gen.choice(["small", "typical", "full", "corner"], p=[0.2, 0.4, 0.3, 0.1])
    if style == "small":
        cp = [int(gen.integers(0, 1 << 14)) for _ in range(THRESHOLDS)]
        sums = [int(gen.integers(0, 1 << 16)) for _ in range(THRESHOLDS)]
    elif style == "typical":
        counts = sorted((int(gen.integers(0, 3000)) for _ in range(THRESHOLDS)), reverse=True)
        cp = [(count << CP_FRAC) + int(gen.integers(0, 1 << CP_FRAC)) for count in counts]
        sums = [min(4 * value + int(gen.integers(-5000, 5000)), (1 << SUM_W) - 1) for value in cp]
        sums = [max(value, 0) for value in sums]
    elif style == "full":
        cp = [int(gen.integers(0, 1 << CP_W)) for _ in range(THRESHOLDS)]
        sums = [int(gen.integers(0, 1 << SUM_W)) for _ in range(THRESHOLDS)]
    else:
        cp = [int(gen.choice([0, 1, (1 << CP_W) - 1, 1 << (CP_W - 1)])) for _ in range(THRESHOLDS)]
        sums = [int(gen.choice([0, 1, (1 << SUM_W) - 1, 1 << (SUM_W - 1)])) for _ in range(THRESHOLDS)]
    return cp, sums


class MatrixBench:
    """Drives items at falling edges and checks each output against the reference arithmetic."""

    def __init__(self, dut, gen):
        self.dut = dut
        self.gen = gen
        self.cycle = 0
        self.expected = deque()
        self.coef_sets = [identity(), identity()]
        self.latency = None
        self.checked = 0
        self.clip_high = 0
        self.clip_low = 0
        self.no_cal = 0
        self.row = 0
        self.column = 0

    def load_coefs(self, coef_sets):
        self.coef_sets = coef_sets
        word = 0
        for set_index, (m, k) in enumerate(coef_sets):
            word |= pack_coef_set(m, k) << (set_index * 2 * THRESHOLDS * THRESHOLDS * COEF_W)
        self.dut.table_matrix_coefs.value = word

    def make_item(self, kind, set_index, no_cal, cp=None, sums=None):
        gen = self.gen
        view = {
            "kind": kind,
            "set": set_index,
            "no_cal": int(no_cal),
            "row_len": int(gen.integers(2, 1 << 16)),
            "num_rows": int(gen.integers(1, 1 << 16)),
            "row": self.row,
            "column": self.column,
            "index": int(gen.integers(0, 1 << 16)),
            "status": int(gen.integers(0, 1 << 8)),
        }
        self.column = (self.column + 1) & 0xFFFF
        flags = int(gen.integers(0, 1 << 16)) & ~(1 << FLAG_CLIPPED)
        if no_cal:
            flags |= 1 << FLAG_NO_CAL
        if cp is None:
            cp, sums = random_counts(gen)
        item = {
            "view": CONTEXT.pack(view),
            "flags": flags,
            "raw_count": int(gen.integers(0, 1 << 16)),
            "cp": pack_lanes(cp, CP_W),
            "sum": pack_lanes(sums, SUM_W),
            "data": int(gen.integers(0, 1 << 63)) * 2 + int(gen.integers(0, 2)),
        }
        expect = {"item": item, "kind": kind, "cycle": self.cycle}
        if kind == KIND_PIXEL:
            m, k = identity() if no_cal else self.coef_sets[set_index]
            y, clipped = reference(cp, sums, m, k)
            expect["y"] = y
            expect["clipped"] = clipped
        return item, expect

    async def step(self, item=None, expect=None):
        """Check the outputs of this cycle, then offer an item (or none) for its edge."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.check_outputs()
        if item is None:
            dut.stencil_matrix_valid.value = 0
            dut.stencil_matrix_item.value = STENCIL_ITEM.pack(
                {"cp": int(self.gen.integers(0, 1 << 60)), "data": int(self.gen.integers(0, 1 << 62))}
            )
        else:
            dut.stencil_matrix_valid.value = 1
            dut.stencil_matrix_item.value = STENCIL_ITEM.pack(item)
            self.expected.append(expect)
        self.cycle += 1

    def check_outputs(self):
        dut = self.dut
        valid = int(dut.matrix_egress_valid.value)
        event = int(dut.matrix_ctrl_event_clipped.value)
        if not valid:
            assert not event, f"cycle {self.cycle}: clip event without an output"
            if self.expected:
                waited = self.cycle - self.expected[0]["cycle"]
                assert waited <= LATENCY_LIMIT, f"cycle {self.cycle}: an item waits {waited} cycles"
            return
        assert self.expected, f"cycle {self.cycle}: output with no item in flight"
        expect = self.expected.popleft()
        latency = self.cycle - expect["cycle"]
        if self.latency is None:
            self.latency = latency
            self.dut._log.info("matrix latency %d cycles", latency)
        assert latency == self.latency, f"cycle {self.cycle}: latency {latency}, earlier {self.latency}"

        out = OUT_ITEM.unpack(dut.matrix_egress_item.value.to_unsigned())
        item = expect["item"]
        assert out["view"] == item["view"], f"cycle {self.cycle}: view context changed"
        assert out["data"] == item["data"], f"cycle {self.cycle}: data word changed"
        if expect["kind"] != KIND_PIXEL:
            assert not event, f"cycle {self.cycle}: clip event on a header or trailer"
            self.checked += 1
            return

        y = unpack_signed(out["y"], Y_W, THRESHOLDS)
        assert y == expect["y"], f"cycle {self.cycle}: y {y}, expected {expect['y']}"
        assert out["raw_count"] == item["raw_count"], f"cycle {self.cycle}: raw count changed"
        expected_flags = item["flags"] | (int(expect["clipped"]) << FLAG_CLIPPED)
        assert out["flags"] == expected_flags, (
            f"cycle {self.cycle}: flags {out['flags']:#06x}, expected {expected_flags:#06x}"
        )
        assert event == int(expect["clipped"]), f"cycle {self.cycle}: clip event {event}"
        self.checked += 1
        self.clip_high += any(value == Y_MAX for value in y) and expect["clipped"]
        self.clip_low += any(value == Y_MIN for value in y) and expect["clipped"]
        self.no_cal += CONTEXT.unpack(item["view"])["no_cal"]

    async def drain(self):
        for _ in range(LATENCY_LIMIT + 2):
            await self.step()
        assert not self.expected, f"{len(self.expected)} items never left"

    async def random_phase(self, items, density):
        """Send items of both sets with gaps, headers and trailers among the pixels."""
        gen = self.gen
        sent = 0
        while sent < items:
            if gen.random() >= density:
                await self.step()
                continue
            draw = gen.random()
            kind = KIND_HEADER if draw < 0.04 else KIND_TRAILER if draw < 0.08 else KIND_PIXEL
            item, expect = self.make_item(kind, int(gen.integers(0, SETS)), gen.random() < 0.15)
            await self.step(item, expect)
            sent += 1


async def matrix_start(dut, salt):
    await start_bench(
        dut,
        ("stencil_matrix_valid", "stencil_matrix_item", "table_matrix_coefs"),
        ("matrix_egress_valid", "matrix_ctrl_event_clipped"),
    )
    bench = MatrixBench(dut, rng(salt))
    bench.load_coefs([identity(), identity()])
    return bench


@cocotb.test()
async def matrix_random(dut):
    """Random coefficients and counts of both sets, with gaps, against the reference."""
    bench = await matrix_start(dut, "random")
    styles = ["random", "extreme", "near_identity"]
    for phase in range(12):
        gen = bench.gen
        coef_sets = [
            (random_matrix(gen, styles[(phase + s) % 3]), random_matrix(gen, styles[(phase + 2 * s) % 3]))
            for s in range(SETS)
        ]
        bench.load_coefs(coef_sets)
        density = [1.0, 0.8, 0.4][phase % 3]
        await bench.random_phase(500, density)
        dut._log.info("matrix_random: phase %d done, %d items checked", phase, bench.checked)
        await bench.drain()
    dut._log.info(
        "matrix_random: %d items, %d clipped high, %d clipped low, %d without calibration",
        bench.checked,
        bench.clip_high,
        bench.clip_low,
        bench.no_cal,
    )
    assert bench.checked == 6000
    assert bench.clip_high > 50 and bench.clip_low > 50 and bench.no_cal > 300


def uniform(value):
    return [[value] * THRESHOLDS for _ in range(THRESHOLDS)]


def edge_values(m, k, through_sum):
    """Equal inputs around the smallest one whose result the reference limits."""
    width = SUM_W if through_sum else CP_W

    def clips(value):
        cp = [0 if through_sum else value] * THRESHOLDS
        sums = [value if through_sum else 0] * THRESHOLDS
        return reference(cp, sums, m, k)[1]

    low, high = 0, (1 << width) - 1
    assert not clips(low) and clips(high)
    while high - low > 1:
        middle = (low + high) // 2
        if clips(middle):
            high = middle
        else:
            low = middle
    return [high + delta for delta in range(-3, 4)]


@cocotb.test()
async def matrix_limits(dut):
    """Identity gives 16 C, and y lands just inside and just past both limits."""
    bench = await matrix_start(dut, "limits")
    gen = bench.gen
    zero = uniform(0)

    # Identity through the coefficients and through NO_CAL
    bench.load_coefs([identity(), identity()])
    for count in [0, 1, 2, 1000, 65534, 65535]:
        cp = [count << CP_FRAC] * THRESHOLDS
        sums = [int(gen.integers(0, 1 << SUM_W)) for _ in range(THRESHOLDS)]
        for set_index in range(SETS):
            for no_cal in (False, True):
                item, expect = bench.make_item(KIND_PIXEL, set_index, no_cal, cp, sums)
                assert expect["y"] == [16 * count] * THRESHOLDS
                await bench.step(item, expect)
    await bench.drain()

    # Cross both limits through M with the largest coefficients of either sign
    high, low = (1 << (COEF_W - 1)) - 1, -(1 << (COEF_W - 1))
    bench.load_coefs([(uniform(high), zero), (uniform(low), zero)])
    cases = [(0, value, 0) for value in edge_values(uniform(high), zero, False)]
    cases += [(1, value, 0) for value in edge_values(uniform(low), zero, False)]

    # Cross both limits through K, where the sum enters with a minus sign
    cases_k = [(0, 0, value) for value in edge_values(zero, uniform(low), True)]
    cases_k += [(1, 0, value) for value in edge_values(zero, uniform(high), True)]
    outcomes = set()
    for set_index, cp_value, _ in cases:
        item, expect = bench.make_item(KIND_PIXEL, set_index, False, [cp_value] * THRESHOLDS, [0] * THRESHOLDS)
        outcomes.add((set_index, expect["clipped"]))
        await bench.step(item, expect)
    await bench.drain()
    bench.load_coefs([(zero, uniform(low)), (zero, uniform(high))])
    for set_index, _, sum_value in cases_k:
        item, expect = bench.make_item(KIND_PIXEL, set_index, False, [0] * THRESHOLDS, [sum_value] * THRESHOLDS)
        outcomes.add((set_index + 2, expect["clipped"]))
        await bench.step(item, expect)
    await bench.drain()

    # Every group of cases must fall on both sides of its limit
    assert len(outcomes) == 8, f"limit cases do not straddle every limit: {sorted(outcomes)}"
    dut._log.info(
        "matrix_limits: %d items, %d clipped high, %d clipped low", bench.checked, bench.clip_high, bench.clip_low
    )
    assert bench.clip_high >= 6 and bench.clip_low >= 6


@cocotb.test()
async def matrix_reset_in_traffic(dut):
    """Reset in mid-traffic drops every item in flight, and the first item after it is served."""
    bench = await matrix_start(dut, "reset")
    gen = bench.gen
    for round_index in range(4):
        bench.load_coefs([(random_matrix(gen, "random"), random_matrix(gen, "random")) for _ in range(SETS)])
        await bench.random_phase(int(gen.integers(3, 40)), 0.9)
        dut._log.info("matrix_reset_in_traffic: reset with %d items in flight", len(bench.expected))
        dut.rst_n.value = 0
        for _ in range(2):
            await FallingEdge(dut.clk)
            assert int(dut.matrix_egress_valid.value) == 0, "output valid in reset"
            assert int(dut.matrix_ctrl_event_clipped.value) == 0, "clip event in reset"
            bench.cycle += 1
        bench.expected.clear()
        dut.rst_n.value = 1
        dut.stencil_matrix_valid.value = 0
        item, expect = bench.make_item(KIND_PIXEL, round_index % SETS, False)
        await bench.step(item, expect)
        await bench.drain()
    assert bench.checked >= 4


# pytest entry points


def test_matrix_random():
    run_test(MATRIX, MODULE, "matrix_random", seed="pcd_matrix_random")


def test_matrix_limits():
    run_test(MATRIX, MODULE, "matrix_limits", seed="pcd_matrix_limits")


def test_matrix_reset_in_traffic():
    run_test(MATRIX, MODULE, "matrix_reset_in_traffic", seed="pcd_matrix_reset")
