"""Photon-counting output FIFO and stream unit tests."""

from __future__ import annotations

import collections
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from tb.runner import SimConfig, run_test
from tb.unit_bench import rng, start_bench

MODULE = Path(__file__).stem

EGRESS = SimConfig(
    name="unit_pcd_egress",
    top="vhc_pcd_egress",
    rtl_files=("vhc_pcd_pkg.sv", "vhc_ram_sp.sv", "vhc_ram_1r1w.sv", "vhc_fifo.sv", "vhc_pcd_egress.sv"),
    checkers=(
        "vhc_ram_sp_chk.sv",
        "vhc_ram_1r1w_chk.sv",
        "vhc_fifo_chk.sv",
        "vhc_bind_common.sv",
        "vhc_pcd_egress_chk.sv",
        "vhc_pcd_bind_egress.sv",
    ),
)

# Interface constants of the specification
OUT_FIFO_DEPTH = 512
KIND_HEADER = 0
KIND_PIXEL = 1
KIND_TRAILER = 2

# Matrix item fields, most significant first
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
    ("flags", 16),
    ("raw_count", 16),
    ("y3", 24),
    ("y2", 24),
    ("y1", 24),
    ("y0", 24),
    ("data", 64),
)


def pack_item(fields: dict[str, int]) -> int:
    value = 0
    for name, width in ITEM_FIELDS:
        field_value = fields.get(name, 0)
        assert 0 <= field_value < (1 << width), f"{name}={field_value} does not fit {width} bits"
        value = (value << width) | field_value
    return value


def header_beat(fields, table_id):
    """Output header beat from the Output stream field table."""
    return fields["data"] | (fields["row_len"] << 64) | (fields["num_rows"] << 80) | (table_id << 96)


def pixel_beat(fields):
    beat = 0
    for b in range(4):
        beat |= fields[f"y{b}"] << (24 * b)
    return beat | (fields["raw_count"] << 96) | (fields["flags"] << 112)


def trailer_beat(fields, view):
    pixels = fields["data"] & 0xFFFF_FFFF
    dropped = fields["data"] >> 32
    return fields["status"] | (pixels << 32) | (dropped << 64) | (view << 96)


class ItemSource:
    """Views of random length with random fields, one item at a time."""

    def __init__(self, rand):
        self.rand = rand
        self.pending = collections.deque()

    def refill(self):
        rand = self.rand
        common = {
            "set": int(rand.integers(0, 2)),
            "no_cal": int(rand.integers(0, 2)),
            "row_len": int(rand.integers(2, 1 << 16)),
            "num_rows": int(rand.integers(1, 1 << 16)),
        }
        word = (int(rand.integers(0, 1 << 32)) << 32) | int(rand.integers(0, 1 << 32))
        header = common | {"kind": KIND_HEADER, "data": word}
        self.pending.append(header)
        pixels = int(rand.integers(0, 24)) if rand.random() < 0.9 else 0
        for index in range(pixels):
            pixel = common | {
                "kind": KIND_PIXEL,
                "index": index,
                "flags": int(rand.integers(0, 1 << 9)),
                "raw_count": int(rand.integers(0, 1 << 16)),
                "data": int(rand.integers(0, 1 << 63)),
            }
            for b in range(4):
                pixel[f"y{b}"] = int(rand.integers(0, 1 << 24))
            self.pending.append(pixel)
        trailer = common | {
            "kind": KIND_TRAILER,
            "status": int(rand.integers(0, 1 << 6)),
            "data": (int(rand.integers(0, 1 << 32)) << 32) | pixels,
        }
        self.pending.append(trailer)

    def next(self):
        if not self.pending:
            self.refill()
        return self.pending.popleft()


