"""Table port requests that meet a capture pass, a tracker walk or a pending swap."""

from __future__ import annotations

from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles

from model import vhc_model as vm
from tb.axi import RESP_OKAY, RESP_SLVERR
from tb.axis import LinkModel
from tb.env import VhcEnv
from tb.runner import SimConfig, run_test
from test_capture import CaptureBench, DarkScene, enable, set_kv, split, table_bit
from test_tracker import TRACK, drift_steps, load_channel_tables, new_scene, read_count

MODULE = Path(__file__).stem
SE_SMALL = SimConfig(build="se", num_conv=4)
DE_SMALL = SimConfig(build="de", num_conv=4)
SE_WALK = SimConfig(build="se", num_conv=16)
DE_WALK = SimConfig(build="de", num_conv=16)

# A walk of 64 converters lasts past the datapath's next slice read, 64 samples into the next view
SE_LONG_WALK = SimConfig(build="se", num_conv=64)

PASS_FRAMES = 64
HOLD_VIEWS = 6
PASS_WRITES = 4
POLL_LIMIT = 20_000
WALK_VIEWS = 6
BACK_TO_BACK_VIEWS = 4
TRACKER_UNITS = ("badchan", "tracker")


def check(env: VhcEnv, condition, message: str) -> None:
    if not condition:
        env.scoreboard.error(message)


async def capture_state(env: VhcEnv) -> int:
    value, _ = await env.apb.read(vm.REG_CAP_STATUS)
    return value & 7


# AXI writes during a capture pass


@cocotb.test()
async def writes_during_pass(dut):
    """AXI writes to the shadow of a mean dark capture while its pass runs get SLVERR.

    Views of the captured set stream at full rate after the last frame, so the pass, which
    reads the prior only in cycles without a datapath read, is still running when each write
    is answered. Each write is bracketed by CAP_STATUS reads of STATE pass, so it cannot
    have met the capture's end. The captured table must then match the capture model, so no
    refused write reached it.
    """
    env = VhcEnv(dut)
    await env.start()
    bench = CaptureBench(env)
    set_index = env.num_sets - 1
    dark = vm.dark_table(set_index)
    env.log.info(f"meetings: {env.build.upper()} with {env.num_conv} converters, capture of set {set_index}")

    # Valid prior so that a mean capture can be armed
    offset_lsb = 300 + env.rng.integers(0, 60, env.num_chan)
    await env.load_set(set_index, offset=16 * offset_lsb)
    await env.commit(table_bit(dark))
    await enable(env)
    scene = DarkScene(env, offset_lsb=offset_lsb.astype(float), noise=2.0, set_index=set_index)
    shadow = env.shadow(dark)

    # Every frame but the last
    await bench.arm(vm.CAP_MODE_DARK_MEAN, set_index, PASS_FRAMES)
    for _ in range(PASS_FRAMES - 1):
        env.send(scene.view()[0])
    await env.wait_idle()
    state = await capture_state(env)
    check(env, state == vm.CAP_ARMED, f"STATE {state} before the last frame, expected armed")

    # Last frame, then views of the set at full rate with the output never stalled
    env.source.link = LinkModel("full")
    env.sink.set_low(0.0)
    env.send(scene.view()[0])
    for _ in range(HOLD_VIEWS):
        env.send(scene.view()[0])

    # Writes bracketed by STATE pass
    for _ in range(POLL_LIMIT):
        if await capture_state(env) == vm.CAP_PASS:
            break
    else:
        check(env, False, "STATE never read as pass")
    answered = 0
    for number in range(PASS_WRITES):
        channel = int(env.rng.integers(0, env.num_chan))
        address = vm.table_address(vm.REGION_DARK, set_index, shadow, channel)
        resp = await env.axi_write(address, [int(env.rng.integers(0, 1 << 24))])
        state = await capture_state(env)
        check(env, state == vm.CAP_PASS, f"write {number}: STATE {state} after it, so it may have met the end of the pass")
        check(env, resp == RESP_SLVERR, f"write {number} to the owned dark shadow during the pass: response {resp}")
        answered += state == vm.CAP_PASS
    env.log.info(f"meetings: {answered} of {PASS_WRITES} writes answered inside the pass")

    # Let the pass end and check the captured table
    env.source.link = LinkModel("random", seed=f"{env.seed}/link_after")
    env.sink.set_low(0.1)
    await bench.finish()
    await env.swap(table_bit(dark))
    env.send(env.next_view(offset_lsb + env.rng.integers(100, 50_000, env.num_chan), kv=set_kv(env, set_index)))
    await env.finish()


