"""Compressor reset from random state, in mid-traffic, and the first access after it."""

from __future__ import annotations

import random
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from tb import pc_env as pe
from tb.pc_env import GapPattern, PcEnv, ReadyPattern
from tb.runner import SimConfig, run_test
from tests.cases import pc_data
from test_pc_regs import ALL_REGISTERS, check, record_accepts, reset_value

MODULE = Path(__file__).stem
PC = SimConfig(build="pc")
RESET_HOLD_CYCLES = 4
SYNC_CYCLES = 2
SERVE_LIMIT = 32
MOMENT_LIMIT = 20_000
FIRST_VIEW_SAMPLES = 40
PORT_READIES = ("s_axis_tready", "pready")


async def started(dut, **options) -> PcEnv:
    env = PcEnv(dut, **options)
    await env.start()
    record_accepts(env)
    env.log.info(f"reset: seed {env.seed}")
    return env


async def check_reset_values(env: PcEnv, skip=()) -> None:
    """Every register at its reset value, apart from the ones named."""
    for register in ALL_REGISTERS:
        if register.name in skip:
            continue
        data, error = await env.apb.read(register.offset)
        want = reset_value(env, register)
        check(env, (data, error) == (want, False), f"{register.name} after reset: {data:#010x}/{int(error)}, expected {want:#010x}")


async def busy_state(env: PcEnv) -> None:
    """Registers away from their reset values and every event raised at least once."""
    await env.write(pe.REG_IRQ_ENABLE, 0xFFF)
    await env.configure(enable=True, force_raw=False, row_len=50)
    env.send([0x1, 0x2], [0, 0], [0, 1])
    env.send_view(env.next_header(), pc_data.phantom(f"{env.seed}/busy", 120, 50), 0xB0)
    await env.wait_idle()
    check(env, int(env.dut.irq.value) == 1, "irq low before the reset with events enabled")


# Reset sequence


async def assert_reset(env: PcEnv, rng: random.Random) -> None:
    """Pull rst_n low between clock edges, and check every output low from the second rising edge in reset on."""
    dut = env.dut
    await FallingEdge(dut.clk)
    await Timer(rng.randrange(100, 900), unit="ps")
    env.check_packets()
    cut = env.sink.cut()
    lost = len(env.framing.closed) - env.packets_checked
    env.log.info(f"reset: asserted at cycle {env.cycle}, a packet cut after {cut} words, {lost} closed views lost")
    env.words_cut = cut
    env.source.abandon()
    env.sink.check = False
    dut.rst_n.value = 0
    env.in_reset = True

    # Skip the first rising edge in reset, at which the outputs may still change, and check
    # before each later edge what a neighbour samples there
    for edge in range(2, RESET_HOLD_CYCLES + 2):
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        await ReadOnly()
        env._check_outputs_low(f"rising edge {edge} in reset")


async def release_with_access(env: PcEnv, rng: random.Random, delay: int) -> None:
    """Release rst_n between edges and offer a view and an APB write from the first cycle after synchronization, moved by delay."""
    dut = env.dut
    await Timer(rng.randrange(100, 900), unit="ps")
    dut.rst_n.value = 1
    release = env.cycle
    env._fresh_state()
    env.resets += 1

    # Start the block counts of the decoded packets afresh, as the counters do
    env.scoreboard.options.clear()
    env.scoreboard.escapes = 0
    env.sink.held = None
    env.sink.check = True
    env.in_reset = False
    record_accepts(env)

    # Offer the first transfers in the cycle given, and keep them offered until taken
    offer = release + 1 + SYNC_CYCLES + delay
    env.apb.wait_states = None

    async def first_write():
        while env.cycle < offer - 1:
            await FallingEdge(dut.clk)
        return await env.write(pe.REG_CTRL, pe.CTRL_ENABLE)

    async def first_view():
        while env.cycle < offer - 1:
            await FallingEdge(dut.clk)
        env.send_view(0xF1257000, pc_data.phantom(f"{env.seed}/first", FIRST_VIEW_SAMPLES), 0xF1257001)

    write_task = cocotb.start_soon(first_write())
    view_task = cocotb.start_soon(first_view())

    # The ports stay closed while the release is synchronized
    ready_at = {}
    for number in range(SERVE_LIMIT):
        await FallingEdge(dut.clk)
        await ReadOnly()
        for name in PORT_READIES:
            if name not in ready_at and int(getattr(dut, name).value):
                ready_at[name] = env.cycle - release
        if number < SYNC_CYCLES:
            loud = [name for name in PORT_READIES + ("m_axis_tvalid", "irq") if int(getattr(dut, name).value)]
            check(env, not loud, f"{loud} high {number + 1} cycles after the release")
    error = await write_task
    await view_task
    env.apb.wait_states = 1
    check(env, not error, "first APB write after reset got pslverr")
    check(env, env.write_cycles and env.write_cycles[-1] - release < SERVE_LIMIT, "first APB write not served")
    headers = [cycle for cycle, kind in zip(env.accept_cycles, env.accept_kinds) if kind == "header"]
    check(env, headers and headers[0] - offer < SERVE_LIMIT, f"first header not taken (offered in cycle {offer})")
    env.log.info(
        f"reset: released in cycle {release}, transfers offered {offer - release} cycles later; "
        f"ready first high {ready_at} cycles after the release, header taken in cycle "
        f"{headers[0] - release if headers else None}, APB write done in cycle {env.write_cycles[-1] - release}"
    )


