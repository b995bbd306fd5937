"""Photon-counting engine reset from random state, in mid-traffic, and the first access after it."""

from __future__ import annotations

from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tb.runner import run_test
from test_pcd_regs import (
    COEF_WORDS,
    EVENT_MASK,
    ID_VALUE,
    PCD_SMALL,
    PLAIN_REGISTERS,
    REG_CTRL,
    REG_ID,
    REG_IRQ_ENABLE,
    REG_RATE_SCALE,
    REG_STATUS,
    REG_SWAP,
    REG_TABLE_ID,
    REG_TABLE_VALID,
    STATUS_IDLE,
    STATUS_SWAP_PENDING,
    SYNC_CYCLES,
    TABLE_COEF,
    TABLE_PIXEL,
    VIEW_NO_CAL,
    ModelMirror,
    PcdBench,
    limited_counts,
    orphan_beats,
    random_tables,
    reset_value,
    set_geometry,
    sharing_tables,
    started,
    upload_set,
    view_beats,
)
from test_pcd_tables import RATE_SCALE, SEGMENTS_USED, swap_in

MODULE = Path(__file__).stem
RESET_HOLD_CYCLES = 6
MOMENT_LIMIT = 6000
SERVE_LIMIT = 40
FIRST_VIEW = 0xF1257
COUNT_HIGH = 3000


async def check_reset_values(bench: PcdBench, skip=()) -> None:
    """Every register (TABLE_DATA aside, since a read moves TABLE_ADDR) at its reset value."""
    for register in PLAIN_REGISTERS:
        if register.name in skip:
            continue
        data, error = await bench.read(register.offset)
        want = reset_value(bench, register)
        bench.check((data, error) == (want, False), f"{register.name} after reset: {data:#010x}/{int(error)}, expected {want:#010x}")


async def busy_state(bench: PcdBench, mirror: ModelMirror) -> dict:
    """Registers away from reset, both sets valid, set 1 active, events raised."""
    active = sharing_tables(f"{bench.seed}/active", bench, 0xAC71)
    shadow = random_tables(f"{bench.seed}/shadow", bench, 0x5AD0)
    await bench.set(REG_IRQ_ENABLE, EVENT_MASK)
    await bench.set(REG_CTRL, 1)
    await set_geometry(bench, 16, 8)
    await bench.set(REG_RATE_SCALE, RATE_SCALE)
    await swap_in(bench, active, SEGMENTS_USED)
    await upload_set(bench, shadow, SEGMENTS_USED)
    bench.send(orphan_beats(2))
    await bench.wait_idle()
    mirror.check_all_out()
    bench.check(int(bench.dut.irq.value) == 1, "irq low before the reset with events enabled")
    return {"active": active, "shadow": shadow}


async def reset_and_first_access(bench: PcdBench, mirror: ModelMirror, during_sync: bool, tasks=()) -> None:
    """Reset between edges, hold it, release it, and offer a header and an APB write at once.

    Without during_sync the transfers are offered from the first cycle after the two
    synchronizer cycles; with it, from the second synchronizer cycle, so they wait for the ports.
    """
    dut = bench.dut
    cut = bench.out[-1].kind if bench.out else None
    await bench.assert_reset()
    for task in tasks:
        task.cancel()

    # Offer transfers while in reset. The bench's monitor takes nothing in reset, so the
    # ready and valid outputs that hold_reset checks low are what shows nothing is taken.
    dut.s_axis_tvalid.value = 1
    dut.s_axis_tuser.value = 1
    dut.s_axis_tdata.value = 0xBAD
    dut.psel.value = 1
    dut.penable.value = 1
    dut.pwrite.value = 0
    dut.paddr.value = REG_ID
    await bench.hold_reset(RESET_HOLD_CYCLES)
    await FallingEdge(dut.clk)
    bench._idle_inputs()
    bench.hold_output = False
    bench.ready_low_probability = 0.0
    bench.gap_probability = 0.0
    await bench.release_reset()
    release = bench.release_cycle
    mirror.restart()
    bench.log.info(f"reset: released in cycle {release}, the last beat out before it was a {cut}")

    # Offer a view on s_axis and a CTRL write on APB
    offer = release + 1 if during_sync else release + SYNC_CYCLES
    counts = limited_counts(f"{bench.seed}/first", 40, COUNT_HIGH, invalid=1)
    bench.send(view_beats(FIRST_VIEW, counts), at=offer)

    async def first_write() -> bool:
        if offer - 1 > bench.cycle:
            await bench.mid_cycle(offer - 1)
        return await bench.apb.write(REG_CTRL, 1)

    write_task = cocotb.start_soon(first_write())
    if during_sync:
        bench.in_reset = False
    await bench.wait_sync()
    bench.in_reset = False

    # Note when each port opens
    ready_at = {}
    for _ in range(SERVE_LIMIT):
        await FallingEdge(dut.clk)
        await ReadOnly()
        for name in ("s_axis_tready", "pready"):
            value = getattr(dut, name).value
            if name not in ready_at and value.is_resolvable and int(value):
                ready_at[name] = bench.cycle - release
    error = await write_task
    access = bench.accesses[-1]
    bench.check(not error, "first APB write after reset refused")
    bench.check(
        access.first_access == offer + 1 and access.cycle - release < SERVE_LIMIT,
        f"first APB write: access from cycle {access.first_access - release} to {access.cycle - release} after the release",
    )
    if not during_sync:
        bench.check(
            access.cycle == access.first_access + 1,
            f"first APB write completed in access cycle {access.cycle - access.first_access + 1}, expected the second",
        )
    headers = [cycle for cycle, _, user, _ in bench.accepted if user and cycle >= release]
    bench.check(headers and headers[0] - release < SERVE_LIMIT, "first header after reset not taken")
    bench.log.info(
        f"reset: ports open {ready_at} cycles after the release, transfers offered at {offer - release}, "
        f"header taken at {headers[0] - release if headers else None}, APB write done at {access.cycle - release}"
    )