# AXI writes during tracker walks


@cocotb.test()
async def writes_during_walk(dut):
    """AXI writes to the slice shadow while tracking is on get SLVERR, walks included.

    A writer keeps one-beat slice writes going while views stream, so that some are answered
    while a walk writes the shadow. Every walk must still match the tracker model, so no
    refused write reached the shadow.
    """
    env = VhcEnv(dut, units=TRACKER_UNITS)
    await env.start()
    env.log.info(f"meetings: {env.build.upper()} with {env.num_conv} converters, writes beside walks")
    scene = new_scene(env)
    await load_channel_tables(env, scene)
    drift_steps(env, scene)
    await env.write(vm.REG_CTRL, TRACK)

    state = {"run": True, "writes": 0, "refused": 0}

    async def writer() -> None:
        while state["run"]:
            bank = int(env.rng.integers(0, 2))
            set_index = int(env.rng.integers(0, env.num_sets))
            entry = int(env.rng.integers(0, vm.NUM_SLICES * env.num_conv))
            address = vm.table_address(vm.REGION_SLICE, set_index, bank, entry)
            resp = await env.axi_write(address, [int(env.rng.integers(0, 1 << 56))])
            state["writes"] += 1
            state["refused"] += resp == RESP_SLVERR

    task = cocotb.start_soon(writer())
    swaps = await read_count(env, "TRK_SWAP")
    for _ in range(WALK_VIEWS):
        env.send(env.next_view(scene.codes(env.view_number)))
    await env.wait_idle()
    state["run"] = False
    await task
    walks = await read_count(env, "TRK_SWAP") - swaps
    env.log.info(f"meetings: {state['writes']} slice writes, {state['refused']} refused, {walks} walks")
    check(env, state["writes"] > 0 and state["refused"] == state["writes"], "a slice write was not refused while tracking was on")
    check(env, walks > 0, "no walk ran beside the writes")
    await env.finish()


# Tracker walks beside the next view


@cocotb.test()
async def walk_beside_next_view(dut):
    """Walks that run while the next view streams, so the datapath's slice reads meet them.

    Views arrive back to back at full rate with the output never stalled. The datapath reads
    the slice table first and the walk waits, so every walk must still match the tracker
    model, and so must every view corrected with the walked tables.
    """
    env = VhcEnv(dut, units=TRACKER_UNITS)
    await env.start()
    env.log.info(f"meetings: {env.build.upper()} with {env.num_conv} converters, walks beside streaming views")
    scene = new_scene(env)
    await load_channel_tables(env, scene)
    drift_steps(env, scene)
    await env.write(vm.REG_CTRL, TRACK)

    env.source.link = LinkModel("full")
    env.sink.set_low(0.0)
    swaps = await read_count(env, "TRK_SWAP")
    for _ in range(BACK_TO_BACK_VIEWS):
        env.send(env.next_view(scene.codes(env.view_number)))
    await env.wait_idle()
    walks = await read_count(env, "TRK_SWAP") - swaps
    env.log.info(f"meetings: {walks} walks beside {BACK_TO_BACK_VIEWS} back-to-back views")
    check(env, walks == BACK_TO_BACK_VIEWS, f"{walks} walks for {BACK_TO_BACK_VIEWS} usable views")
    await env.finish()


