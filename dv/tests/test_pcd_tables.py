"""Photon-counting engine table port, table sets and swaps."""

from __future__ import annotations

from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from model import vhc_pcd_model as pm
from tb.runner import run_test, seed_value
from test_pcd_regs import (
    CURVE_WORDS,
    COEF_WORDS,
    FLAG,
    PCD_SMALL,
    REG_ACTIVE_TABLE_ID,
    REG_CTRL,
    REG_RATE_SCALE,
    REG_STATUS,
    REG_SWAP,
    REG_TABLE_ADDR,
    REG_TABLE_DATA,
    REG_TABLE_ID,
    REG_TABLE_SEL,
    REG_TABLE_VALID,
    STATUS_ACTIVE_SET,
    STATUS_ACTIVE_VALID,
    STATUS_IDLE,
    STATUS_SHADOW_BUSY,
    STATUS_SHADOW_VALID,
    STATUS_SWAP_PENDING,
    STATUS_VIEW_OPEN,
    TABLE_COEF,
    TABLE_CURVE,
    TABLE_PIXEL,
    VIEW_NO_CAL,
    ModelMirror,
    PcdBench,
    limited_counts,
    random_tables,
    set_geometry,
    sharing_tables,
    started,
    upload_set,
    view_beats,
)

MODULE = Path(__file__).stem

# Rate scale and curve segments of the stream tests: counts up to 3,000 with dead times up to
# 4,095 give u below 7,400, inside the first 32 segments
RATE_SCALE = 10_000
SEGMENTS_USED = 32
COUNT_HIGH = 3000
STALL_WAIT_CYCLES = 50


# Helpers


async def table_state(bench: PcdBench) -> dict:
    """The table registers that a refused request must leave alone."""
    names = {
        "TABLE_ID": REG_TABLE_ID,
        "ACTIVE_TABLE_ID": REG_ACTIVE_TABLE_ID,
        "TABLE_SEL": REG_TABLE_SEL,
        "TABLE_ADDR": REG_TABLE_ADDR,
        "TABLE_VALID": REG_TABLE_VALID,
    }
    return {name: await bench.get(address) for name, address in names.items()}


async def expect_refused(bench: PcdBench, address: int, data: int | None, why: str) -> None:
    """A write (data given) or a read that must get pslverr."""
    if data is None:
        _, error = await bench.read(address)
        what = f"read of {address:#05x}"
    else:
        error = await bench.write(address, data)
        what = f"write of {data:#x} to {address:#05x}"
    bench.check(error, f"{what} {why}: not refused")


async def refused_while(bench: PcdBench, why: str) -> None:
    """Every shadow request of the refusal table refused, nothing changed, other table registers served."""
    before = await table_state(bench)
    status_before = await bench.get(REG_STATUS)
    await expect_refused(bench, REG_TABLE_DATA, 0x5A5, why)
    await expect_refused(bench, REG_TABLE_DATA, None, why)
    await expect_refused(bench, REG_TABLE_ID, 0xBAD0_0000 | before["TABLE_ID"] & 0xFFFF, why)
    await expect_refused(bench, REG_TABLE_VALID, 1 - before["TABLE_VALID"], why)
    await expect_refused(bench, REG_TABLE_VALID, before["TABLE_VALID"], why)
    after = await table_state(bench)
    bench.check(after == before, f"{why}: table registers {after} after refused requests, {before} before")

    # Serve the port registers themselves
    await bench.set(REG_TABLE_SEL, before["TABLE_SEL"])
    await bench.set(REG_TABLE_ADDR, before["TABLE_ADDR"])
    error = await bench.write(REG_ACTIVE_TABLE_ID, 0xFFFFFFFF)
    bench.check(not error, f"{why}: write to the RO ACTIVE_TABLE_ID refused")
    status = await bench.get(REG_STATUS)
    bench.check(
        status & ~STATUS_IDLE == status_before & ~STATUS_IDLE,
        f"{why}: STATUS {status:#x} after refused requests, {status_before:#x} before",
    )


async def swap_in(bench: PcdBench, tables: pm.TableSet, segments: int = SEGMENTS_USED) -> None:
    """Upload a set to the shadow, request a swap and let an empty view take it."""
    await upload_set(bench, tables, segments)
    await bench.set(REG_SWAP, 1)
    bench.send(view_beats(0xE0E0, np.zeros((0, 4))))
    await bench.wait_idle()
    active = await bench.get(REG_ACTIVE_TABLE_ID)
    bench.check(active == tables.table_id, f"ACTIVE_TABLE_ID {active:#x} after the swap, expected {tables.table_id:#x}")