class EgressBench:
    def __init__(self, dut, salt):
        self.dut = dut
        self.rand = rng(salt)
        self.source = ItemSource(self.rand)
        self.expected = collections.deque()
        self.view = 0
        self.credits = OUT_FIFO_DEPTH
        self.sent = 0
        self.received = 0
        self.credit_due = 0
        self.view_out_due = 0
        self.peak = 0
        self.cycle = 0

    async def start(self):
        inputs = ("matrix_egress_valid", "matrix_egress_item", "table_egress_table_id", "m_axis_tready")
        quiet = ("m_axis_tvalid", "m_axis_tuser", "m_axis_tlast", "egress_stencil_credit")
        await start_bench(self.dut, inputs, quiet)

    async def step(self, send_rate, ready_rate):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1

        # Check the credit and event of the last handshake
        credit = int(dut.egress_stencil_credit.value)
        view_out = int(dut.egress_ctrl_event_view_out.value)
        assert credit == self.credit_due, f"cycle {self.cycle}: credit {credit}, expected {self.credit_due}"
        assert view_out == self.view_out_due, f"cycle {self.cycle}: view_out {view_out}"
        self.credits += credit

        # Offer an item while the credits allow
        send = self.credits > 0 and self.rand.random() < send_rate
        table_ids = [int(self.rand.integers(0, 1 << 32)) for _ in range(2)]
        dut.table_egress_table_id.value = (table_ids[1] << 32) | table_ids[0]
        if send:
            fields = self.source.next()
            kind = fields["kind"]
            if kind == KIND_HEADER:
                self.view = fields["data"] & 0xFFFF_FFFF
                beat = header_beat(fields, table_ids[fields["set"]])
            elif kind == KIND_PIXEL:
                beat = pixel_beat(fields)
            else:
                beat = trailer_beat(fields, self.view)
            self.expected.append((beat, int(kind == KIND_HEADER), int(kind == KIND_TRAILER)))
            dut.matrix_egress_item.value = pack_item(fields)
            self.credits -= 1
            self.sent += 1
        dut.matrix_egress_valid.value = int(send)
        self.peak = max(self.peak, OUT_FIFO_DEPTH - self.credits)
        ready = int(self.rand.random() < ready_rate)
        dut.m_axis_tready.value = ready

        # Take the handshake of this cycle
        await ReadOnly()
        valid = int(dut.m_axis_tvalid.value)
        self.credit_due = 0
        self.view_out_due = 0
        if valid and ready:
            assert self.expected, f"cycle {self.cycle}: beat with nothing expected"
            beat, user, last = self.expected.popleft()
            got = int(dut.m_axis_tdata.value)
            assert got == beat, f"cycle {self.cycle}: beat {got:#034x}, expected {beat:#034x}"
            assert int(dut.m_axis_tuser.value) == user, f"cycle {self.cycle}: tuser"
            assert int(dut.m_axis_tlast.value) == last, f"cycle {self.cycle}: tlast"
            self.received += 1
            self.credit_due = 1
            self.view_out_due = last
        return valid and ready

    async def drain(self):
        for _ in range(OUT_FIFO_DEPTH + 20):
            await self.step(0.0, 1.0)
        assert not self.expected, f"{len(self.expected)} beats never left"
        await self.step(0.0, 1.0)
        assert int(self.dut.egress_ctrl_empty.value) == 1, "egress not empty after the drain"


@cocotb.test()
async def stream_random(dut):
    """Random items and output stalls, every beat formatted and in order."""
    bench = EgressBench(dut, "stream_random")
    await bench.start()
    for send_rate, ready_rate in ((1.0, 0.9), (0.3, 0.6), (0.6, 0.5), (0.2, 0.3), (0.9, 1.0), (1.0, 0.3)):
        for _ in range(2000):
            await bench.step(send_rate, ready_rate)
    await bench.drain()
    dut._log.info("stream_random: %d beats, peak %d held", bench.received, bench.peak)


@cocotb.test()
async def full_rate_and_fill(dut):
    """One beat a cycle with the output always ready, then a stall that fills the FIFO."""
    bench = EgressBench(dut, "full_rate_and_fill")
    await bench.start()
    for _ in range(20):
        await bench.step(1.0, 1.0)
    handshakes = 0
    for _ in range(1000):
        handshakes += await bench.step(1.0, 1.0)
    assert handshakes == 1000, f"{1000 - handshakes} bubbles at the full rate"

    for _ in range(OUT_FIFO_DEPTH + 50):
        await bench.step(1.0, 0.0)
    assert bench.credits == 0, f"{bench.credits} credits left after the stall"
    for _ in range(200):
        await bench.step(1.0, 1.0)
    await bench.drain()
    dut._log.info("full_rate_and_fill: %d beats, peak %d held", bench.received, bench.peak)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-view empties the FIFO, and the next beat after it is a header."""
    bench = EgressBench(dut, "reset_in_traffic")
    await bench.start()
    for round_index in range(3):
        for _ in range(int(bench.rand.integers(300, 900))):
            await bench.step(0.9, 0.4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.matrix_egress_valid.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
            assert int(dut.m_axis_tvalid.value) == 0, "m_axis_tvalid high in reset"
            assert int(dut.egress_stencil_credit.value) == 0, "credit in reset"
        dut.rst_n.value = 1
        dut._log.info("reset_in_traffic: round %d dropped %d beats", round_index, len(bench.expected))
        bench.expected.clear()
        bench.credits = OUT_FIFO_DEPTH
        bench.credit_due = 0
        bench.view_out_due = 0
        bench.source.pending.clear()
        for _ in range(400):
            await bench.step(0.9, 0.8)
    await bench.drain()


def test_stream_random():
    run_test(EGRESS, MODULE, "stream_random", seed="pcd_egress_stream_random")


def test_full_rate_and_fill():
    run_test(EGRESS, MODULE, "full_rate_and_fill", seed="pcd_egress_full_rate_and_fill")


def test_reset_in_traffic():
    run_test(EGRESS, MODULE, "reset_in_traffic", seed="pcd_egress_reset_in_traffic")
