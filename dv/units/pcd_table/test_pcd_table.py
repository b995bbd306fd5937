"""Photon-counting table sets unit tests."""

import json
import os
from collections import deque
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

from tb.runner import SimConfig, run_test
from tb.unit_bench import rng, start_bench

MODULE = Path(__file__).stem

RTL_FILES = ("vhc_pcd_pkg.sv", "vhc_ram_sp.sv", "vhc_pcd_table_port.sv", "vhc_pcd_table.sv")
CHECKERS = ("vhc_ram_sp_chk.sv", "vhc_bind_common.sv", "vhc_pcd_table_chk.sv", "vhc_pcd_bind_table.sv")

TABLE_SMALL = SimConfig(
    name="unit_pcd_table_p256",
    top="vhc_pcd_table",
    rtl_files=RTL_FILES,
    checkers=CHECKERS,
    parameters={"MAX_PIXELS": 256},
)
TABLE_FULL = SimConfig(
    name="unit_pcd_table_p16384",
    top="vhc_pcd_table",
    rtl_files=RTL_FILES,
    checkers=CHECKERS,
    parameters={"MAX_PIXELS": 16384},
)

# Registers and tables of the specification
REG_TABLE_ID = 0x024
REG_ACTIVE_TABLE_ID = 0x028
REG_SWAP = 0x02C
REG_TABLE_SEL = 0x030
REG_TABLE_ADDR = 0x034
REG_TABLE_DATA = 0x038
REG_TABLE_VALID = 0x03C
TABLE_REGISTERS = (
    REG_TABLE_ID,
    REG_ACTIVE_TABLE_ID,
    REG_SWAP,
    REG_TABLE_SEL,
    REG_TABLE_ADDR,
    REG_TABLE_DATA,
    REG_TABLE_VALID,
)
SEL_PIXEL = 0
SEL_CURVE = 1
SEL_COEF = 2
CURVE_WORDS = 2048
COEF_WORDS = 32
WORDS_PER_SEGMENT = 8
PIXEL_MASK = (1 << 13) - 1
CURVE_MASK = (1 << 18) - 1
COEF_MASK = (1 << 16) - 1
ADDR_MASK = (1 << 16) - 1
SEGMENTS = 256
CURVE_FIELD_W = 18

# Unit contract: reads return three cycles after the read cycle, a response comes one to six
# cycles after its request, and a swap holds the old set busy for four cycles at least
READ_LATENCY = 3
RESPONSE_MAX = 6
SWAP_HOLD = 4
INGEST_LATENCY_MAX = 3

# Beats become items two cycles after their handshake; a closing header's trailer and header
# items follow in the second and third cycles
ITEM_DELAY = 2

# Items the stand-in datapath holds at most, about the input FIFO and two rows of a small build
IN_FLIGHT_CAP = 200

# The request struct packs write, addr (12 bits) and wdata (32 bits), write first
REQUEST_WDATA_W = 32
REQUEST_ADDR_W = 12


def pack_request(write, addr, wdata):
    return (int(write) << (REQUEST_ADDR_W + REQUEST_WDATA_W)) | (addr << REQUEST_WDATA_W) | wdata


