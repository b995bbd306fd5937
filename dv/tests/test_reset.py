"""Reset in mid-traffic and the first access after it."""

from __future__ import annotations

import random
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from model import vhc_model as vm
from tb.axi import RESP_OKAY
from tb.axis import LinkModel
from tb.env import VhcEnv
from tb.runner import SimConfig, run_test
from test_regs import ALL_REGISTERS, BY_NAME, STATUS_EMPTY_BITS, build_value

MODULE = Path(__file__).stem
SE_SMALL = SimConfig(build="se", num_conv=4)
DE_SMALL = SimConfig(build="de", num_conv=4)
RESET_HOLD_CYCLES = 6
SYNC_CYCLES = 2
SERVE_LIMIT = 64
TRAFFIC_LIMIT = 4000

READY_OUTPUTS = ("s_axis_tready", "s_axi_awready", "s_axi_wready", "s_axi_arready", "pready")
VALID_OUTPUTS = ("m_axis_tvalid", "s_axi_bvalid", "s_axi_rvalid", "irq")
REGIONS = (vm.REGION_DARK, vm.REGION_FLAT, vm.REGION_SLICE)


async def started(dut) -> VhcEnv:
    env = VhcEnv(dut)
    await env.start()
    env.log.info(f"reset: {env.build.upper()} with {env.num_conv} converters, seed {env.seed}")
    return env


def check(env: VhcEnv, condition, message: str) -> None:
    if not condition:
        env.scoreboard.error(message)


def quiet_outputs(env: VhcEnv) -> list[str]:
    """Names of the handshake outputs that are not low now (call in a read-only phase)."""
    dut = env.dut
    loud = []
    for name in READY_OUTPUTS + VALID_OUTPUTS:
        value = getattr(dut, name).value
        if not value.is_resolvable or int(value):
            loud.append(f"{name}={value}")
    return loud


def table_of(region: int, set_index: int) -> int:
    if region == vm.REGION_SLICE:
        return vm.TBL_SLICE
    return vm.dark_table(set_index) if region == vm.REGION_DARK else vm.flat_table(set_index)


def region_words(env: VhcEnv, region: int) -> np.ndarray:
    rng = env.rng
    if region == vm.REGION_DARK:
        return vm.dark_words(rng.integers(0, 16 * 3000, env.num_chan))
    if region == vm.REGION_FLAT:
        return vm.flat_words(rng.integers(int(0.7 * (1 << 22)), int(1.4 * (1 << 22)), env.num_chan), rng.random(env.num_chan) < 0.03)
    count = 8 * env.num_conv
    return vm.slice_words(rng.integers(-400, 400, count), rng.integers(int(0.9 * (1 << 23)), int(1.1 * (1 << 23)), count))


async def upload_everything(env: VhcEnv) -> None:
    for set_index in range(env.num_sets):
        for region in REGIONS:
            await env.upload(region, set_index, region_words(env, region))


def stored_words(env: VhcEnv, region: int, set_index: int, bank: int) -> list[int]:
    """Entries the model holds for a bank, so a rewrite cut short by reset changes nothing."""
    size = 8 * env.num_conv if region == vm.REGION_SLICE else env.num_chan
    return [env.model.stored_entry(region, set_index, bank, index) for index in range(size)]


# Reset sequence


async def assert_reset(env: VhcEnv, rng: random.Random, tasks) -> None:
    """Pull rst_n low between clock edges and stop every master; the next rising edge is the first in reset."""
    dut = env.dut
    await FallingEdge(dut.clk)
    await Timer(rng.randrange(100, 900), unit="ps")
    env.scoreboard.check(env.sink)
    for task in tasks:
        task.cancel()
    dut.rst_n.value = 0
    env.axi.abandon()
    env.apb.idle()
    env.source.monitor = False
    env.source.abandon()
    env.sink.protocol_check = False


async def hold_reset(env: VhcEnv) -> None:
    """Keep reset low; from the second rising edge in reset every ready and valid output is low and nothing leaves the block."""
    # Check before each rising edge what a neighbour samples there, from the second edge
    # in reset on. At the first the outputs may still change, so a beat taken there is
    # not counted either.
    out_before = None
    for edge in range(2, RESET_HOLD_CYCLES + 2):
        await FallingEdge(env.dut.clk)
        await ReadOnly()
        if out_before is None:
            out_before = len(env.sink.data)
        loud = quiet_outputs(env)
        check(env, not loud, f"rising edge {edge} in reset: {loud}")
    await RisingEdge(env.dut.clk)
    check(env, len(env.sink.data) == out_before, f"{len(env.sink.data) - out_before} output beats taken from the second edge in reset on")