def header_ids(views) -> list[int]:
    return [view[0].table_id for view in views if view and view[0].user]


async def wait_for(bench: PcdBench, condition, limit: int, what: str) -> bool:
    for _ in range(limit):
        if condition():
            return True
        await FallingEdge(bench.dut.clk)
    bench.error(f"{what} not reached within {limit} cycles")
    return False


def headers_taken(bench: PcdBench) -> int:
    return sum(1 for _, _, user, _ in bench.accepted if user)


# Upload and readback


@cocotb.test()
async def upload_and_readback(dut):
    """Every table written through the port with junk in the unused bits, read back, and the curve staging."""
    bench = await started(dut)
    mirror = ModelMirror(bench)
    rng = np.random.default_rng(seed_value(f"{bench.seed}/words"))

    # Store a segment by its last word alone after reset
    await bench.upload(TABLE_CURVE, 5 * 8 + 7, [0x2ABCD])
    got = await bench.readback(TABLE_CURVE, 5 * 8, 8)
    bench.check(got == [0] * 7 + [0x2ABCD], f"segment 5 after writing only its word 7: {[hex(word) for word in got]}")

    # Write and read every word of every table
    tables = ((TABLE_PIXEL, bench.max_pixels, 0x1FFF), (TABLE_CURVE, CURVE_WORDS, 0x3FFFF), (TABLE_COEF, COEF_WORDS, 0xFFFF))
    for table, size, mask in tables:
        words = rng.integers(0, 1 << 32, size, dtype=np.int64)
        await bench.upload(table, 0, words.tolist())
        await bench.expect_read(REG_TABLE_ADDR, size, f"TABLE_ADDR after {size} writes to table {table}")
        got = np.array(await bench.readback(table, 0, size), dtype=np.int64)
        await bench.expect_read(REG_TABLE_ADDR, size, f"TABLE_ADDR after {size} reads of table {table}")
        wrong = np.flatnonzero(got != words & mask)
        bench.check(not wrong.size, f"table {table}: {wrong.size} words read back wrong, first at {wrong[:1]}")
        bench.log.info(f"tables: table {table}, {size} words written and read back")

    # Keep words 0 to 6 of a segment aside until word 7 comes
    stored = (await bench.readback(TABLE_CURVE, 9 * 8, 8))
    fresh = rng.integers(0, 1 << 18, 8).tolist()
    await bench.upload(TABLE_CURVE, 9 * 8, fresh[:7])
    got = await bench.readback(TABLE_CURVE, 9 * 8, 8)
    bench.check(got == stored, f"segment 9 changed before its word 7: {got} after {stored}")
    await bench.upload(TABLE_CURVE, 9 * 8 + 7, fresh[7:])
    got = await bench.readback(TABLE_CURVE, 9 * 8, 8)
    bench.check(got == fresh, f"segment 9 after word 7: {got}, expected {fresh}")

    # Rewrite two words of the segment
    await bench.upload(TABLE_CURVE, 9 * 8 + 3, [0x11111])
    await bench.upload(TABLE_CURVE, 9 * 8 + 7, [0x22222])
    want = fresh[:3] + [0x11111] + fresh[4:7] + [0x22222]
    got = await bench.readback(TABLE_CURVE, 9 * 8, 8)
    bench.check(got == want, f"segment 9 after rewriting words 3 and 7: {got}, expected {want}")
    await bench.expect_read(REG_TABLE_VALID, 0, "TABLE_VALID after the uploads")
    mirror.sync()
    bench.finish()


@cocotb.test()
async def addresses_out_of_range(dut):
    """An access at or beyond a table's size is refused and leaves TABLE_ADDR and the valid bit alone."""
    bench = await started(dut)
    mirror = ModelMirror(bench)
    for table, size in ((TABLE_PIXEL, bench.max_pixels), (TABLE_CURVE, CURVE_WORDS), (TABLE_COEF, COEF_WORDS)):
        await bench.set(REG_TABLE_SEL, table)
        await bench.set(REG_TABLE_ADDR, size - 1)
        await bench.set(REG_TABLE_DATA, 0x155)
        await bench.expect_read(REG_TABLE_ADDR, size, f"table {table}: TABLE_ADDR after writing the last word")
        await bench.set(REG_TABLE_VALID, 1)
        for address in (size, size + 1, 0xFFFF):
            await bench.set(REG_TABLE_ADDR, address)
            await expect_refused(bench, REG_TABLE_DATA, 0x2AA, f"at {address:#x} of table {table}")
            await expect_refused(bench, REG_TABLE_DATA, None, f"at {address:#x} of table {table}")
            await bench.expect_read(REG_TABLE_ADDR, address, f"table {table}: TABLE_ADDR after refused accesses")
            await bench.expect_read(REG_TABLE_VALID, 1, f"table {table}: TABLE_VALID after a refused write")

        # Read the last word again, stepping past the end
        await bench.set(REG_TABLE_ADDR, size - 1)
        await bench.expect_read(REG_TABLE_DATA, 0x155, f"table {table}: last word")
        await bench.expect_read(REG_TABLE_ADDR, size, f"table {table}: TABLE_ADDR after reading the last word")
    mirror.sync()
    await bench.check_refused("after out-of-range accesses")
    bench.finish()