class TableModel:
    """The table sets and the register port as the specification describes them."""

    def __init__(self, max_pixels):
        self.max_pixels = max_pixels
        self.pixel = [[None] * max_pixels for _ in range(2)]
        self.curve = [[None] * SEGMENTS for _ in range(2)]
        self.coef = [[None] * COEF_WORDS for _ in range(2)]
        self.reset()

    def reset(self):
        # Table contents stay; every register returns to its reset value
        self.active = 0
        self.valid = [0, 0]
        self.pending = 0
        self.hold = 0
        self.count = [0, 0]
        self.ids = [0, 0]
        self.sel = 0
        self.addr = 0
        self.staging = [0] * WORDS_PER_SEGMENT
        self.effects = []

    @property
    def shadow(self):
        return 1 - self.active

    @property
    def busy(self):
        return self.hold > 0 or self.count[self.shadow] > 0

    def header_set(self):
        return self.shadow if self.pending else self.active

    def table_size(self):
        return {SEL_PIXEL: self.max_pixels, SEL_CURVE: CURVE_WORDS, SEL_COEF: COEF_WORDS}.get(self.sel, 0)

    def decide(self, write, addr, wdata):
        """Answer a request from the state of its cycle: (error, rdata or None, effect, kind)."""
        shadow = self.shadow
        blocked = self.busy or self.pending
        if addr == REG_TABLE_ID:
            if not write:
                return False, self.ids[shadow], None, "read"
            if blocked:
                return True, None, None, "refused_table_id"
            return False, None, ("id", shadow, wdata), "table_id"
        if addr == REG_ACTIVE_TABLE_ID:
            return False, (None if write else self.ids[self.active]), None, "read"
        if addr == REG_SWAP:
            if not write:
                return False, 0, None, "read"
            if not wdata & 1:
                return False, None, None, "swap_zero"
            if not self.valid[shadow]:
                return True, None, None, "refused_swap_invalid"
            if self.busy:
                return True, None, None, "refused_swap_busy"
            if self.pending:
                return False, None, None, "swap_again"
            return False, None, ("swap",), "swap"
        if addr == REG_TABLE_SEL:
            if not write:
                return False, self.sel, None, "read"
            if wdata & 3 == 3:
                return True, None, None, "refused_table_sel"
            return False, None, ("sel", wdata & 3), "table_sel"
        if addr == REG_TABLE_ADDR:
            if not write:
                return False, self.addr, None, "read"
            return False, None, ("addr", wdata & ADDR_MASK), "table_addr"
        if addr == REG_TABLE_DATA:
            if self.busy:
                return True, None, None, "refused_data_busy"
            if self.pending:
                return True, None, None, "refused_data_pending"
            if self.addr >= self.table_size():
                return True, None, None, f"refused_range_{self.sel}"
            if write:
                return False, None, ("data", shadow, self.sel, self.addr, wdata), f"write_{self.sel}"
            return False, self.read_word(shadow, self.sel, self.addr), ("next",), f"read_{self.sel}"
        if addr == REG_TABLE_VALID:
            if not write:
                return False, self.valid[shadow], None, "read"
            if blocked:
                return True, None, None, "refused_table_valid"
            return False, None, ("valid", shadow, wdata & 1), "table_valid"
        raise AssertionError(f"address {addr:#x} is not in the table group")

    def read_word(self, set_index, sel, addr):
        if sel == SEL_PIXEL:
            return self.pixel[set_index][addr]
        if sel == SEL_CURVE:
            segment = self.curve[set_index][addr >> 3]
            return None if segment is None else segment[addr % WORDS_PER_SEGMENT]
        return self.coef[set_index][addr]

    def forget(self, set_index, sel, addr):
        if sel == SEL_PIXEL:
            self.pixel[set_index][addr] = None
        elif sel == SEL_CURVE:
            self.curve[set_index][addr >> 3] = None
        else:
            self.coef[set_index][addr] = None

    def apply(self, effect):
        kind = effect[0]
        if kind == "id":
            _, set_index, value = effect
            self.ids[set_index] = value
            self.valid[set_index] = 0
        elif kind == "swap":
            self.pending = 1
        elif kind == "sel":
            self.sel = effect[1]
        elif kind == "addr":
            self.addr = effect[1]
        elif kind == "valid":
            self.valid[effect[1]] = effect[2]
        elif kind == "next":
            self.addr = (self.addr + 1) & ADDR_MASK
        elif kind == "data":
            _, set_index, sel, addr, value = effect
            if sel == SEL_PIXEL:
                self.pixel[set_index][addr] = value & PIXEL_MASK
            elif sel == SEL_CURVE:
                position = addr % WORDS_PER_SEGMENT
                self.staging[position] = value & CURVE_MASK
                if position == WORDS_PER_SEGMENT - 1:
                    self.curve[set_index][addr >> 3] = list(self.staging)
            else:
                self.coef[set_index][addr] = value & COEF_MASK
            self.valid[set_index] = 0
            self.addr = (self.addr + 1) & ADDR_MASK

    def edge(self, cycle, header, ingest_set, matrix_set):
        """Advance the state over the clock edge at the end of a cycle."""
        swapped = bool(header and self.pending)
        if swapped:
            self.active = self.shadow
            self.pending = 0
            self.hold = SWAP_HOLD
        elif self.hold:
            self.hold -= 1
        if ingest_set is not None:
            self.count[ingest_set] += 1
        if matrix_set is not None:
            assert self.count[matrix_set] > 0, "bench removed an item that was never added"
            self.count[matrix_set] -= 1

        # A request is carried out at the edge after its arrival cycle
        due = [effect for when, effect in self.effects if when == cycle]
        self.effects = [(when, effect) for when, effect in self.effects if when != cycle]
        for effect in due:
            self.apply(effect)
        return swapped