async def release_and_access(env: VhcEnv, rng: random.Random) -> None:
    """Release reset mid-cycle, then offer a transfer on every port in the first cycle after it."""
    dut = env.dut
    await FallingEdge(dut.clk)
    await Timer(rng.randrange(100, 900), unit="ps")
    dut.rst_n.value = 1

    # Forget everything in flight, as the block does
    env.scoreboard.expected.clear()
    env.scoreboard.position = 0
    env.source.clear()
    errors = env.sink.protocol_errors
    env.sink.clear()
    env.sink.protocol_errors = errors
    env.model.reset()
    env.out_order = []
    env.source.link = LinkModel("full")
    env.sink.set_low(0.0)
    env.axi.gap_prob = 0.0
    env.axi.ready_prob = 1.0

    # Record when each ready output first rises
    first_high = {}

    async def watch_readies():
        for cycle in range(SERVE_LIMIT):
            await FallingEdge(dut.clk)
            await ReadOnly()
            for name in READY_OUTPUTS:
                if name not in first_high and getattr(dut, name).value.is_resolvable and int(getattr(dut, name).value):
                    first_high[name] = cycle

    watcher = cocotb.start_soon(watch_readies())

    # First cycle after the release: a header, a write and a read of one table entry, an APB read
    await ReadOnly()
    loud = quiet_outputs(env)
    check(env, not loud, f"ports open in the cycle reset is released: {loud}")
    env.send(env.next_view())
    await RisingEdge(dut.clk)
    start = env.cycle
    bank = 1
    where = vm.table_address(vm.REGION_DARK, 0, bank, 3)
    word = 0x00ABCDEF
    write_task = cocotb.start_soon(env.axi.write(where, [word], aligned=True, order="together", awid=5))
    read_task = cocotb.start_soon(env.axi.read(where, 1, aligned=True, arid=9))
    env.apb.wait_states = None
    apb_task = cocotb.start_soon(env.apb.read(BY_NAME["GAIN_MIN"].offset, now=True))

    # Nothing is accepted while the deassertion is synchronized
    for cycle in range(SYNC_CYCLES - 1):
        await FallingEdge(dut.clk)
        await ReadOnly()
        loud = [name for name in quiet_outputs(env) if name.split("=")[0] in READY_OUTPUTS]
        check(env, not loud, f"ready {cycle + 1} cycles after the release: {loud}")
        await RisingEdge(dut.clk)

    # Every transfer is then served
    resp = await write_task
    (data, rresp), = await read_task
    value, error = await apb_task
    env.apb.wait_states = 1
    env.model.axi_write(where, [word])
    served = env.cycle - start
    check(env, resp == RESP_OKAY, f"first write after reset: bresp {resp} (bank {bank} is the shadow after reset)")
    check(env, (data, rresp) == (word, RESP_OKAY), f"first read after reset: {data:#x}/{rresp}, expected the written {word:#x}")
    check(env, (value, error) == (0x100000, False), f"first APB read after reset: GAIN_MIN {value:#x}/{error}, expected the reset value")
    check(env, served < SERVE_LIMIT, f"first transfers took {served} cycles")
    check(env, env.source.accept_cycles and env.source.accept_cycles[0] - start < SERVE_LIMIT, "first header not taken")
    await watcher
    env.log.info(f"reset: first transfers served within {served} cycles of the first cycle after the release")
    env.log.info(f"reset: first cycle with each ready high, counted from the release: {first_high}")
    early = {name: cycle for name, cycle in first_high.items() if cycle < SYNC_CYCLES}
    check(env, not early, f"ready high within {SYNC_CYCLES} cycles of the release: {early}")


async def check_clean_state(env: VhcEnv) -> None:
    """Registers, table state and counters as after a clean reset (apart from the first accesses)."""
    for register in ALL_REGISTERS:
        data, error = await env.apb.read(register.offset)
        if register.name == "BUILD":
            want = build_value(env.num_sets, env.num_conv)
        elif register.name == "STATUS":
            want = STATUS_EMPTY_BITS
        elif register.name.startswith("COUNT_") or register.name == "IRQ_STATUS":
            want = env.model.apb_read(register.offset)[0]
        else:
            want = register.reset
        check(env, (data, error) == (want, False), f"{register.name} after reset: {data:#010x}/{error}, expected {want:#010x}")


async def first_cycle_case(env: VhcEnv, rng: random.Random) -> None:
    """After the release: the dropped first view, the clean state, then tables and stream from scratch."""
    await release_and_access(env, rng)
    await env.wait_idle()
    await check_clean_state(env)

    # The memories kept what was written before the reset
    for set_index in range(env.num_sets):
        for region in REGIONS:
            for bank in (0, 1):
                size = 8 * env.num_conv if region == vm.REGION_SLICE else env.num_chan
                await env.axi_read(vm.table_address(region, set_index, bank, 0), min(256, size))

    # Identity views, then bank 1 marked complete and swapped in; reset cleared the written
    # bits of the slice halves, so the slices are uploaded again first
    await env.enable()
    for _ in range(2 * env.num_sets):
        env.send(env.next_view())
    await env.wait_idle()
    tables = 0x13 if env.num_sets == 1 else 0x1F
    for set_index in range(env.num_sets):
        await env.upload(vm.REGION_SLICE, set_index, region_words(env, vm.REGION_SLICE), bank=1)
    await env.commit(tables)
    env.sink.set_low(0.1)
    env.source.link = LinkModel("random", seed=env.seed + "/after")
    for _ in range(3 * env.num_sets):
        env.send(env.next_view())
    await env.finish()