# Valid bits, TABLE_ID and SWAP


@cocotb.test()
async def valid_bits_and_swap_requests(dut):
    """What clears the shadow's valid bit, SWAP refused to an invalid shadow, and the pending state."""
    bench = await started(dut)
    mirror = ModelMirror(bench, check_table_reads=False)
    await bench.expect_read(REG_TABLE_ID, 0, "TABLE_ID after reset")
    await bench.expect_read(REG_ACTIVE_TABLE_ID, 0, "ACTIVE_TABLE_ID after reset")

    # Name the shadow
    await bench.set(REG_TABLE_ID, 0xAAAA0001)
    await bench.expect_read(REG_TABLE_ID, 0xAAAA0001, "TABLE_ID")
    await bench.expect_read(REG_ACTIVE_TABLE_ID, 0, "ACTIVE_TABLE_ID after a TABLE_ID write")

    # Refuse SWAP to an invalid shadow
    await expect_refused(bench, REG_SWAP, 1, "with the shadow not valid")
    await bench.expect_read(REG_STATUS, STATUS_IDLE, "STATUS after a refused SWAP")

    # Clear the valid bit by writes only
    clearing = (
        ("a pixel word", REG_TABLE_DATA, TABLE_PIXEL),
        ("a staged curve word", REG_TABLE_DATA, TABLE_CURVE),
        ("a coefficient", REG_TABLE_DATA, TABLE_COEF),
        ("TABLE_ID", REG_TABLE_ID, TABLE_PIXEL),
    )
    for what, address, table in clearing:
        await bench.set(REG_TABLE_SEL, table)
        await bench.set(REG_TABLE_ADDR, 2)
        await bench.set(REG_TABLE_VALID, 1)
        await bench.get(REG_TABLE_DATA)
        await bench.set(REG_TABLE_SEL, table)
        await bench.set(REG_TABLE_ADDR, 2)
        await bench.expect_read(REG_TABLE_VALID, 1, f"TABLE_VALID after a read and port register writes ({what})")
        await bench.expect_read(REG_STATUS, STATUS_IDLE | STATUS_SHADOW_VALID, "STATUS with the shadow valid")
        await bench.set(address, 0xAAAA0001 if address == REG_TABLE_ID else 0x123)
        await bench.expect_read(REG_TABLE_VALID, 0, f"TABLE_VALID after writing {what}")
    await bench.set(REG_TABLE_VALID, 1)
    await bench.set(REG_TABLE_VALID, 0)
    await bench.expect_read(REG_TABLE_VALID, 0, "TABLE_VALID after writing 0")
    await bench.set(REG_TABLE_VALID, 0xFFFFFFFF)
    await bench.expect_read(REG_TABLE_VALID, 1, "TABLE_VALID after writing all ones")

    # Write 0 to SWAP
    await bench.set(REG_SWAP, 0)
    await bench.expect_read(REG_STATUS, STATUS_IDLE | STATUS_SHADOW_VALID, "STATUS after writing 0 to SWAP")

    # Request a swap twice with no header
    await bench.set(REG_SWAP, 1)
    pending = STATUS_IDLE | STATUS_SHADOW_VALID | STATUS_SWAP_PENDING
    await bench.expect_read(REG_STATUS, pending, "STATUS with a swap pending")
    await bench.expect_read(REG_SWAP, 0, "SWAP")
    await refused_while(bench, "while a swap is pending")
    await bench.set(REG_SWAP, 1)
    await bench.expect_read(REG_STATUS, pending, "STATUS after a second SWAP")
    await bench.cycles(200)
    await bench.expect_read(REG_STATUS, pending, "STATUS 200 cycles later with no header")

    # Take it with an empty view
    await bench.set(REG_CTRL, 1)
    start = len(bench.out)
    bench.send(view_beats(1, np.zeros((0, 4))))
    await bench.wait_idle()
    views = bench.views_out(start)
    bench.check(header_ids(views) == [0xAAAA0001], f"header TABLE_ID {[hex(value) for value in header_ids(views)]}, expected [0xaaaa0001]")
    bench.check(views and not views[0][-1].status & VIEW_NO_CAL, "view after the swap to a valid set flagged NO_CAL")
    await bench.expect_read(REG_STATUS, STATUS_IDLE | STATUS_ACTIVE_VALID | STATUS_ACTIVE_SET, "STATUS after the swap")
    await bench.expect_read(REG_ACTIVE_TABLE_ID, 0xAAAA0001, "ACTIVE_TABLE_ID after the swap")
    await bench.expect_read(REG_TABLE_ID, 0, "TABLE_ID of the new shadow")
    await bench.expect_read(REG_TABLE_VALID, 0, "TABLE_VALID of the new shadow")

    # Swap back to set 0
    await bench.set(REG_TABLE_ID, 0xBBBB0002)
    await bench.set(REG_TABLE_VALID, 1)
    await bench.set(REG_SWAP, 1)
    start = len(bench.out)
    bench.send(view_beats(2, np.zeros((0, 4))))
    await bench.wait_idle()
    bench.check(header_ids(bench.views_out(start)) == [0xBBBB0002], "header TABLE_ID after the swap back")
    await bench.expect_read(REG_STATUS, STATUS_IDLE | STATUS_ACTIVE_VALID | STATUS_SHADOW_VALID, "STATUS after the swap back")
    await bench.expect_read(REG_ACTIVE_TABLE_ID, 0xBBBB0002, "ACTIVE_TABLE_ID after the swap back")
    await bench.expect_read(REG_TABLE_ID, 0xAAAA0001, "TABLE_ID after the swap back")
    mirror.check_all_out()
    await bench.check_refused("after the valid-bit sequence")
    bench.finish()