async def check_after_reset(bench: PcdBench, mirror: ModelMirror, tables: dict) -> None:
    """Registers at reset, both sets invalid, table contents kept, the first view identity, then traffic."""
    await bench.wait_idle()
    await check_reset_values(bench, skip=("CTRL", "IRQ_STATUS") + tuple(f"COUNT_{index}" for index in range(18)))
    await bench.expect_read(REG_CTRL, 1, "CTRL written by the first access")
    await bench.expect_read(REG_STATUS, STATUS_IDLE, "STATUS after reset: no valid set, no swap pending, set 0 active")

    # Expect the first view dropped whole, because ENABLE was still 0 at its header
    mirror.check_all_out()
    bench.check(not bench.views_out(mirror.out_base), "the view whose header came before the first CTRL write left")
    await mirror.check_counters()

    # Send a view on set 0, not valid, though a swap to a valid set was pending before
    bench.send(view_beats(FIRST_VIEW, limited_counts(f"{bench.seed}/identity", 40, COUNT_HIGH, invalid=1)))
    await bench.wait_idle()
    mirror.check_all_out()
    first = bench.views_out(mirror.out_base)
    bench.check(len(first) == 1, f"{len(first)} views out after reset, expected 1")
    if first:
        bench.check(
            first[0][0].table_id == 0 and first[0][-1].status & VIEW_NO_CAL,
            f"first view after reset: TABLE_ID {first[0][0].table_id:#x}, status {first[0][-1].status:#x}",
        )

    # Read set 1, the shadow again, as written before the reset
    got = np.array(await bench.readback(TABLE_COEF, 0, COEF_WORDS), dtype=np.int64)
    bench.check((got == tables["active"].port_words(TABLE_COEF)).all(), "set 1 coefficients lost in the reset")
    got = np.array(await bench.readback(TABLE_PIXEL, 0, 64), dtype=np.int64)
    bench.check((got == tables["active"].port_words(TABLE_PIXEL)[:64]).all(), "set 1 pixel table lost in the reset")

    # Mark set 1 valid again, swap it in, and stream with gaps and stalls
    await bench.set(REG_TABLE_ID, 0xAF7E)
    await bench.set(REG_TABLE_VALID, 1)
    await bench.set(REG_SWAP, 1)
    await set_geometry(bench, 16, 8)
    await bench.set(REG_RATE_SCALE, RATE_SCALE)
    bench.gap_probability = 0.2
    bench.ready_low_probability = 0.3
    for number in range(3):
        bench.send(view_beats(FIRST_VIEW + 1 + number, limited_counts(f"{bench.seed}/after{number}", 128, COUNT_HIGH, invalid=2)))
    await bench.wait_idle()
    mirror.check_all_out()
    await mirror.check_counters()


# Tests


