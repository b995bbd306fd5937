"""RAM wrapper and FIFO tests."""

import collections
import json
import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge
from cocotb.types import Logic

from tb.runner import SimConfig, run_test

MODULE = Path(__file__).stem
RTL_FILES = ("vhc_ram_sp.sv", "vhc_ram_1r1w.sv", "vhc_fifo.sv")
CHECKERS = ("vhc_ram_sp_chk.sv", "vhc_ram_1r1w_chk.sv", "vhc_fifo_chk.sv", "vhc_bind_common.sv")
RAM_LATENCY = 2

FIFO_FLOPS = SimConfig(
    name="unit_fifo_flops_d8",
    top="vhc_fifo",
    rtl_files=RTL_FILES,
    checkers=CHECKERS,
    parameters={"DEPTH": 8, "WIDTH": 16, "USE_RAM": 0},
)
FIFO_RAM = SimConfig(
    name="unit_fifo_ram_d32",
    top="vhc_fifo",
    rtl_files=RTL_FILES,
    checkers=CHECKERS,
    parameters={"DEPTH": 32, "WIDTH": 16, "USE_RAM": 1},
)
RAM_SP = SimConfig(
    name="unit_ram_sp_d100",
    top="vhc_ram_sp",
    rtl_files=RTL_FILES,
    checkers=CHECKERS,
    parameters={"DEPTH": 100, "WIDTH": 24},
)
RAM_1R1W = SimConfig(
    name="unit_ram_1r1w_d64",
    top="vhc_ram_1r1w",
    rtl_files=RTL_FILES,
    checkers=CHECKERS,
    parameters={"DEPTH": 64, "WIDTH": 20},
)

# The checker forbids a read and a write of one address in a cycle, so the old-data rule of the
# flop array is tested on a build without checkers.
RAM_1R1W_NOCHK = SimConfig(
    name="unit_ram_1r1w_d64_nochk",
    top="vhc_ram_1r1w",
    rtl_files=RTL_FILES,
    checkers=False,
    parameters={"DEPTH": 64, "WIDTH": 20},
)


def sizes():
    params = json.loads(os.environ["VHC_PARAMS"])
    return int(params["DEPTH"]), int(params["WIDTH"])


def stream(salt):
    return random.Random(f"{os.environ['VHC_SEED_NAME']}/{salt}")


def value(signal):
    sample = signal.value
    return int(sample) if isinstance(sample, Logic) else sample.to_unsigned()


async def start_clock(dut):
    # Start low so that the first rising edge comes after rst_n is driven low
    Clock(dut.clk, 2, unit="ns").start(start_high=False)
    await FallingEdge(dut.clk)


# FIFO bench


class FifoBench:
    """Drives a vhc_fifo at falling edges and checks it against a Python queue."""

    def __init__(self, dut, uses_ram):
        self.dut = dut
        self.depth, self.width = sizes()
        self.uses_ram = uses_ram
        self.model = collections.deque()
        self.pushes = 0
        self.pops = 0

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            assert value(dut.push_ready) == 0, "push_ready high in reset"
            assert value(dut.pop_valid) == 0, "pop_valid high in reset"
            assert value(dut.count) == 0, "count not cleared by reset"
        self.model.clear()
        dut.rst_n.value = 1

    async def cycle(self, push, pop):
        """Check the outputs of one cycle, then offer the given push and pop for its edge."""
        dut = self.dut
        await FallingEdge(dut.clk)
        push_ready = value(dut.push_ready)
        pop_valid = value(dut.pop_valid)
        count = value(dut.count)

        assert count == len(self.model), f"count {count}, model holds {len(self.model)}"
        assert push_ready == (len(self.model) < self.depth), (
            f"push_ready {push_ready} with {len(self.model)} of {self.depth} entries"
        )
        if self.uses_ram:
            assert not pop_valid or self.model, "pop_valid on an empty queue"
        else:
            assert pop_valid == bool(self.model), f"pop_valid {pop_valid} with {len(self.model)} entries"
        if pop_valid:
            pop_data = value(dut.pop_data)
            assert pop_data == self.model[0], f"pop_data {pop_data:#x}, expected {self.model[0]:#x}"

        data = self.rand.getrandbits(self.width)
        dut.push_valid.value = int(push)
        dut.push_data.value = data
        dut.pop_ready.value = int(pop)

        popped = bool(pop and pop_valid)
        pushed = bool(push and push_ready)
        if popped:
            self.model.popleft()
            self.pops += 1
        if pushed:
            self.model.append(data)
            self.pushes += 1
        return pushed, popped

    async def random_traffic(self, cycles, salt):
        self.rand = stream(salt)
        profiles = [(0.9, 0.1), (0.1, 0.9), (0.5, 0.5), (1.0, 1.0), (0.7, 0.6), (0.3, 0.8)]
        for start in range(0, cycles, 64):
            push_rate, pop_rate = self.rand.choice(profiles)
            for _ in range(min(64, cycles - start)):
                await self.cycle(self.rand.random() < push_rate, self.rand.random() < pop_rate)