# AXI reads of a table with a swap pending


@cocotb.test()
async def reads_during_pending_swap(dut):
    """AXI reads of both banks of a table whose swap waits for the end of a view.

    A read returns the stored entry of the physical bank, whatever its role, before and
    after the swap is taken. The view in progress keeps the old bank and the next uses the
    new one.
    """
    env = VhcEnv(dut)
    await env.start()
    env.log.info(f"meetings: {env.build.upper()} with {env.num_conv} converters, reads beside a pending swap")
    set_index = env.num_sets - 1
    dark = vm.dark_table(set_index)
    flat = vm.flat_table(set_index)
    gain = env.rng.integers(int(0.9 * vm.IDENTITY_GAIN), int(1.1 * vm.IDENTITY_GAIN), env.num_chan)
    await env.load_set(set_index, offset=env.rng.integers(0, 1 << 12, env.num_chan), gain=gain)
    await env.complete(table_bit(dark) | table_bit(flat))
    await enable(env)

    # Hold a view open at the table-read stage with its last samples missing
    env.sink.set_low(0.0)
    beats = env.next_view(env.random_codes(high=1 << 18), kv=set_kv(env, set_index))
    head, tail = split(beats, len(beats) - 8)
    env.send(head)
    while env.source.pending:
        await ClockCycles(dut.clk, 16)
    await ClockCycles(dut.clk, 64)
    view_open, _ = await env.apb.read(vm.REG_STATUS)
    check(env, view_open & 1, "no view open before the swap request")

    # Request the swap mid-view and read both banks while it is pending
    await env.swap(table_bit(dark) | table_bit(flat), wait=False)
    pending, _ = await env.apb.read(vm.REG_SWAP)
    check(env, pending & (table_bit(dark) | table_bit(flat)), f"SWAP reads {pending:#x} mid-view, the swap is not pending")
    for region in (vm.REGION_DARK, vm.REGION_FLAT):
        for bank in (0, 1):
            for resp_data in await env.axi_read(vm.table_address(region, set_index, bank, 0), 16):
                check(env, resp_data[1] == RESP_OKAY, f"read of bank {bank} with a swap pending: response {resp_data[1]}")
    still, _ = await env.apb.read(vm.REG_SWAP)
    check(env, still & (table_bit(dark) | table_bit(flat)), "swap taken before the view ended")

    # End the view, let the swap be taken and read again
    env.send(tail)
    await env.wait_swaps(table_bit(dark) | table_bit(flat))
    for region in (vm.REGION_DARK, vm.REGION_FLAT):
        for bank in (0, 1):
            await env.axi_read(vm.table_address(region, set_index, bank, 0), 16)
    env.sink.set_low(0.1)
    env.send(env.next_view(env.random_codes(high=1 << 18), kv=set_kv(env, set_index)))
    await env.finish()


# pytest entry points


def test_writes_during_pass_se():
    run_test(SE_SMALL, MODULE, "writes_during_pass", seed="meetings_pass_se")


def test_writes_during_pass_de():
    run_test(DE_SMALL, MODULE, "writes_during_pass", seed="meetings_pass_de")


def test_writes_during_walk_se():
    run_test(SE_WALK, MODULE, "writes_during_walk", seed="meetings_walk_se")


def test_writes_during_walk_de():
    run_test(DE_WALK, MODULE, "writes_during_walk", seed="meetings_walk_de")


def test_walk_beside_next_view_se():
    run_test(SE_LONG_WALK, MODULE, "walk_beside_next_view", seed="meetings_next_view_se")


def test_reads_during_pending_swap_se():
    run_test(SE_SMALL, MODULE, "reads_during_pending_swap", seed="meetings_swap_se")


def test_reads_during_pending_swap_de():
    run_test(DE_SMALL, MODULE, "reads_during_pending_swap", seed="meetings_swap_de")