@cocotb.test()
async def reset_from_random_state(dut):
    """Outputs low from the second edge in reset after random initial state, every register at reset, identity views."""
    bench = await started(dut)
    mirror = ModelMirror(bench, check_table_reads=False)
    await check_reset_values(bench)
    await bench.set(REG_CTRL, 1)
    await set_geometry(bench, 16, 4)
    for number in range(2):
        bench.send(view_beats(number, limited_counts(f"{bench.seed}/view{number}", 64, 65534, invalid=2)))
    await bench.wait_idle()
    mirror.check_all_out()
    await mirror.check_counters()
    bench.finish()


async def reset_at_moment(dut, moment: str, during_sync: bool = False) -> None:
    bench = await started(dut)
    mirror = ModelMirror(bench)
    tables = await busy_state(bench, mirror)

    # Send views with output stalls, the last one left open
    if moment == "output_stalled":
        bench.hold_output = True
    else:
        bench.ready_low_probability = 0.5
    bench.gap_probability = 0.1
    for number in range(6):
        bench.send(view_beats(0x600 + number, limited_counts(f"{bench.seed}/traffic{number}", 128, COUNT_HIGH, invalid=2)))
    bench.send(view_beats(0x606, limited_counts(f"{bench.seed}/open", 100, COUNT_HIGH), trailer=None))

    # Run APB reads and writes of registers that reset clears
    async def apb_traffic():
        value = 0
        while True:
            await bench.apb.read(REG_ID)
            await bench.apb.write(REG_IRQ_ENABLE, value & EVENT_MASK)
            value += 1

    # Wait for the moment
    reached = False
    for _ in range(MOMENT_LIMIT):
        views = bench.views_out(mirror.out_base)
        if moment == "packet_cut":
            reached = len(views) >= 2 and not views[-1][-1].last and 3 < len(views[-1]) < 100
        elif moment == "output_stalled":
            reached = bench.stall_cycles > 100
        else:
            reached = not bench.queue and not bench.offering
        if reached:
            break
        await RisingEdge(dut.clk)
    bench.check(reached, f"never reached the moment {moment}")
    if moment == "view_open":
        await bench.set(REG_SWAP, 1)
        await bench.cycles(50)
        status = await bench.get(REG_STATUS)
        bench.check(status & STATUS_SWAP_PENDING, f"STATUS {status:#x} without a pending swap before the reset")
    task = cocotb.start_soon(apb_traffic())
    await bench.cycles(7)
    bench.log.info(f"reset: moment {moment} at cycle {bench.cycle}, {len(bench.out)} beats out, {len(bench.queue)} queued")
    await reset_and_first_access(bench, mirror, during_sync, tasks=[task])
    await check_after_reset(bench, mirror, tables)
    bench.finish()


@cocotb.test()
async def reset_view_cut(dut):
    """Reset with a view part sent on m_axis: it never completes and the next beat out is a header."""
    await reset_at_moment(dut, "packet_cut")


@cocotb.test()
async def reset_output_stalled(dut):
    """Reset with the output held and the input backpressured, transfers offered during the synchronization."""
    await reset_at_moment(dut, "output_stalled", during_sync=True)


@cocotb.test()
async def reset_view_open(dut):
    """Reset with a view open at the input and a swap pending: the swap is dropped."""
    await reset_at_moment(dut, "view_open")


@cocotb.test()
async def reset_while_idle(dut):
    """Reset of an idle block, then transfers in the first cycle after the synchronization."""
    bench = await started(dut)
    mirror = ModelMirror(bench)
    tables = await busy_state(bench, mirror)
    await bench.cycles(10)
    await reset_and_first_access(bench, mirror, during_sync=False)
    await check_after_reset(bench, mirror, tables)
    await bench.expect_read(REG_ID, ID_VALUE, "ID at the end")
    bench.finish()


# pytest entry points


def test_reset_from_random_state():
    for name in ("pcd_reset_random_a", "pcd_reset_random_b", "pcd_reset_random_c"):
        run_test(PCD_SMALL, MODULE, "reset_from_random_state", seed=name)


def test_reset_view_cut():
    run_test(PCD_SMALL, MODULE, "reset_view_cut", seed="pcd_reset_view_cut")


def test_reset_output_stalled():
    run_test(PCD_SMALL, MODULE, "reset_output_stalled", seed="pcd_reset_output_stalled")


def test_reset_view_open():
    run_test(PCD_SMALL, MODULE, "reset_view_open", seed="pcd_reset_view_open")


def test_reset_while_idle():
    run_test(PCD_SMALL, MODULE, "reset_while_idle", seed="pcd_reset_idle")
