"""APB4 register port unit tests."""

import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tb.apb import ApbMaster
from tb.runner import SimConfig, run_test

MODULE = Path(__file__).stem

PORT = SimConfig(
    name="unit_apb_port",
    top="vhc_apb_port_tb",
    rtl_files=("vhc_ram_sp.sv", "vhc_apb_port.sv"),
    tb_files=("dv/units/apb_port/vhc_apb_port_tb.sv",),
    checkers=("vhc_apb_port_chk.sv", "vhc_bind_apb_port.sv"),
)

# Register map of the harness
WORDS_BASE = 0x000
NUM_WORDS = 8
LIMIT_ADDR = 0x020
LIMIT_MAX = 0xFF
TABLE_BASE = 0x100
TABLE_WORDS = 64
TABLE_DEPTH = 48
MAX_DELAY = 15

# Wait states: one for an answered access; a held table read waits for the RAM (two cycles)
# and its delay, and a read past the table's depth answers one cycle sooner
ANSWERED_WAIT = 1
HELD_WAIT = 3
REFUSED_HELD_WAIT = 2


class PortModel:
    """The harness's registers as software sees them, written from its register map."""

    def __init__(self):
        self.words = [0] * NUM_WORDS
        self.limit = 0
        self.table = {}

    def access(self, addr, write, data, strb, delay):
        """Expected (read data, error, wait states) of one access, updating the model."""
        word = addr & ~0x3
        partial = write and strb != 0xF
        if WORDS_BASE <= word < WORDS_BASE + 4 * NUM_WORDS:
            index = (word - WORDS_BASE) // 4
            if write:
                if not partial:
                    self.words[index] = data
                return 0, partial, ANSWERED_WAIT
            return self.words[index], False, ANSWERED_WAIT
        if word == LIMIT_ADDR:
            if write:
                refused = partial or data > LIMIT_MAX
                if not refused:
                    self.limit = data
                return 0, refused, ANSWERED_WAIT
            return self.limit, False, ANSWERED_WAIT
        if TABLE_BASE <= word < TABLE_BASE + 4 * TABLE_WORDS:
            index = (word - TABLE_BASE) // 4
            in_range = index < TABLE_DEPTH
            if write:
                refused = partial or not in_range
                if not refused:
                    self.table[index] = data
                return 0, refused, ANSWERED_WAIT
            if in_range:
                return self.table.get(index), False, HELD_WAIT + delay
            return 0, True, REFUSED_HELD_WAIT + delay
        return 0, True, ANSWERED_WAIT


def stream(salt):
    """Random stream named by the run's seed and a salt."""
    return random.Random(f"{os.environ['VHC_SEED_NAME']}/{salt}")


def pick_access(rand):
    """A random access: (address, write, data, strobes, delay)."""
    kind = rand.random()
    if kind < 0.25:
        addr = WORDS_BASE + 4 * rand.randrange(NUM_WORDS)
    elif kind < 0.35:
        addr = LIMIT_ADDR
    elif kind < 0.85:
        addr = TABLE_BASE + 4 * rand.randrange(TABLE_WORDS)
    else:
        addr = rand.choice([0x024, 0x0FC, 0x200, 0x7FC, 0xFFC, rand.randrange(0x300, 0x1000) & ~0x3])
    addr |= rand.randrange(4) if rand.random() < 0.2 else 0
    write = rand.random() < 0.5
    if addr & ~0x3 == LIMIT_ADDR:
        data = rand.randrange(2 * (LIMIT_MAX + 1)) if rand.random() < 0.7 else rand.getrandbits(32)
    else:
        data = rand.getrandbits(32)
    strb = 0xF if rand.random() < 0.85 else rand.randrange(15)
    delay = rand.choice([0, 0, 1, 2, rand.randrange(MAX_DELAY + 1)])
    return addr, write, data, strb, delay


async def start(dut, bus_seed):
    """Start the clock in reset, with the bus idle and pprot and read fill data random."""
    master = ApbMaster(dut, seed=bus_seed, wait_states=None)
    dut.response_delay.value = 0
    dut.rst_n.value = 0
    Clock(dut.clk, 2, unit="ns").start(start_high=False)

    # Check the outputs from the first rising edge in reset, since flops start random
    await RisingEdge(dut.clk)
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert int(dut.pready.value) == 0, "pready high in reset"
        assert int(dut.pslverr.value) == 0, "pslverr high in reset"
    dut.rst_n.value = 1
    return master