async def fifo_start(dut):
    bench = FifoBench(dut, uses_ram=json.loads(os.environ["VHC_PARAMS"])["USE_RAM"] == "1")
    bench.rand = stream("start")
    dut.push_valid.value = 0
    dut.push_data.value = 0
    dut.pop_ready.value = 0
    dut.rst_n.value = 0
    await start_clock(dut)
    await bench.reset()
    return bench


@cocotb.test()
async def fifo_random(dut):
    """Random push and pop against a reference queue."""
    bench = await fifo_start(dut)
    await bench.random_traffic(4000, "random")
    dut._log.info("fifo_random: %d pushes, %d pops", bench.pushes, bench.pops)
    assert bench.pushes > 1000 and bench.pops > 1000


@cocotb.test()
async def fifo_throughput(dut):
    """One push and one pop in every cycle, from empty and from half full; full drain."""
    bench = await fifo_start(dut)
    bench.rand = stream("throughput")
    depth = bench.depth

    # Stream through an empty FIFO
    warmup = 8
    for index in range(200):
        pushed, popped = await bench.cycle(True, True)
        assert pushed, f"push refused in cycle {index} of a streaming run"
        if index >= warmup:
            assert popped, f"no pop in cycle {index} of a streaming run"

    # Stream at half full
    while len(bench.model) < depth // 2:
        await bench.cycle(True, False)
    for index in range(200):
        pushed, popped = await bench.cycle(True, True)
        assert pushed and popped, f"bubble in cycle {index} at half full"

    # Fill, then drain with no bubble after the first pop
    while len(bench.model) < depth:
        await bench.cycle(True, False)
    for _ in range(warmup):
        await bench.cycle(True, False)
    assert len(bench.model) == depth
    first_pop = None
    for index in range(depth + warmup):
        _, popped = await bench.cycle(False, True)
        if popped and first_pop is None:
            first_pop = index
        if first_pop is not None and len(bench.model) > 0:
            assert popped or index == first_pop, f"bubble in cycle {index} of the drain"
    assert not bench.model, f"{len(bench.model)} entries left after the drain"
    dut._log.info("fifo_throughput: first pop of the drain in cycle %d", first_pop)


@cocotb.test()
async def fifo_reset_in_traffic(dut):
    """Reset in mid-traffic empties the FIFO, and a push in the first ready cycle is kept."""
    bench = await fifo_start(dut)
    for round_index in range(4):
        await bench.random_traffic(300, f"reset_round{round_index}")
        dut._log.info("fifo_reset_in_traffic: reset with %d entries", len(bench.model))
        dut.push_valid.value = 1
        dut.pop_ready.value = round_index % 2
        await bench.reset(cycles=2)
        pushed, _ = await bench.cycle(True, False)
        assert pushed, "push refused in the first cycle after reset"
        for _ in range(RAM_LATENCY + 4):
            await bench.cycle(False, False)
        assert value(dut.pop_valid) == 1
        await bench.cycle(False, True)
    await bench.random_traffic(300, "reset_tail")


# RAM benches


async def ram_start(dut, inputs):
    for name in inputs:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    await start_clock(dut)
    await ClockCycles(dut.clk, 3, rising=False)
    dut.rst_n.value = 1


class ReadTracker:
    """Holds read results due in later cycles and the value rdata must hold."""

    def __init__(self, dut):
        self.dut = dut
        self.due = {}
        self.current = None
        self.checked = 0

    def expect(self, cycle, data):
        self.due[cycle + RAM_LATENCY] = data

    def check(self, cycle):
        if cycle in self.due:
            self.current = self.due.pop(cycle)
        if self.current is not None:
            rdata = value(self.dut.rdata)
            assert rdata == self.current, (
                f"cycle {cycle}: rdata {rdata:#x}, expected {self.current:#x}"
            )
            self.checked += 1


def pick_address(rand, depth, hot):
    return rand.choice(hot) if rand.random() < 0.5 else rand.randrange(depth)