@cocotb.test()
async def identity_without_valid_set(dut):
    """With no valid set the block applies the identity, y = 16 C, and flags NO_CAL, invalid pixels still repaired."""
    bench = await started(dut)
    mirror = ModelMirror(bench)
    await bench.set(REG_CTRL, 1)
    await set_geometry(bench, 16, 4)
    await bench.set(REG_RATE_SCALE, 0xFFFF)

    # Load a valid shadow without swapping it in
    await upload_set(bench, random_tables(f"{bench.seed}/shadow", bench, 0x51AD), SEGMENTS_USED)
    start = len(bench.out)
    views = []
    for number in range(3):
        counts = limited_counts(f"{bench.seed}/identity{number}", 64, high=65534, invalid=3)
        views.append(counts)
        bench.send(view_beats(number, counts))
    await bench.wait_idle()
    mirror.check_all_out()

    # Check 16 C and NO_CAL on valid pixels, and NO_CAL in every trailer
    outputs = bench.views_out(start)
    bench.check(len(outputs) == 3, f"{len(outputs)} views out, expected 3")
    for number, (view, counts) in enumerate(zip(outputs, views)):
        bench.check(view[0].table_id == 0, f"view {number}: header TABLE_ID {view[0].table_id:#x}, expected the active set's 0")
        bench.check(view[-1].status & VIEW_NO_CAL, f"view {number}: trailer status {view[-1].status:#x} without NO_CAL")
        for pixel, beat in enumerate(view[1:-1]):
            bench.check(beat.flags & FLAG["NO_CAL"], f"view {number} pixel {pixel}: flags {beat.flags:#x} without NO_CAL")
            invalid = (counts[pixel] == 0xFFFF).any() or (counts[pixel][:-1] < counts[pixel][1:]).any()
            if invalid:
                bench.check(
                    beat.flags & (FLAG["INTERPOLATED"] | FLAG["UNRECOVERED"]),
                    f"view {number} pixel {pixel}: invalid but not repaired",
                )
            else:
                want = [16 * int(value) for value in counts[pixel]]
                got = [beat.y(b) for b in range(4)]
                bench.check(got == want, f"view {number} pixel {pixel}: y {got}, expected 16 C = {want}")
    bench.finish()


# Swaps in a running stream