class TableBench:
    """Drives views through a stand-in datapath and software through the register port."""

    def __init__(self, dut, gen, max_pixels):
        self.dut = dut
        self.gen = gen
        self.model = TableModel(max_pixels)
        self.max_pixels = max_pixels
        self.cycle = 0

        # Stand-in datapath: beats become items at most three cycles after their handshake
        self.emit = {}
        self.in_flight = deque()
        self.view_open = False
        self.view_set = 0
        self.view_left = 0
        self.closing_gap = False
        self.idle_until = 0
        self.input_rate = 0.8
        self.output_rate = 0.9
        self.output_latency = 12
        self.reads = {}
        self.written_pixels = []
        self.written_segments = []

        # Software
        self.script = deque()
        self.outstanding = None
        self.next_request = 0
        self.header_meeting = None
        self.after_swap = None
        self.timed_offset = 0
        self.timed_request = None
        self.stats = {}

    def note(self, key):
        self.stats[key] = self.stats.get(key, 0) + 1

    # Per-cycle checks

    def check_state(self):
        dut, model = self.dut, self.model
        expected = {
            "table_ingest_set": model.header_set(),
            "table_ingest_set_valid": model.valid[model.header_set()],
            "table_ctrl_swap_pending": model.pending,
            "table_ctrl_shadow_busy": int(model.busy),
            "table_ctrl_active_valid": model.valid[model.active],
            "table_ctrl_shadow_valid": model.valid[model.shadow],
            "table_ctrl_active_set": model.active,
            "table_ctrl_empty": int(model.count == [0, 0]),
        }
        for name, value in expected.items():
            actual = int(getattr(dut, name).value)
            assert actual == value, f"cycle {self.cycle}: {name} is {actual}, model says {value}"
        ids = dut.table_egress_table_id.value.to_unsigned()
        assert ids == (model.ids[1] << 32) | model.ids[0], f"cycle {self.cycle}: TABLE_IDs differ"

    def check_reads(self):
        dut = self.dut
        due = self.reads.pop(self.cycle, None)
        if not due:
            return
        if "pixel" in due and due["pixel"] is not None:
            entry = int(dut.table_pileup_pixel_entry.value)
            assert entry == due["pixel"], f"cycle {self.cycle}: pixel entry {entry:#x}, expected {due['pixel']:#x}"
            self.note("pixel_reads_checked")
        if "curve" in due and due["curve"] is not None:
            word = dut.table_pileup_curve_word.value.to_unsigned()
            expected = sum(value << (CURVE_FIELD_W * index) for index, value in enumerate(due["curve"]))
            assert word == expected, f"cycle {self.cycle}: curve word differs"
            self.note("curve_reads_checked")

    def check_response(self):
        dut = self.dut
        response = int(dut.table_ctrl_response_valid.value)
        if self.outstanding is None:
            assert not response, f"cycle {self.cycle}: response without a request"
            return
        waited = self.cycle - self.outstanding["cycle"]
        if not response:
            assert waited < RESPONSE_MAX, f"cycle {self.cycle}: no response {waited} cycles after the request"
            return
        assert 1 <= waited <= RESPONSE_MAX
        error = int(dut.table_ctrl_error.value)
        request = self.outstanding
        assert error == int(request["error"]), (
            f"cycle {self.cycle}: {request['name']} error {error}, model says {int(request['error'])}"
        )
        if request["rdata"] is not None:
            rdata = int(dut.table_ctrl_rdata.value)
            assert rdata == request["rdata"], (
                f"cycle {self.cycle}: {request['name']} rdata {rdata:#x}, model says {request['rdata']:#x}"
            )
            self.note("rdata_checked")
        self.stats.setdefault("latency", set()).add(waited)

        # The register block completes the access in the next cycle, and a swap request counts
        # from the end of that cycle
        if request["effect"] is not None and request["effect"][0] == "swap":
            self.model.effects.append((self.cycle + 1, request["effect"]))
        self.outstanding = None
        self.next_request = self.cycle + 2 + int(self.gen.integers(0, 4))

    # Stand-in datapath

    def drive_datapath(self):
        """Choose this cycle's header, items in and items out, and the pile-up reads."""
        gen, dut, model = self.gen, self.dut, self.model
        header = False

        # Accept a beat; the cycle after a closing header takes none
        held = len(self.in_flight) + len(self.emit) >= IN_FLIGHT_CAP or self.cycle < self.idle_until
        if self.closing_gap:
            self.closing_gap = False
        elif not held and gen.random() < self.input_rate:
            if self.header_meeting is not None and model.pending and self.software_ready():
                start_header = True
            else:
                start_header = not self.view_open or self.view_left == 0 or gen.random() < 0.01
            if start_header and self.view_open and self.view_left > 0:
                # A header closes the open view, which sends its trailer first
                self.schedule_item(self.cycle + ITEM_DELAY, self.view_set)
                self.schedule_item(self.cycle + ITEM_DELAY + 1, model.header_set())
                self.closing_gap = True
                header = True
            elif start_header and not self.view_open:
                self.schedule_item(self.cycle + ITEM_DELAY, model.header_set())
                header = True
            elif self.view_left == 0:
                self.schedule_item(self.cycle + ITEM_DELAY, self.view_set)
                self.view_open = False

                # Leave the link idle after some views, so that they drain before the next header
                if gen.random() < 0.2:
                    self.idle_until = self.cycle + 100
            else:
                self.schedule_item(self.cycle + ITEM_DELAY, self.view_set)
                self.view_left -= 1
            if header:
                self.view_open = True
                self.view_set = model.header_set()
                self.view_left = int(gen.choice([0, 1, 3, 16, 40]))
                self.note("headers")

        # Items leave ingest
        ingest_set = self.emit.pop(self.cycle, None)
        if ingest_set is not None:
            self.in_flight.append((ingest_set, self.cycle))
            self.plan_reads(ingest_set)

        # Items leave the matrix in order
        matrix_set = None
        if self.in_flight and gen.random() < self.output_rate:
            head_set, entered = self.in_flight[0]
            if self.cycle - entered >= self.output_latency:
                self.in_flight.popleft()
                matrix_set = head_set

        dut.ingest_table_header.value = int(header)
        dut.ingest_table_item_valid.value = int(ingest_set is not None)
        dut.ingest_table_item_set.value = ingest_set if ingest_set is not None else int(gen.integers(0, 2))
        dut.matrix_table_item_valid.value = int(matrix_set is not None)
        dut.matrix_table_item_set.value = matrix_set if matrix_set is not None else int(gen.integers(0, 2))
        return header, ingest_set, matrix_set

    def schedule_item(self, when, set_index):
        # Ingest emits at most one item a cycle, in order, within its latency bound
        assert when not in self.emit and when - self.cycle <= INGEST_LATENCY_MAX
        self.emit[when] = set_index

    def plan_reads(self, set_index):
        """Read the item's set now, with the value the model holds."""
        gen, dut, model = self.gen, self.dut, self.model
        index = int(gen.integers(0, self.max_pixels))
        segment = int(gen.integers(0, SEGMENTS))
        if self.written_pixels and gen.random() < 0.7:
            index = int(gen.choice(self.written_pixels))
        if self.written_segments and gen.random() < 0.7:
            segment = int(gen.choice(self.written_segments))
        dut.pileup_table_pixel_read.value = 1
        dut.pileup_table_pixel_set.value = set_index
        dut.pileup_table_pixel_index.value = index
        dut.pileup_table_curve_read.value = 1
        dut.pileup_table_curve_set.value = set_index
        dut.pileup_table_curve_segment.value = segment
        self.reads[self.cycle + READ_LATENCY] = {
            "pixel": model.pixel[set_index][index],
            "curve": model.curve[set_index][segment],
        }

    # Software

    def software_ready(self):
        return self.outstanding is None and self.cycle >= self.next_request

    def drive_software(self, header):
        """Offer the next scripted request, or meet a header that takes a pending swap."""
        dut, model = self.dut, self.model
        dut.ctrl_table_request_valid.value = 0
        if not self.software_ready():
            return
        if self.after_swap is not None:
            # Wait for a swap, then offer the request a fixed number of cycles after its header
            if self.timed_request is None or self.cycle < self.timed_request[0]:
                return
            write, addr, wdata = self.after_swap
            self.after_swap = None
            self.timed_request = None
            self.note(f"after_swap_{'busy' if model.busy else 'free'}")
        elif self.header_meeting is not None:
            if not model.pending:
                # The swap was refused, so there is nothing to meet
                self.header_meeting = None
                self.note("meeting_without_swap")
                return
            if not header:
                return
            write, addr, wdata = self.header_meeting
            self.header_meeting = None
            self.note("meeting_header_swap" if addr != REG_SWAP else "meeting_header_second_swap")
        else:
            if not self.script:
                self.plan_script()
            write, addr, wdata = self.script.popleft()
            if addr is None and write:
                # A marker that asks to meet the next header that takes the swap
                self.header_meeting = (write, wdata[0], wdata[1])
                return
            if addr is None:
                # A marker that asks for a write a given number of cycles after the next swap
                if model.pending:
                    self.after_swap = (1, wdata[0], wdata[1])
                    self.timed_offset = wdata[2]
                return
        error, rdata, effect, kind = model.decide(write, addr, wdata)
        if effect is not None and effect[0] != "swap":
            model.effects.append((self.cycle + 1, effect))
            if effect[0] == "data" and effect[2] == SEL_PIXEL:
                self.written_pixels = (self.written_pixels + [effect[3]])[-64:]
            if effect[0] == "data" and effect[2] == SEL_CURVE:
                self.written_segments = (self.written_segments + [effect[3] >> 3])[-16:]
        self.note(kind)
        self.outstanding = {
            "effect": effect,
            "cycle": self.cycle,
            "error": error,
            "rdata": None if write else rdata,
            "name": f"{'write' if write else 'read'} {addr:#05x}",
        }
        dut.ctrl_table_request_valid.value = 1
        dut.ctrl_table_request.value = pack_request(write, addr, wdata)

    def plan_script(self):
        """Queue a short software task."""
        gen = self.gen
        task = gen.choice(
            ["pixels", "curve", "coefs", "ids", "valid", "swap", "range", "meet", "after_swap", "readback"],
            p=[0.14, 0.12, 0.1, 0.1, 0.12, 0.14, 0.08, 0.06, 0.04, 0.1],
        )
        add = self.script.append
        if task == "pixels":
            start = int(gen.integers(0, self.max_pixels - 4))
            add((1, REG_TABLE_SEL, SEL_PIXEL))
            add((1, REG_TABLE_ADDR, start))
            for _ in range(int(gen.integers(1, 5))):
                add((1, REG_TABLE_DATA, int(gen.integers(0, 1 << 32))))
            add((1, REG_TABLE_ADDR, start))
            add((0, REG_TABLE_DATA, 0))
            add((0, REG_TABLE_DATA, 0))
        elif task == "curve":
            segment = int(gen.integers(0, SEGMENTS))
            add((1, REG_TABLE_SEL, SEL_CURVE))
            add((1, REG_TABLE_ADDR, segment * WORDS_PER_SEGMENT))
            for _ in range(WORDS_PER_SEGMENT if gen.random() < 0.8 else int(gen.integers(1, 8))):
                add((1, REG_TABLE_DATA, int(gen.integers(0, 1 << 32))))
            add((1, REG_TABLE_ADDR, segment * WORDS_PER_SEGMENT + int(gen.integers(0, 8))))
            add((0, REG_TABLE_DATA, 0))
        elif task == "coefs":
            start = int(gen.integers(0, COEF_WORDS - 2))
            add((1, REG_TABLE_SEL, SEL_COEF))
            add((1, REG_TABLE_ADDR, start))
            add((1, REG_TABLE_DATA, int(gen.integers(0, 1 << 32))))
            add((1, REG_TABLE_DATA, int(gen.integers(0, 1 << 32))))
            add((1, REG_TABLE_ADDR, start))
            add((0, REG_TABLE_DATA, 0))
        elif task == "ids":
            add((1, REG_TABLE_ID, int(gen.integers(0, 1 << 32))))
            add((0, REG_TABLE_ID, 0))
            add((0, REG_ACTIVE_TABLE_ID, 0))
            add((1, REG_ACTIVE_TABLE_ID, int(gen.integers(0, 1 << 32))))
        elif task == "valid":
            add((1, REG_TABLE_VALID, 1))
            add((0, REG_TABLE_VALID, 0))
            if gen.random() < 0.2:
                add((1, REG_TABLE_VALID, 0))
        elif task == "swap":
            # Mark the shadow valid first, or clear it to see the swap refused
            add((1, REG_TABLE_VALID, int(gen.random() < 0.8)))
            add((1, REG_SWAP, 1))
            if gen.random() < 0.3:
                add((1, REG_SWAP, 1))
            if gen.random() < 0.3:
                add((1, REG_SWAP, 0))
            add((0, REG_SWAP, 0))
            add((1, REG_TABLE_DATA, int(gen.integers(0, 1 << 32))))
        elif task == "range":
            add((1, REG_TABLE_SEL, int(gen.integers(0, 4))))
            edges = [self.max_pixels - 1, self.max_pixels, CURVE_WORDS - 1, CURVE_WORDS, COEF_WORDS - 1, COEF_WORDS]
            add((1, REG_TABLE_ADDR, int(gen.choice(edges + [ADDR_MASK]))))
            add((0, REG_TABLE_DATA, 0))
            add((1, REG_TABLE_DATA, int(gen.integers(0, 1 << 32))))
            add((0, REG_TABLE_ADDR, 0))
            add((0, REG_TABLE_SEL, 0))
        elif task == "after_swap":
            add((1, REG_TABLE_VALID, 1))
            add((1, REG_SWAP, 1))
            offset = int(gen.choice([SWAP_HOLD, SWAP_HOLD + 1, SWAP_HOLD + 2]))
            add((0, None, (REG_TABLE_DATA, int(gen.integers(0, 1 << 32)), offset)))
        elif task == "meet":
            add((1, REG_TABLE_VALID, 1))
            add((1, REG_SWAP, 1))
            meeting = gen.choice([REG_TABLE_DATA, REG_TABLE_ID, REG_TABLE_VALID, REG_SWAP])
            value = int(gen.integers(0, 1 << 32)) | int(meeting == REG_SWAP)
            add((1, None, (int(meeting), value)))
            add((1, REG_TABLE_DATA, int(gen.integers(0, 1 << 32))))
        else:
            add((0, int(gen.choice(TABLE_REGISTERS)), 0))
            add((0, REG_TABLE_DATA, 0))

    # Cycle loop

    def step(self):
        """Check this cycle's outputs, then drive its inputs and advance the model over its edge."""
        dut = self.dut
        self.check_state()
        self.check_reads()
        self.check_response()
        dut.pileup_table_pixel_read.value = 0
        dut.pileup_table_curve_read.value = 0
        header, ingest_set, matrix_set = self.drive_datapath()
        self.drive_software(header)
        if self.model.edge(self.cycle, header, ingest_set, matrix_set):
            self.note("swaps")
            if self.after_swap is not None:
                self.timed_request = (self.cycle + self.timed_offset, None)
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.step()

    async def reset(self, first_request=None):
        """Reset for two cycles, then offer first_request in the first cycle after it."""
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("ingest_table_header", "ingest_table_item_valid", "matrix_table_item_valid",
                     "pileup_table_pixel_read", "pileup_table_curve_read", "ctrl_table_request_valid"):
            getattr(dut, name).value = 0
        for _ in range(2):
            await FallingEdge(dut.clk)
            assert int(dut.table_ctrl_response_valid.value) == 0, "response in reset"
            self.cycle += 1
        dut.rst_n.value = 1

        # A table write cut off by the reset may or may not have reached its bank
        effect = self.outstanding["effect"] if self.outstanding else None
        if effect is not None and effect[0] == "data":
            self.model.forget(*effect[1:4])
        self.model.reset()
        self.emit.clear()
        self.in_flight.clear()
        self.reads.clear()
        self.view_open = False
        self.view_left = 0
        self.closing_gap = False
        self.outstanding = None
        self.header_meeting = None
        self.after_swap = None
        self.timed_request = None
        self.script.clear()
        if first_request is not None:
            self.script.append(first_request)
        self.next_request = self.cycle
        self.step()