# Tests


async def reset_mid_traffic(dut, part_done: str) -> None:
    """Reset with a view streaming, an AXI write and read burst and APB accesses in flight."""
    env = await started(dut)
    rng = random.Random(env.seed + "/mid_traffic")
    tables = 0x13 if env.num_sets == 1 else 0x1F

    # State that a reset must clear
    await upload_everything(env)
    await env.commit(tables)
    await upload_everything(env)
    await env.write(BY_NAME["GAIN_MIN"].offset, 0x200000)
    await env.write(BY_NAME["IRQ_ENABLE"].offset, 0xFFFFFFFF)
    await env.write(BY_NAME["SAT_LEVEL"].offset, 0xF0000)
    env.send(vm.loose_beats([1, 2, 3]))
    await env.enable()
    await env.wait_idle()
    check(env, int(dut.irq.value) == 1, "irq not raised before the reset")

    # Traffic on every port, the output stalled a third of the time so both FIFOs fill
    env.axi.gap_prob = 0.25
    env.axi.ready_prob = 0.7
    env.sink.set_low(0.35)
    for _ in range(12):
        env.send(env.next_view())
    shadow = 1 - env.model.active[vm.TBL_DARK0]
    rewrite = stored_words(env, vm.REGION_DARK, 0, shadow)

    async def axi_writes():
        while True:
            await env.axi.write(vm.table_address(vm.REGION_DARK, 0, shadow, 0), rewrite)

    async def axi_reads():
        while True:
            await env.axi.read(vm.table_address(vm.REGION_FLAT, 0, 1 - env.model.active[vm.TBL_FLAT0], 0), 256)

    async def apb_traffic():
        while True:
            await env.apb.write(BY_NAME["LEAK_COUNT"].offset, rng.getrandbits(11))
            await env.apb.read(BY_NAME["ID"].offset)

    tasks = [cocotb.start_soon(axi_writes()), cocotb.start_soon(axi_reads()), cocotb.start_soon(apb_traffic())]
    await ClockCycles(dut.clk, rng.randrange(150, 450))

    # Wait for a moment with every port busy; the table port serves one burst at a time, so
    # one burst is part done while the other waits
    for _ in range(TRAFFIC_LIMIT):
        position = env.source.position
        inside_view = position > 0 and not (env.source.last[position - 1] and not env.source.user[position - 1])
        busy = (
            inside_view
            and env.source.pending > 0
            and env.axi.write_active
            and env.axi.read_active
            and (
                0 < env.axi.write_beats_done < len(rewrite)
                if part_done == "write"
                else 0 < env.axi.read_beats_done < 256
            )
            and env.apb.lock.locked()
        )
        if busy:
            break
        await RisingEdge(dut.clk)
    check(env, busy, "never had every port busy at once")
    env.log.info(
        f"reset: asserting at cycle {env.cycle} with {env.source.pending} input beats queued, "
        f"{len(env.sink.data)} output beats taken, {env.axi.write_beats_done} of {len(rewrite)} write beats "
        f"and {env.axi.read_beats_done} of 256 read beats done"
    )

    await assert_reset(env, rng, tasks)
    await hold_reset(env)
    await first_cycle_case(env, rng)


@cocotb.test()
async def reset_mid_write(dut):
    """Reset with a write burst part done, a read burst waiting, a view streaming and an APB access."""
    await reset_mid_traffic(dut, "write")


@cocotb.test()
async def reset_mid_read(dut):
    """Reset with a read burst part done, a write burst waiting, a view streaming and an APB access."""
    await reset_mid_traffic(dut, "read")


@cocotb.test()
async def reset_while_idle(dut):
    """Reset of an idle block, then the first-cycle accesses."""
    env = await started(dut)
    rng = random.Random(env.seed + "/idle")
    await upload_everything(env)
    await env.wait_idle()
    await assert_reset(env, rng, [])
    await hold_reset(env)
    await first_cycle_case(env, rng)


def test_reset_mid_write_se():
    run_test(SE_SMALL, MODULE, "reset_mid_write", seed="reset_mid_write_se")


def test_reset_mid_read_se():
    run_test(SE_SMALL, MODULE, "reset_mid_read", seed="reset_mid_read_se")


def test_reset_mid_write_de():
    run_test(DE_SMALL, MODULE, "reset_mid_write", seed="reset_mid_write_de")


def test_reset_mid_read_de():
    run_test(DE_SMALL, MODULE, "reset_mid_read", seed="reset_mid_read_de")


def test_reset_while_idle_se():
    run_test(SE_SMALL, MODULE, "reset_while_idle", seed="reset_idle_se")