@cocotb.test()
async def swap_mid_stream(dut):
    """SWAP written mid-view is taken at the next header: earlier views use the old set, that view and later ones the new."""
    bench = await started(dut)
    mirror = ModelMirror(bench)
    await bench.set(REG_CTRL, 1)
    await set_geometry(bench, 16, 4)
    await bench.set(REG_RATE_SCALE, RATE_SCALE)
    old = random_tables(f"{bench.seed}/old", bench, 0x01D0_0001)
    new = sharing_tables(f"{bench.seed}/new", bench, 0x0E70_0002)
    await swap_in(bench, old)
    await upload_set(bench, new, SEGMENTS_USED)

    # Send six views back to back with random output stalls, SWAP inside view 2
    bench.ready_low_probability = 0.1
    start = len(bench.out)
    headers_before = headers_taken(bench)
    for number in range(6):
        bench.send(view_beats(0x100 + number, limited_counts(f"{bench.seed}/view{number}", 64, COUNT_HIGH, invalid=2)))
    await wait_for(bench, lambda: headers_taken(bench) == headers_before + 3 and not bench.accepted[-1][2], 2000, "view 2 open")
    await bench.set(REG_SWAP, 1)
    swap_done = bench.accesses[-1].cycle
    status = await bench.get(REG_STATUS)
    status_cycle = bench.accesses[-1].cycle
    await bench.wait_idle()
    trailers = [cycle for cycle, _, user, last in bench.accepted if last and not user]
    headers = [cycle for cycle, _, user, _ in bench.accepted if user]
    view2_header, view3_header = headers[headers_before + 2], headers[headers_before + 3]
    bench.check(
        view2_header < swap_done < trailers[-4],
        f"SWAP completed in cycle {swap_done}, not inside view 2 ({view2_header} to {trailers[-4]})",
    )
    if status_cycle < view3_header:
        bench.check(status & STATUS_SWAP_PENDING and status & STATUS_VIEW_OPEN, f"STATUS {status:#x} mid-view with a swap pending")
    ids = header_ids(bench.views_out(start))
    want = [old.table_id] * 3 + [new.table_id] * 3
    bench.check(ids == want, f"header TABLE_IDs {[hex(value) for value in ids]}, expected {[hex(value) for value in want]}")
    mirror.check_all_out()
    await bench.expect_read(REG_ACTIVE_TABLE_ID, new.table_id, "ACTIVE_TABLE_ID after the swap")
    await bench.expect_read(REG_TABLE_ID, old.table_id, "TABLE_ID of the shadow after the swap")
    await mirror.check_counters()
    bench.finish()


@cocotb.test()
async def swap_meets_header(dut):
    """SWAP written in the cycle of a header's handshake stays pending for the next header."""
    bench = await started(dut)
    mirror = ModelMirror(bench, check_table_reads=False)
    await bench.set(REG_CTRL, 1)
    await set_geometry(bench, 4, 1)

    # Make both sets valid, with TABLE_IDs 0x5E70 and 0x5E71
    await bench.set(REG_TABLE_ID, 0x5E71)
    await bench.set(REG_TABLE_VALID, 1)
    await bench.set(REG_SWAP, 1)
    bench.send(view_beats(0, np.zeros((0, 4))))
    await bench.wait_idle()
    await bench.set(REG_TABLE_ID, 0x5E70)
    await bench.set(REG_TABLE_VALID, 1)
    ids = {0: 0x5E70, 1: 0x5E71}
    active = 1
    number = 1

    # Put the header in the SWAP write's first access cycle, its completion cycle, or the cycle after
    for moment in ("first", "complete", "after", "complete", "first"):
        await bench.wait_idle()
        start = len(bench.out)
        bench.send(view_beats(number, np.zeros((0, 4))), at=1 << 40)
        bench.trigger = (REG_SWAP, moment)
        error = await bench.write(REG_SWAP, 1)
        bench.check(not error, f"SWAP ({moment}) refused")
        done = bench.accesses[-1]
        await bench.wait_idle()
        header = [cycle for cycle, _, user, _ in bench.accepted if user][-1]
        planned = {"first": done.first_access, "complete": done.cycle, "after": done.cycle + 1}[moment]
        bench.check(header == planned, f"{moment}: header taken in cycle {header}, planned {planned}")
        taken = moment == "after"
        got = header_ids(bench.views_out(start))
        want = [ids[1 - active] if taken else ids[active]]
        bench.check(
            got == want,
            f"header in the SWAP's {moment} cycle: TABLE_ID {[hex(value) for value in got]}, expected {[hex(value) for value in want]}",
        )
        status = await bench.get(REG_STATUS)
        bench.check(bool(status & STATUS_SWAP_PENDING) != taken, f"header in the SWAP's {moment} cycle: STATUS {status:#x}")
        bench.log.info(f"tables: header in the SWAP write's {moment} cycle, swap {'taken' if taken else 'left pending'}")
        number += 1
        if not taken:
            start = len(bench.out)
            bench.send(view_beats(number, np.zeros((0, 4))))
            await bench.wait_idle()
            got = header_ids(bench.views_out(start))
            bench.check(got == [ids[1 - active]], f"the next header after the {moment} meeting: TABLE_ID {[hex(value) for value in got]}")
            number += 1
        active = 1 - active
    mirror.check_all_out()
    bench.finish()