async def table_start(dut, salt):
    inputs = (
        "ingest_table_header",
        "ingest_table_item_valid",
        "ingest_table_item_set",
        "matrix_table_item_valid",
        "matrix_table_item_set",
        "pileup_table_pixel_read",
        "pileup_table_pixel_set",
        "pileup_table_pixel_index",
        "pileup_table_curve_read",
        "pileup_table_curve_set",
        "pileup_table_curve_segment",
        "ctrl_table_request_valid",
        "ctrl_table_request",
    )
    await start_bench(dut, inputs, ("table_ctrl_response_valid", "table_ctrl_swap_pending", "table_ctrl_event_swap"))
    max_pixels = int(json.loads(os.environ["VHC_PARAMS"])["MAX_PIXELS"])
    return TableBench(dut, rng(salt), max_pixels)


def report(dut, bench, name):
    stats = {key: value for key, value in sorted(bench.stats.items()) if key != "latency"}
    dut._log.info("%s: %d cycles, response latencies %s", name, bench.cycle, sorted(bench.stats.get("latency", [])))
    dut._log.info("%s: %s", name, stats)


def require(bench, keys, least=1):
    missing = [key for key in keys if bench.stats.get(key, 0) < least]
    assert not missing, f"too few occurrences of {missing}"


@cocotb.test()
async def table_random(dut):
    """Uploads, readback, swaps and refusals against the model while views stream."""
    bench = await table_start(dut, "random")
    profiles = [(0.9, 0.95, 10), (0.5, 0.3, 40), (1.0, 1.0, 8), (0.2, 0.9, 10), (0.9, 0.0, 10)]
    for round_index in range(40):
        bench.input_rate, bench.output_rate, bench.output_latency = profiles[round_index % len(profiles)]
        await bench.run(1000)
    report(dut, bench, "table_random")
    require(
        bench,
        [
            "swaps",
            "swap",
            "swap_again",
            "refused_swap_invalid",
            "refused_swap_busy",
            "refused_data_busy",
            "refused_data_pending",
            "refused_table_id",
            "refused_table_valid",
            "refused_table_sel",
            "refused_range_0",
            "refused_range_1",
            "refused_range_2",
            "meeting_header_swap",
            "meeting_header_second_swap",
            "after_swap_busy",
            "after_swap_free",
            "write_0",
            "write_1",
            "write_2",
            "read_0",
            "read_1",
            "read_2",
            "pixel_reads_checked",
            "curve_reads_checked",
        ],
    )


@cocotb.test()
async def table_reset_in_traffic(dut):
    """Reset in mid-traffic returns the registers, keeps the contents, and serves the next request."""
    bench = await table_start(dut, "reset")
    for round_index in range(6):
        await bench.run(int(bench.gen.integers(300, 1500)))
        dut._log.info("table_reset_in_traffic: reset with %d items in flight", len(bench.in_flight))
        await bench.reset(first_request=(0, REG_TABLE_ADDR, 0))
        await bench.run(20)
        assert bench.stats.get("read", 0) > round_index
    await bench.run(2000)
    report(dut, bench, "table_reset_in_traffic")
    require(bench, ["swaps", "pixel_reads_checked"])


# pytest entry points


def test_table_random_small():
    run_test(TABLE_SMALL, MODULE, "table_random", seed="pcd_table_random_small")


def test_table_reset_small():
    run_test(TABLE_SMALL, MODULE, "table_reset_in_traffic", seed="pcd_table_reset_small")


def test_table_random_full():
    run_test(TABLE_FULL, MODULE, "table_random", seed="pcd_table_random_full")