async def checked_access(dut, master, model, access, now=False):
    """Run one access and compare it with the model."""
    addr, write, data, strb, delay = access
    dut.response_delay.value = delay
    expected_data, expected_error, expected_wait = model.access(addr, write, data, strb, delay)
    if write:
        error = await master.write(addr, data, strb, now=now)
        read_data = 0
    else:
        read_data, error = await master.read(addr, now=now)
    what = f"{'write' if write else 'read'} {addr:#05x} (strobes {strb:#x}, delay {delay})"
    assert error == expected_error, f"{what}: pslverr {int(error)}, expected {int(expected_error)}"
    assert master.last_wait_states == expected_wait, (
        f"{what}: {master.last_wait_states} wait states, expected {expected_wait}"
    )
    if not write and expected_data is not None:
        assert read_data == expected_data, f"{what}: read {read_data:#010x}, expected {expected_data:#010x}"
    return expected_wait > ANSWERED_WAIT


@cocotb.test()
async def port_random(dut):
    """Random accesses to answered registers and a held table, against the register map."""
    rand = stream("random")
    master = await start(dut, stream("random_bus").random())
    model = PortModel()

    # Fill the table, so that every in-range read has a known word
    for index in range(TABLE_DEPTH):
        await checked_access(dut, master, model, (TABLE_BASE + 4 * index, True, rand.getrandbits(32), 0xF, 0))

    held = 0
    for number in range(1500):
        access = pick_access(rand)
        held += await checked_access(dut, master, model, access, now=rand.random() < 0.5)
        for _ in range(rand.choice([0, 0, 0, 1, 3])):
            await RisingEdge(dut.clk)
        if number % 500 == 499:
            dut._log.info("port_random: %d accesses, %d held", number + 1, held)
    assert held > 300, f"only {held} held reads"


@cocotb.test()
async def port_held_read_delays(dut):
    """Every delay of a held read, in range and past the depth, back to back with answered accesses."""
    rand = stream("delays")
    master = await start(dut, stream("delays_bus").random())
    model = PortModel()
    for delay in range(MAX_DELAY + 1):
        index = rand.randrange(TABLE_DEPTH)
        word = rand.getrandbits(32)
        await checked_access(dut, master, model, (TABLE_BASE + 4 * index, True, word, 0xF, 0))
        await checked_access(dut, master, model, (TABLE_BASE + 4 * index, False, 0, 0, delay), now=True)
        await checked_access(dut, master, model, (WORDS_BASE + 4 * (delay % NUM_WORDS), False, 0, 0, 0), now=True)
        outside = TABLE_BASE + 4 * rand.randrange(TABLE_DEPTH, TABLE_WORDS)
        await checked_access(dut, master, model, (outside, False, 0, 0, delay), now=True)
    dut._log.info("port_held_read_delays: delays 0 to %d checked", MAX_DELAY)


@cocotb.test()
async def port_reset_in_held_read(dut):
    """Reset while a read is held: pready stays low, and an access in the first cycle after reset is served."""
    rand = stream("reset")
    master = await start(dut, stream("reset_bus").random())
    model = PortModel()
    await checked_access(dut, master, model, (TABLE_BASE, True, 0x1234_5678, 0xF, 0))

    for round_index in range(4):
        # Open a held read with a long delay by hand
        dut.response_delay.value = MAX_DELAY
        await RisingEdge(dut.clk)
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = TABLE_BASE
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        for _ in range(2 + round_index):
            await FallingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.pready.value) == 0, "held read answered before its response"
            await RisingEdge(dut.clk)

        # Reset in the middle of the wait
        dut.rst_n.value = 0
        master.idle()
        for _ in range(2):
            await FallingEdge(dut.clk)
            assert int(dut.pready.value) == 0, "pready high in reset"
        dut.rst_n.value = 1
        model = PortModel()
        dut._log.info("port_reset_in_held_read: reset %d after %d held cycles", round_index, 2 + round_index)

        # Serve an access at once, then check the port forgot the held read
        await checked_access(dut, master, model, (WORDS_BASE + 4, True, rand.getrandbits(32), 0xF, 0), now=True)
        await checked_access(dut, master, model, (WORDS_BASE + 4, False, 0, 0, 0), now=True)
        await checked_access(dut, master, model, (TABLE_BASE, True, 0x0BAD_F00D + round_index, 0xF, 0))
        await checked_access(dut, master, model, (TABLE_BASE, False, 0, 0, 1))


# pytest entry points


def test_apb_port_random():
    run_test(PORT, MODULE, "port_random", seed="apb_port_random")


def test_apb_port_held_read_delays():
    run_test(PORT, MODULE, "port_held_read_delays", seed="apb_port_delays")


def test_apb_port_reset_in_held_read():
    run_test(PORT, MODULE, "port_reset_in_held_read", seed="apb_port_reset")