async def plan_table_write(bench: PcdBench, latency: int, header_at: int, offset: int, address: int, data: int) -> bool:
    """A header offered from cycle header_at and a write completing offset cycles after it; returns pslverr."""
    done = header_at + offset
    setup = done - latency
    await bench.mid_cycle(setup - 1)
    error = await bench.write(address, data)
    bench.check(bench.accesses[-1].cycle == done, f"table write completed in cycle {bench.accesses[-1].cycle}, planned {done}")
    return error


@cocotb.test()
async def table_write_meets_swap(dut):
    """A table write in the cycle a header takes a pending swap is refused, as are those in the next four cycles."""
    bench = await started(dut)
    mirror = ModelMirror(bench, check_table_reads=False)
    await bench.set(REG_CTRL, 1)
    await set_geometry(bench, 4, 1)
    await bench.set(REG_TABLE_ID, 0x7AB1)
    await bench.set(REG_TABLE_VALID, 1)
    await bench.set(REG_SWAP, 1)
    bench.send(view_beats(0, np.zeros((0, 4))))
    await bench.wait_idle()
    await bench.set(REG_TABLE_ID, 0x7AB0)
    await bench.set(REG_TABLE_VALID, 1)

    # Measure the table group's completion time when idle
    await bench.set(REG_TABLE_ID, 0x7AB0)
    latency = bench.accesses[-1].cycle - bench.accesses[-1].first_access + 1
    await bench.set(REG_TABLE_VALID, 1)
    bench.log.info(f"tables: a TABLE_ID write completes in access cycle {latency}")

    # Put the header in the completion cycle of a TABLE_ID write and of a TABLE_DATA write
    number = 1
    for address in (REG_TABLE_ID, REG_TABLE_DATA):
        await bench.wait_idle()
        await bench.set(REG_TABLE_SEL, TABLE_COEF)
        await bench.set(REG_TABLE_ADDR, 7)
        await bench.set(REG_SWAP, 1)
        bench.send(view_beats(number, np.zeros((0, 4))), at=1 << 40)
        bench.trigger = (address, "complete")
        error = await bench.write(address, 0xDEAD)
        done = bench.accesses[-1].cycle
        await bench.wait_idle()
        header = [cycle for cycle, _, user, _ in bench.accepted if user][-1]
        bench.check(header == done, f"header taken in cycle {header}, the write completed in {done}")
        bench.check(error, f"write to {address:#05x} in the cycle a header took the pending swap: not refused")
        await bench.expect_read(REG_TABLE_ADDR, 7, "TABLE_ADDR after the refused write")
        bench.check(await bench.get(REG_TABLE_ID) != 0xDEAD, "TABLE_ID written by a refused write")
        number += 1

    # Complete writes from one cycle before the header to four after it, then one later
    for offset in (-1, 1, 2, 3, 4, latency + 5):
        await bench.wait_idle()
        await bench.set(REG_SWAP, 1)
        await FallingEdge(dut.clk)
        header_at = bench.cycle + latency + 6
        bench.send(view_beats(number, np.zeros((0, 4))), at=header_at)
        value = 0x7A00 + offset
        error = await plan_table_write(bench, latency, header_at, offset, REG_TABLE_ID, value)
        await bench.wait_idle()
        header = [cycle for cycle, _, user, _ in bench.accepted if user][-1]
        bench.check(header == header_at, f"header taken in cycle {header}, planned {header_at}")
        first_access = bench.accesses[-1].first_access if bench.accesses[-1].address & 0xFFC == REG_TABLE_ID else None
        served = first_access is not None and first_access >= header + 5
        got = await bench.get(REG_TABLE_ID)
        if served:
            bench.check(
                not error and got == value,
                f"TABLE_ID write from cycle {first_access - header} after the swap: pslverr {error}, TABLE_ID {got:#x}",
            )
            await bench.set(REG_TABLE_VALID, 1)
        elif offset <= 4:
            bench.check(
                error and got != value,
                f"TABLE_ID write completing {offset:+d} cycles from the header that took the swap: pslverr {error}, TABLE_ID {got:#x}",
            )
        bench.log.info(f"tables: TABLE_ID write completing {offset:+d} cycles from the swap: pslverr {int(error)}")
        number += 1
    mirror.check_all_out()
    await bench.check_refused("after the meetings")
    bench.finish()