@cocotb.test()
async def ram_sp_random(dut):
    """Single-port RAM: latency 2, hold between results, writes seen by later reads."""
    depth, width = sizes()
    rand = stream("ram_sp")
    await ram_start(dut, ("ce", "we", "addr", "wdata"))
    tracker = ReadTracker(dut)
    memory = {}
    hot = [rand.randrange(depth) for _ in range(6)]

    random_cycles = 5000
    for cycle in range(depth + random_cycles):
        await FallingEdge(dut.clk)
        tracker.check(cycle)

        address = cycle if cycle < depth else pick_address(rand, depth, hot)
        data = rand.getrandbits(width)
        choice = rand.random()
        write = cycle < depth or choice < 0.35
        read = not write and choice < 0.8
        dut.ce.value = int(write or read)
        dut.we.value = int(write) if (write or read) else rand.getrandbits(1)
        dut.addr.value = address if (write or read) else rand.randrange(depth)
        dut.wdata.value = data
        if write:
            memory[address] = data
        if read:
            tracker.expect(cycle, memory.get(address))

    dut._log.info("ram_sp_random: %d checked cycles", tracker.checked)
    assert tracker.checked > random_cycles * 3 // 4


@cocotb.test()
async def ram_1r1w_random(dut):
    """1R1W RAM: latency 2, hold between results, reads and writes in the same cycles."""
    depth, width = sizes()
    rand = stream("ram_1r1w")
    await ram_start(dut, ("re", "raddr", "we", "waddr", "wdata"))
    tracker = ReadTracker(dut)
    memory = {}
    hot = [rand.randrange(depth) for _ in range(6)]
    both = 0

    random_cycles = 5000
    for cycle in range(depth + random_cycles):
        await FallingEdge(dut.clk)
        tracker.check(cycle)

        write = cycle < depth or rand.random() < 0.5
        read = cycle >= depth and rand.random() < 0.6
        write_address = cycle if cycle < depth else pick_address(rand, depth, hot)
        read_address = pick_address(rand, depth, hot)
        if read and write and read_address == write_address:
            write_address = (write_address + 1) % depth
        data = rand.getrandbits(width)
        dut.we.value = int(write)
        dut.waddr.value = write_address
        dut.wdata.value = data
        dut.re.value = int(read)
        dut.raddr.value = read_address
        if read:
            tracker.expect(cycle, memory.get(read_address))
            both += write
        if write:
            memory[write_address] = data

    dut._log.info("ram_1r1w_random: %d checked cycles, %d with read and write", tracker.checked, both)
    assert tracker.checked > random_cycles // 2 and both > random_cycles // 5


@cocotb.test()
async def ram_1r1w_collision(dut):
    """1R1W flop array: a read and a write of one address in one cycle return the old word."""
    depth, width = sizes()
    rand = stream("ram_1r1w_collision")
    await ram_start(dut, ("re", "raddr", "we", "waddr", "wdata"))
    tracker = ReadTracker(dut)
    memory = {}
    collisions = 0

    for cycle in range(3000):
        await FallingEdge(dut.clk)
        tracker.check(cycle)

        address = cycle if cycle < depth else rand.randrange(8)
        write = cycle < depth or rand.random() < 0.7
        read = cycle >= depth and rand.random() < 0.7
        data = rand.getrandbits(width)
        dut.we.value = int(write)
        dut.waddr.value = address
        dut.wdata.value = data
        dut.re.value = int(read)
        dut.raddr.value = address
        if read:
            tracker.expect(cycle, memory.get(address))
            collisions += write
        if write:
            memory[address] = data

    dut._log.info("ram_1r1w_collision: %d collisions", collisions)
    assert collisions > 1000


# pytest entry points


def test_fifo_flops_random():
    run_test(FIFO_FLOPS, MODULE, "fifo_random", seed="fifo_flops_random")


def test_fifo_flops_throughput():
    run_test(FIFO_FLOPS, MODULE, "fifo_throughput", seed="fifo_flops_throughput")


def test_fifo_flops_reset_in_traffic():
    run_test(FIFO_FLOPS, MODULE, "fifo_reset_in_traffic", seed="fifo_flops_reset")


def test_fifo_ram_random():
    run_test(FIFO_RAM, MODULE, "fifo_random", seed="fifo_ram_random")


def test_fifo_ram_throughput():
    run_test(FIFO_RAM, MODULE, "fifo_throughput", seed="fifo_ram_throughput")


def test_fifo_ram_reset_in_traffic():
    run_test(FIFO_RAM, MODULE, "fifo_reset_in_traffic", seed="fifo_ram_reset")


def test_ram_sp_random():
    run_test(RAM_SP, MODULE, "ram_sp_random", seed="ram_sp_random")


def test_ram_1r1w_random():
    run_test(RAM_1R1W, MODULE, "ram_1r1w_random", seed="ram_1r1w_random")


def test_ram_1r1w_collision():
    run_test(RAM_1R1W_NOCHK, MODULE, "ram_1r1w_collision", seed="ram_1r1w_collision")