async def check_after_reset(env: PcEnv) -> None:
    """The state after the reset and the first transfers, then traffic from scratch."""
    await env.wait_idle()
    await check_reset_values(env, skip=("CTRL", "IRQ_STATUS") + tuple(f"COUNT_{index}" for index in range(pe.NUM_EVENTS)))
    check(env, await env.read(pe.REG_CTRL) == pe.CTRL_ENABLE, "CTRL not written by the first APB write")
    await env.check_counters()

    # Fresh traffic with gaps and stalls
    env.set_gaps(GapPattern("random", seed=f"{env.seed}/after_gaps", probability=0.2))
    env.set_ready(ReadyPattern("random", seed=f"{env.seed}/after_ready", probability=0.3))
    for number, count in enumerate((0, 1, 16, 33, 300)):
        env.send_view(env.next_header(), pc_data.phantom(f"{env.seed}/after{number}", count), number)
    await env.finish()


# Tests


@cocotb.test()
async def reset_from_random_state(dut):
    """Outputs low from the second edge in reset after random initial state, then every register at reset."""
    env = await started(dut)
    await check_reset_values(env)
    await env.configure(enable=True)
    env.send_view(env.next_header(), pc_data.phantom(f"{env.seed}/view", 100), 0x5)
    await env.finish()


async def reset_at_moment(dut, moment: str, delay: int) -> None:
    env = await started(dut)
    rng = random.Random(env.seed + "/moment")
    await busy_state(env)

    # Traffic under which the moment comes
    if moment == "packet_cut":
        env.set_ready(ReadyPattern("random", seed=f"{env.seed}/ready", probability=0.6))
    elif moment == "output_stalled":
        env.sink.hold(env.cycle + MOMENT_LIMIT)
    env.set_gaps(GapPattern("random", seed=f"{env.seed}/gaps", probability=0.1))
    for number in range(6):
        env.send_view(env.next_header(), pc_data.white_noise(f"{env.seed}/traffic{number}", 400), 0x100 + number)

    # Wait for the moment
    for _ in range(MOMENT_LIMIT):
        sink = env.sink
        if moment == "packet_cut":
            reached = sink.open_words is not None and len(sink.open_words) >= 2 and len(sink.packets) >= 1
        elif moment == "output_stalled":
            reached = env.source.stalls > 20 and env.framing.open is not None
        else:
            reached = env.framing.open is not None and len(env.framing.open.samples) > 40
        if reached:
            break
        await RisingEdge(dut.clk)
    check(env, reached, f"never reached the moment {moment}")
    env.log.info(f"reset: moment {moment} at cycle {env.cycle}, {len(env.sink.packets)} packets out")
    env.sink.hold(-1)
    await assert_reset(env, rng)
    if moment == "packet_cut":
        check(env, env.words_cut >= 2, f"reset cut a packet after {env.words_cut} words")
    await release_with_access(env, rng, delay)
    await check_after_reset(env)


@cocotb.test()
async def reset_packet_cut(dut):
    """Reset with a packet part sent on m_axis: it never completes and the next word starts a packet."""
    await reset_at_moment(dut, "packet_cut", 0)


@cocotb.test()
async def reset_output_stalled(dut):
    """Reset with the output held and the input backpressured, and transfers offered during the synchronization."""
    await reset_at_moment(dut, "output_stalled", -SYNC_CYCLES)


@cocotb.test()
async def reset_view_open(dut):
    """Reset with a view open at the input and samples waiting for their block's option."""
    await reset_at_moment(dut, "view_open", 0)


@cocotb.test()
async def reset_while_idle(dut):
    """Reset of an idle block, transfers offered in the first cycle after the synchronization."""
    env = await started(dut)
    rng = random.Random(env.seed + "/idle")
    await busy_state(env)
    await ClockCycles(dut.clk, 10)
    await assert_reset(env, rng)
    await release_with_access(env, rng, 0)
    await check_after_reset(env)


def test_reset_from_random_state():
    for name in ("pc_reset_random_a", "pc_reset_random_b", "pc_reset_random_c"):
        run_test(PC, MODULE, "reset_from_random_state", seed=name)


def test_reset_packet_cut():
    run_test(PC, MODULE, "reset_packet_cut", seed="pc_reset_packet_cut")


def test_reset_output_stalled():
    run_test(PC, MODULE, "reset_output_stalled", seed="pc_reset_output_stalled")


def test_reset_view_open():
    run_test(PC, MODULE, "reset_view_open", seed="pc_reset_view_open")


def test_reset_while_idle():
    run_test(PC, MODULE, "reset_while_idle", seed="pc_reset_idle")