@cocotb.test()
async def swap_while_shadow_busy(dut):
    """One-row views held at the output keep the old set busy: SWAP, writes and readback refused until it drains."""
    bench = await started(dut)
    mirror = ModelMirror(bench)
    await bench.set(REG_CTRL, 1)
    await set_geometry(bench, bench.max_row_len, 1)
    await bench.set(REG_RATE_SCALE, RATE_SCALE)
    old = random_tables(f"{bench.seed}/old", bench, 0x01D)
    new = sharing_tables(f"{bench.seed}/new", bench, 0x0E7)
    await swap_in(bench, old)
    await upload_set(bench, new, SEGMENTS_USED)

    # Fill the output buffer and the input with one-row views of the old set
    bench.hold_output = True
    count = 60
    old_views_start = len(bench.out)
    for number in range(count):
        bench.send(view_beats(0x200 + number, limited_counts(f"{bench.seed}/old{number}", bench.max_row_len, COUNT_HIGH, invalid=1)))
    stalled_at = bench.stall_cycles
    await wait_for(bench, lambda: bench.stall_cycles > stalled_at + STALL_WAIT_CYCLES, 4000, "input backpressure")

    # Let the rest in, then request the swap and let one new header take it
    bench.hold_output = False
    await wait_for(bench, lambda: not bench.queue and not bench.offering, 4000, "the last old view in")
    bench.hold_output = True
    await bench.set(REG_SWAP, 1)
    headers = headers_taken(bench)
    bench.hold_output = False
    bench.send(view_beats(0x300, limited_counts(f"{bench.seed}/new0", bench.max_row_len, COUNT_HIGH)))
    await wait_for(bench, lambda: headers_taken(bench) > headers, 4000, "the header that takes the swap")
    bench.hold_output = True
    old_beats_in = count * (bench.max_row_len + 2)
    old_beats_out = len(bench.out) - old_views_start
    bench.log.info(f"tables: swap taken with {old_beats_in - old_beats_out} beats of old views not yet out")
    bench.check(old_beats_in - old_beats_out > 520, f"only {old_beats_in - old_beats_out} old beats held, too few to keep the old set busy")

    # Refuse SWAP, writes and readback while the old set is busy
    status = await bench.get(REG_STATUS)
    want = STATUS_SHADOW_BUSY | STATUS_ACTIVE_VALID | STATUS_SHADOW_VALID
    bench.check(
        status & ~(STATUS_VIEW_OPEN | STATUS_ACTIVE_SET) == want,
        f"STATUS {status:#x} with the old set busy, expected {want:#x} and the view bits",
    )
    await expect_refused(bench, REG_SWAP, 1, "while the shadow is busy")
    await refused_while(bench, "while the shadow is busy")
    await bench.cycles(300)
    await expect_refused(bench, REG_SWAP, 1, "300 cycles later, output still held")
    status = await bench.get(REG_STATUS)
    bench.check(status & STATUS_SHADOW_BUSY and not status & STATUS_SWAP_PENDING, f"STATUS {status:#x} after the refused SWAP")

    # Release the output and poll the shadow while the old set drains; a read that starts after
    # the last old trailer has left must be served
    bench.hold_output = False
    await bench.set(REG_TABLE_SEL, TABLE_PIXEL)
    await bench.set(REG_TABLE_ADDR, 0)
    polls = []
    for _ in range(400):
        _, error = await bench.read(REG_TABLE_DATA, now=True)
        polls.append(bench.accesses[-1])
        if not error:
            break
    await bench.wait_idle()
    trailers = [beat.cycle for beat in bench.out[old_views_start:] if beat.last and not beat.user]
    last_old = trailers[count - 1]
    late = [access.first_access for access in polls if access.error and access.first_access > last_old]
    bench.check(not polls[-1].error, "the busy shadow never became readable")
    bench.check(not late, f"reads refused from cycle {late[:1]}, after the last old trailer left in cycle {last_old}")
    bench.log.info(
        f"tables: {len(polls) - 1} reads refused while draining, the first served from cycle "
        f"{polls[-1].first_access}, the last old trailer left in cycle {last_old}"
    )
    await bench.expect_read(REG_STATUS, STATUS_IDLE | STATUS_ACTIVE_VALID | STATUS_SHADOW_VALID, "STATUS after the old set drained")
    got = np.array(await bench.readback(TABLE_PIXEL, 0, 32), dtype=np.int64)
    bench.check((got == old.port_words(TABLE_PIXEL)[:32]).all(), "the busy set's pixel table changed")
    got = np.array(await bench.readback(TABLE_CURVE, 0, 64), dtype=np.int64)
    bench.check((got == old.port_words(TABLE_CURVE)[:64]).all(), "the busy set's curves changed")
    got = np.array(await bench.readback(TABLE_COEF, 0, COEF_WORDS), dtype=np.int64)
    bench.check((got == old.port_words(TABLE_COEF)).all(), "the busy set's coefficients changed")
    await bench.set(REG_SWAP, 1)
    bench.send(view_beats(0x301, limited_counts(f"{bench.seed}/old_again", bench.max_row_len, COUNT_HIGH)))
    await bench.wait_idle()
    ids = header_ids(bench.views_out(old_views_start))
    want = [old.table_id] * count + [new.table_id, old.table_id]
    bench.check(ids == want, f"header TABLE_IDs {[hex(value) for value in ids]}")
    mirror.check_all_out()
    await mirror.check_counters()
    bench.finish()


@cocotb.test()
async def upload_during_traffic(dut):
    """A full upload to the shadow while views stream leaves the active set's output exact, then the new set takes over."""
    bench = await started(dut)
    mirror = ModelMirror(bench)
    await bench.set(REG_CTRL, 1)
    await set_geometry(bench, 16, 8)
    await bench.set(REG_RATE_SCALE, RATE_SCALE)
    active = sharing_tables(f"{bench.seed}/active", bench, 0xAC71)
    shadow = random_tables(f"{bench.seed}/shadow", bench, 0x5AD0)
    await swap_in(bench, active)

    # Stream views with gaps and stalls while every table of the shadow is written
    bench.gap_probability = 0.2
    bench.ready_low_probability = 0.1
    start = len(bench.out)
    uploading = [True]

    async def traffic() -> int:
        number = 0
        while uploading[0]:
            if len(bench.queue) < 64:
                counts = limited_counts(f"{bench.seed}/traffic{number}", 128, COUNT_HIGH, invalid=2)
                bench.send(view_beats(0x400 + number, counts))
                number += 1
            await bench.cycles(32)
        return number

    task = cocotb.start_soon(traffic())
    await upload_set(bench, shadow, SEGMENTS_USED)
    got = np.array(await bench.readback(TABLE_PIXEL, 0, 64), dtype=np.int64)
    bench.check((got == shadow.port_words(TABLE_PIXEL)[:64]).all(), "pixel words of the shadow read back wrong during traffic")
    uploading[0] = False
    sent = await task
    bench.log.info(f"tables: {sent} views sent while the shadow was written and read")
    bench.check(sent >= 3, f"only {sent} views ran during the upload")
    await bench.wait_idle()
    got = header_ids(bench.views_out(start))
    bench.check(got == [active.table_id] * sent, f"header TABLE_IDs during the upload {[hex(value) for value in got]}")

    # Read the uploaded set back and swap it in
    got = np.array(await bench.readback(TABLE_COEF, 0, COEF_WORDS), dtype=np.int64)
    bench.check((got == shadow.port_words(TABLE_COEF)).all(), "coefficients of the uploaded shadow read back wrong")
    await bench.set(REG_SWAP, 1)
    for number in range(3):
        bench.send(view_beats(0x500 + number, limited_counts(f"{bench.seed}/after{number}", 128, COUNT_HIGH, invalid=2)))
    await bench.wait_idle()
    mirror.check_all_out()
    bench.finish()


# pytest entry points


def _run(case: str, seed: str) -> None:
    run_test(PCD_SMALL, MODULE, case, seed=seed)


def test_upload_and_readback():
    _run("upload_and_readback", "pcd_tables_readback")


def test_addresses_out_of_range():
    _run("addresses_out_of_range", "pcd_tables_range")


def test_valid_bits_and_swap_requests():
    _run("valid_bits_and_swap_requests", "pcd_tables_valid")


def test_identity_without_valid_set():
    _run("identity_without_valid_set", "pcd_tables_identity")


def test_swap_mid_stream():
    _run("swap_mid_stream", "pcd_tables_swap_mid_view")


def test_swap_meets_header():
    _run("swap_meets_header", "pcd_tables_swap_meeting")


def test_table_write_meets_swap():
    _run("table_write_meets_swap", "pcd_tables_write_meeting")


def test_swap_while_shadow_busy():
    _run("swap_while_shadow_busy", "pcd_tables_busy")


def test_upload_during_traffic():
    _run("upload_during_traffic", "pcd_tables_traffic")
