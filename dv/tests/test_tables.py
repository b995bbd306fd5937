"""Table port tests: upload, readback, errors, banks and swaps."""

from __future__ import annotations

import random
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

from model import vhc_model as vm
from tb.axi import BURST_FIXED, BURST_WRAP, RESP_DECERR, RESP_OKAY, RESP_SLVERR
from tb.axis import LinkModel
from tb.env import VhcEnv
from tb.runner import SimConfig, run_test

MODULE = Path(__file__).stem
SE_SMALL = SimConfig(build="se", num_conv=4)
DE_SMALL = SimConfig(build="de", num_conv=4)
BURSTS = (1, 2, 16, 256)
ENTRIES_PER_PAGE = 512
READ_WAIT_LIMIT = 200_000
REGIONS = (vm.REGION_DARK, vm.REGION_FLAT, vm.REGION_SLICE)
REGION_NAMES = {vm.REGION_DARK: "dark", vm.REGION_FLAT: "flat", vm.REGION_SLICE: "slice", vm.REGION_MASK: "mask"}

# Register offsets and event indices as the specification's register table gives them
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_SWAP = 0x010
REG_COMPLETE = 0x014
REG_TABLE_ACTIVE = 0x018
REG_TABLE_VALID = 0x01C
REG_GAIN_MIN = 0x02C
REG_GAIN_MAX = 0x030
REG_CAP_CFG = 0x040
REG_CAP_FRAMES = 0x044
REG_CAP_CMD = 0x048
COUNT_BASE = 0x200
EVENT_GAIN_CLAMP = 12
EVENT_AXI_GAIN_BAD = 14
STATUS_SWAP_PENDING = 1 << 5
CTRL_TRACK_ENABLE = 2
CTRL_INTERP_ENABLE = 4

# Trailer bank and valid bits
TRAILER_BANKS = 0x1C0
TRAILER_VALIDS = 0x1C00


# Environment


async def started(dut, axi_gaps: bool = True) -> VhcEnv:
    env = VhcEnv(dut)
    await env.start()
    if axi_gaps:
        env.axi.gap_prob = 0.25
        env.axi.ready_prob = 0.7
    env.log.info(f"tables: {env.build.upper()} with {env.num_conv} converters, seed {env.seed}")
    return env


def check(env: VhcEnv, condition, message: str) -> None:
    if not condition:
        env.scoreboard.error(message)


def table_of(region: int, set_index: int) -> int:
    if region == vm.REGION_SLICE:
        return vm.TBL_SLICE
    return vm.dark_table(set_index) if region == vm.REGION_DARK else vm.flat_table(set_index)


def all_tables(env: VhcEnv) -> int:
    return 0x13 if env.num_sets == 1 else 0x1F


def all_valid(env: VhcEnv) -> int:
    """TABLE_VALID with every table valid; in DE bits 4 and 5 are the slice table of each set."""
    return 0x13 if env.num_sets == 1 else 0x3F


def region_size(env: VhcEnv, region: int) -> int:
    if region in (vm.REGION_DARK, vm.REGION_FLAT):
        return env.num_chan
    if region == vm.REGION_SLICE:
        return 8 * env.num_conv
    return (env.num_conv + 63) // 64


def field_mask(env: VhcEnv, region: int, index: int) -> int:
    """Bits of an entry that can read as 1."""
    if region == vm.REGION_DARK:
        return 0xFFFFFF
    if region == vm.REGION_FLAT:
        return 0x80FFFFFF
    if region == vm.REGION_SLICE:
        return 0x00FFFFFF0000FFFF
    count = min(64, env.num_conv - 64 * index)
    return (1 << count) - 1


def address(region: int, set_index: int, bank: int, index: int) -> int:
    return vm.table_address(region, set_index, bank, index)


def decode(env: VhcEnv, addr: int):
    return env.model.decode(addr & 0xFFFFFF)


async def table_read(env: VhcEnv, addr: int, nbeats: int, **options):
    """Read through the env (model check) and check the fields: no bit outside an entry's fields, zero on errors."""
    beats = await env.axi_read(addr, nbeats, **options)
    check(env, len(beats) == nbeats, f"read {addr:#08x}: {len(beats)} beats for {nbeats}")
    for beat, (data, resp) in enumerate(beats):
        where = addr + 8 * beat
        decoded = decode(env, where)
        if resp != RESP_OKAY:
            check(env, data == 0, f"read {where:#08x}: data {data:#x} with response {resp}")
            continue
        if decoded is None:
            check(env, False, f"read {where:#08x}: OKAY at an undefined address")
            continue
        mask = field_mask(env, decoded[0], decoded[3])
        check(env, data & ~mask == 0, f"read {where:#08x}: bits {data & ~mask:#x} outside the entry's fields")
    return beats


async def counter(env: VhcEnv, event: int) -> int:
    value, _ = await env.apb.read(COUNT_BASE + 4 * event)
    return value


# Table contents


def junk(rng: np.random.Generator, count: int, mask: int) -> np.ndarray:
    """Random bits outside the fields, which the block must ignore on write."""
    return rng.integers(0, 1 << 63, count, dtype=np.uint64) & np.uint64(~mask & ((1 << 64) - 1))


def dark_entries(env: VhcEnv, count: int) -> np.ndarray:
    rng = env.rng
    offsets = rng.integers(0, 16 * 3000, count).astype(np.uint64)
    return offsets | junk(rng, count, 0xFFFFFF)


def flat_entries(env: VhcEnv, count: int, bad_share: float = 0.03) -> np.ndarray:
    rng = env.rng
    gains = rng.integers(int(0.7 * (1 << 22)), int(1.4 * (1 << 22)), count).astype(np.uint64)
    bad = (rng.random(count) < bad_share).astype(np.uint64)
    return gains | bad << np.uint64(31) | junk(rng, count, 0x80FFFFFF)


def slice_entries(env: VhcEnv, count: int) -> np.ndarray:
    rng = env.rng
    offsets = rng.integers(-400, 400, count).astype(np.int64).astype(np.uint64) & np.uint64(0xFFFF)
    gains = rng.integers(int(0.9 * (1 << 23)), int(1.1 * (1 << 23)), count).astype(np.uint64)
    return offsets | gains << np.uint64(32) | junk(rng, count, 0x00FFFFFF0000FFFF)


def entries(env: VhcEnv, region: int, count: int) -> np.ndarray:
    if region == vm.REGION_DARK:
        return dark_entries(env, count)
    if region == vm.REGION_FLAT:
        return flat_entries(env, count)
    if region == vm.REGION_SLICE:
        return slice_entries(env, count)
    return env.rng.integers(0, 1 << 63, count, dtype=np.uint64) * np.uint64(2) + env.rng.integers(0, 2, count, dtype=np.uint64)


async def upload_region(env: VhcEnv, region: int, set_index: int, bank: int | None = None) -> None:
    """Write every entry of a region into a bank (the shadow unless told), in full bursts."""
    if bank is None:
        bank = env.shadow(table_of(region, set_index))
    words = entries(env, region, region_size(env, region))
    await env.upload(region, set_index, words, bank=bank)
    if region == vm.REGION_FLAT:
        await check_gain_invariant(env, set_index, bank)


async def upload_all(env: VhcEnv, bank: int | None = None) -> None:
    for set_index in range(env.num_sets):
        for region in (vm.REGION_DARK, vm.REGION_FLAT):
            await upload_region(env, region, set_index, bank)
        await upload_region(env, vm.REGION_SLICE, set_index, bank)


async def check_gain_invariant(env: VhcEnv, set_index: int, bank: int) -> None:
    """Every written flat entry of a bank holds a gain inside the clamp or has its bad flag set."""
    gain_min = env.model.regs[REG_GAIN_MIN]
    gain_max = env.model.regs[REG_GAIN_MAX]
    written = env.model.flat_written[set_index, bank]
    size = env.num_chan
    broken = 0
    for first in range(0, size, 256):
        count = min(256, size - first)
        beats = await table_read(env, address(vm.REGION_FLAT, set_index, bank, first), count)
        for offset, (data, resp) in enumerate(beats):
            if resp != RESP_OKAY or not written[first + offset]:
                continue
            gain = data & 0xFFFFFF
            bad = data >> 31 & 1
            if not bad and not gain_min <= gain <= gain_max:
                broken += 1
                if broken <= 4:
                    check(env, False, f"flat set {set_index} bank {bank} channel {first + offset}: gain {gain:#x} outside [{gain_min:#x}, {gain_max:#x}] and not bad")
    check(env, broken == 0, f"flat set {set_index} bank {bank}: {broken} gains outside the clamp and not bad")
    env.log.info(f"tables: gain invariant read over flat set {set_index} bank {bank} ({int(written.sum())} written entries)")


def split(beats: vm.Beats, cut: int) -> tuple[vm.Beats, vm.Beats]:
    first = vm.Beats(beats.data[:cut], beats.user[:cut], beats.last[:cut])
    rest = vm.Beats(beats.data[cut:], beats.user[cut:], beats.last[cut:])
    return first, rest


async def wait_output_headers(env: VhcEnv, count: int, limit: int = 20_000) -> None:
    for _ in range(limit):
        if env.sink.headers >= count:
            return
        await RisingEdge(env.dut.clk)
    check(env, False, f"output header {count} not seen after {limit} cycles")


def page_start(start: int, burst: int) -> int:
    """Keep a burst inside one 4 KB page, as AXI requires."""
    if start // ENTRIES_PER_PAGE != (start + burst - 1) // ENTRIES_PER_PAGE:
        start = (start + burst - 1) // ENTRIES_PER_PAGE * ENTRIES_PER_PAGE - burst
    return max(0, start)


# Upload and readback


@cocotb.test()
async def upload_readback(dut):
    """Every region with bursts of 1, 2, 16 and 256 beats, readback in the same and other sizes."""
    env = await started(dut)
    rng = random.Random(env.seed + "/upload")

    # Converter enable mask: reset value, then writes and reads
    await table_read(env, address(vm.REGION_MASK, 0, 0, 0), 1)
    for burst in (1, 2):
        await env.axi_write(address(vm.REGION_MASK, 0, 0, 0), [rng.getrandbits(64) for _ in range(burst)])
        await table_read(env, address(vm.REGION_MASK, 0, 0, 0), burst)

    for set_index in range(env.num_sets):
        for region in REGIONS:
            name = f"{REGION_NAMES[region]} set {set_index}"
            size = region_size(env, region)
            bank = env.shadow(table_of(region, set_index))
            for burst in BURSTS:
                start = page_start(rng.randrange(size), burst)
                words = entries(env, region, burst)
                resp = await env.axi_write(address(region, set_index, bank, start), words.tolist())
                past_end = start + burst > size
                check(env, resp == (RESP_DECERR if past_end else RESP_OKAY), f"{name}: {burst}-beat write at {start}: bresp {resp}")
                await table_read(env, address(region, set_index, bank, start), burst)
            if region == vm.REGION_FLAT:
                await check_gain_invariant(env, set_index, bank)
            env.log.info(f"tables: {name} written and read back with bursts {BURSTS}")

            # Whole bank back in random burst sizes, then the active bank (raw content)
            await upload_region(env, region, set_index, bank)
            first = 0
            while first < size:
                burst = min(rng.choice(BURSTS), size - first)
                await table_read(env, address(region, set_index, bank, first), burst)
                first += burst
            await table_read(env, address(region, set_index, 1 - bank, 0), min(256, size))

    # In DE the two sets share each slice word, so a write of one set leaves the other
    if env.num_sets == 2:
        bank = env.shadow(vm.TBL_SLICE)
        for index in (0, 7, 8 * env.num_conv - 1):
            one, two = entries(env, vm.REGION_SLICE, 2).tolist()
            await env.axi_write(address(vm.REGION_SLICE, 0, bank, index), [one])
            await env.axi_write(address(vm.REGION_SLICE, 1, bank, index), [two])
            (got_one, _), = await table_read(env, address(vm.REGION_SLICE, 0, bank, index), 1)
            (got_two, _), = await table_read(env, address(vm.REGION_SLICE, 1, bank, index), 1)
            mask = field_mask(env, vm.REGION_SLICE, index)
            check(env, got_one == one & mask, f"slice set 0 entry {index}: {got_one:#x} after a write of set 1")
            check(env, got_two == two & mask, f"slice set 1 entry {index}: {got_two:#x}")

    # A writer and a reader at once
    async def writer():
        for _ in range(12):
            region = rng.choice(REGIONS)
            set_index = rng.randrange(env.num_sets)
            burst = rng.choice((1, 2, 16))
            start = rng.randrange(region_size(env, region) - burst + 1)
            bank = env.shadow(table_of(region, set_index))
            await env.axi_write(address(region, set_index, bank, start), entries(env, region, burst).tolist())

    async def reader():
        for _ in range(12):
            region = rng.choice(REGIONS)
            set_index = rng.randrange(env.num_sets)
            burst = rng.choice((1, 2, 16))
            start = rng.randrange(region_size(env, region) - burst + 1)
            bank = env.shadow(table_of(region, set_index))
            beats = await env.axi.read(address(region, set_index, bank, start), burst, arid=rng.randrange(16))
            check(env, all(resp == RESP_OKAY for _, resp in beats), f"concurrent read at {start}: {beats}")

    write_task = cocotb.start_soon(writer())
    read_task = cocotb.start_soon(reader())
    await write_task
    await read_task
    await env.finish()


@cocotb.test()
async def same_cycle_write_and_read(dut):
    """A write and a read of one entry arriving in the same cycle: the write goes first."""
    env = await started(dut, axi_gaps=False)
    rng = random.Random(env.seed + "/same_cycle")
    for round_number in range(8):
        region = rng.choice(REGIONS)
        index = rng.randrange(region_size(env, region))
        bank = env.shadow(table_of(region, 0))
        where = address(region, 0, bank, index)
        old = int(entries(env, region, 1)[0])
        new = int(entries(env, region, 1)[0])
        await env.axi_write(where, [old])
        await RisingEdge(dut.clk)
        write_task = cocotb.start_soon(env.axi.write(where, [new], order="together", aligned=True, awid=round_number))
        read_task = cocotb.start_soon(env.axi.read(where, 1, aligned=True, arid=15 - round_number))
        resp = await write_task
        (data, rresp), = await read_task
        env.model.axi_write(where, [new])
        mask = field_mask(env, region, index)
        want = new & mask
        if region == vm.REGION_FLAT and not env.model.regs[REG_GAIN_MIN] <= new & 0xFFFFFF <= env.model.regs[REG_GAIN_MAX]:
            want |= 1 << 31
        check(env, resp == RESP_OKAY and rresp == RESP_OKAY, f"same-cycle round {round_number}: bresp {resp} rresp {rresp}")
        check(env, data == want, f"same-cycle {REGION_NAMES[region]} {index}: read {data:#x}, expected the written {want:#x}")
    await env.finish()


# Error responses


@cocotb.test()
async def undefined_addresses(dut):
    """DECERR, zero data and no write for every undefined address case."""
    env = await started(dut)
    bank = 1
    cases = []

    # Bit 23, and each region beyond the four defined ones
    cases.append(("bit 23", address(vm.REGION_DARK, 0, bank, 5) | 1 << 23, address(vm.REGION_DARK, 0, bank, 5)))
    for region in (4, 5, 6, 7):
        alias = address(region - 4, 0, bank, 5) if region < 7 else address(vm.REGION_MASK, 0, 0, 0)
        cases.append((f"region {region}", address(region, 0, bank, 5), alias))

    # Sets the build does not have
    if env.num_sets == 1:
        for region in REGIONS:
            cases.append((f"{REGION_NAMES[region]} set 1", address(region, 1, bank, 3), address(region, 0, bank, 3)))

    # Indexes at or beyond each table's size
    for region in REGIONS + (vm.REGION_MASK,):
        size = region_size(env, region)
        region_bank = 0 if region == vm.REGION_MASK else bank
        for index in (size, size + 5, 0x7FFF):
            alias = address(region, 0, region_bank, index % size)
            cases.append((f"{REGION_NAMES[region]} index {index}", address(region, 0, region_bank, index), alias))

    # Set and bank bits in the mask region
    for set_index, mask_bank in ((1, 0), (0, 1), (1, 1)):
        cases.append(
            (f"mask set {set_index} bank {mask_bank}", address(vm.REGION_MASK, set_index, mask_bank, 0), address(vm.REGION_MASK, 0, 0, 0))
        )

    # Seed every alias with a known entry
    for _, _, alias in cases:
        decoded = decode(env, alias)
        assert decoded is not None, f"alias {alias:#08x} is undefined"
        await env.axi_write(alias, entries(env, decoded[0], 1).tolist())

    for name, where, alias in cases:
        beats = await table_read(env, where, 2 if name.startswith("region") else 1)
        check(env, all(resp == RESP_DECERR and data == 0 for data, resp in beats), f"{name}: read gave {beats}")
        resp = await env.axi_write(where, [0x5A5A_5A5A_5A5A_5A5A])
        check(env, resp == RESP_DECERR, f"{name}: write bresp {resp}, expected DECERR")
        await table_read(env, alias, 1)

    # Unaligned addresses: a beat at a defined entry plus 1 to 7 bytes
    base = address(vm.REGION_DARK, 0, bank, 9)
    await env.axi_write(base, dark_entries(env, 1).tolist())
    for low in range(1, 8):
        beats = await table_read(env, base + low, 1)
        check(env, beats[0] == (0, RESP_DECERR), f"unaligned read +{low}: {beats}")

        # The beat's strobes follow its address, so the beat breaks two rules; either error will do
        resp = await env.axi.write(base + low, [0x123456], strb=(0xFF << low) & 0xFF)
        env.model.axi_write(base + low, [0x123456], strb=(0xFF << low) & 0xFF)
        check(env, resp in (RESP_DECERR, RESP_SLVERR), f"unaligned write +{low}: bresp {resp}")
        await table_read(env, base, 1)
    env.log.info(f"tables: {len(cases)} undefined address cases and 7 unaligned offsets checked")
    await env.finish()


@cocotb.test()
async def slave_errors(dut):
    """SLVERR for non-INCR bursts, narrow sizes, partial strobes, active banks, owned shadows and pending swaps."""
    env = await started(dut)
    rng = random.Random(env.seed + "/slverr")
    for region in REGIONS:
        await upload_region(env, region, 0)
    shadow = {region: env.shadow(table_of(region, 0)) for region in REGIONS}

    # Burst types other than INCR, every beat
    for region in REGIONS:
        for burst, beats in ((BURST_FIXED, 1), (BURST_FIXED, 2), (BURST_WRAP, 2), (BURST_WRAP, 4)):
            where = address(region, 0, shadow[region], 8)
            resp = await env.axi_write(where, entries(env, region, beats).tolist(), burst=burst)
            check(env, resp == RESP_SLVERR, f"{REGION_NAMES[region]} burst type {burst}: bresp {resp}")
            got = await table_read(env, where, beats, burst=burst)
            check(env, all(item == (0, RESP_SLVERR) for item in got), f"burst type {burst} read: {got}")
            await table_read(env, where, beats)

    # Narrow transfers, with the strobes their lanes allow
    for size in (0, 1, 2):
        lanes = (1 << (1 << size)) - 1
        for region in REGIONS:
            where = address(region, 0, shadow[region], 12)
            resp = await env.axi_write(where, [rng.getrandbits(64)], size=size, strb=lanes)
            check(env, resp == RESP_SLVERR, f"size {size}: bresp {resp}")
            got = await table_read(env, where, 2, size=size)
            check(env, all(item == (0, RESP_SLVERR) for item in got), f"size {size} read: {got}")
            await table_read(env, where, 1)

    # Partial strobes
    for strobe in (0x00, 0x01, 0x0F, 0xF0, 0x7F, 0xFE, rng.randrange(1, 0xFF)):
        for region in REGIONS:
            where = address(region, 0, shadow[region], 20)
            resp = await env.axi_write(where, entries(env, region, 1).tolist(), strb=strobe)
            check(env, resp == RESP_SLVERR, f"strobe {strobe:#x}: bresp {resp}")
            await table_read(env, where, 1)

    # Active banks: raw content before and after must agree
    for region in REGIONS:
        where = address(region, 0, 1 - shadow[region], 24)
        before = await table_read(env, where, 4)
        resp = await env.axi_write(where, entries(env, region, 4).tolist())
        check(env, resp == RESP_SLVERR, f"{REGION_NAMES[region]} active bank: bresp {resp}")
        after = await table_read(env, where, 4)
        check(env, before == after, f"{REGION_NAMES[region]} active bank changed: {before} -> {after}")

    # Tracker ownership of the slice shadow
    await env.write(REG_CTRL, CTRL_TRACK_ENABLE | CTRL_INTERP_ENABLE)
    resp = await env.axi_write(address(vm.REGION_SLICE, 0, shadow[vm.REGION_SLICE], 3), entries(env, vm.REGION_SLICE, 1).tolist())
    check(env, resp == RESP_SLVERR, f"slice shadow owned by the tracker: bresp {resp}")
    resp = await env.axi_write(address(vm.REGION_DARK, 0, shadow[vm.REGION_DARK], 3), entries(env, vm.REGION_DARK, 1).tolist())
    check(env, resp == RESP_OKAY, f"dark shadow while tracking: bresp {resp}")
    await env.write(REG_CTRL, CTRL_INTERP_ENABLE)
    resp = await env.axi_write(address(vm.REGION_SLICE, 0, shadow[vm.REGION_SLICE], 3), entries(env, vm.REGION_SLICE, 1).tolist())
    check(env, resp == RESP_OKAY, f"slice shadow after tracking stopped: bresp {resp}")

    # Capture ownership: a minimum-mode dark capture of set 0 owns the dark shadow
    await env.write(REG_CAP_CFG, vm.CAP_MODE_DARK_MIN)
    await env.write(REG_CAP_FRAMES, 64)
    await env.write(REG_CAP_CMD, 1)
    resp = await env.axi_write(address(vm.REGION_DARK, 0, shadow[vm.REGION_DARK], 4), entries(env, vm.REGION_DARK, 1).tolist())
    check(env, resp == RESP_SLVERR, f"dark shadow owned by a capture: bresp {resp}")
    resp = await env.axi_write(address(vm.REGION_FLAT, 0, shadow[vm.REGION_FLAT], 4), entries(env, vm.REGION_FLAT, 1).tolist())
    check(env, resp == RESP_OKAY, f"flat shadow during a dark capture: bresp {resp}")
    await env.write(REG_CAP_CMD, 2)
    resp = await env.axi_write(address(vm.REGION_DARK, 0, shadow[vm.REGION_DARK], 4), entries(env, vm.REGION_DARK, 1).tolist())
    check(env, resp == RESP_OKAY, f"dark shadow after abort: bresp {resp}")
    await env.finish()


@cocotb.test()
async def pending_swap_refuses_writes(dut):
    """A swap requested mid-view stays pending; its shadow refuses writes until the trailer passes."""
    env = await started(dut)
    await upload_all(env)
    await env.commit(all_tables(env))
    await env.enable()

    # Open a view and wait until its header has left the block
    view = env.next_view()
    head, tail = split(view, env.num_chan // 2)
    env.send(head)
    await wait_output_headers(env, 1)
    pending_bits = 1 << vm.TBL_DARK0 | 1 << vm.TBL_SLICE
    active_before = await env.read(REG_TABLE_ACTIVE)
    await env.swap(pending_bits, wait=False)
    got = await env.read(REG_SWAP)
    check(env, got == pending_bits, f"SWAP reads {got:#x} mid-view, expected {pending_bits:#x} pending")
    status, _ = await env.apb.read(REG_STATUS)
    check(env, status & STATUS_SWAP_PENDING, f"STATUS {status:#x}: SWAP_PENDING clear with swaps pending")
    got = await env.read(REG_TABLE_ACTIVE)
    check(env, got == active_before, f"TABLE_ACTIVE {got:#x} changed mid-view")

    # Pending shadows refuse, the flat shadow does not
    for region in (vm.REGION_DARK, vm.REGION_SLICE):
        bank = env.shadow(table_of(region, 0))
        resp = await env.axi_write(address(region, 0, bank, 6), entries(env, region, 1).tolist())
        check(env, resp == RESP_SLVERR, f"{REGION_NAMES[region]} shadow with a swap pending: bresp {resp}")
    bank = env.shadow(vm.TBL_FLAT0)
    resp = await env.axi_write(address(vm.REGION_FLAT, 0, bank, 6), entries(env, vm.REGION_FLAT, 1).tolist())
    check(env, resp == RESP_OKAY, f"flat shadow without a pending swap: bresp {resp}")

    # Finish the view: the swap is taken and the old shadow is now active
    old_shadow = env.shadow(vm.TBL_DARK0)
    env.send(tail)
    env.send(env.next_view())
    await env.wait_swaps(pending_bits)
    resp = await env.axi_write(address(vm.REGION_DARK, 0, old_shadow, 6), entries(env, vm.REGION_DARK, 1).tolist())
    check(env, resp == RESP_SLVERR, f"dark bank just swapped in: bresp {resp}")
    resp = await env.axi_write(address(vm.REGION_DARK, 0, 1 - old_shadow, 6), entries(env, vm.REGION_DARK, 1).tolist())
    check(env, resp == RESP_OKAY, f"dark bank just swapped out: bresp {resp}")
    await env.finish()


@cocotb.test()
async def flat_clamp(dut):
    """Gains outside the clamp are stored bad and counted; a clamp change after commit makes channels BAD at the output."""
    env = await started(dut)
    rng = env.rng
    gain_min, gain_max = 0x300000, 0x500000
    await env.write(REG_GAIN_MIN, gain_min)
    await env.write(REG_GAIN_MAX, gain_max)

    for set_index in range(env.num_sets):
        count = env.num_chan
        gains = rng.integers(0x280000, 0x580000, count)
        gains[:8] = [gain_min - 1, gain_min, gain_max, gain_max + 1, 0, 0xFFFFFF, gain_min + 1, gain_max - 1]
        bad = rng.random(count) < 0.1
        bad[:8] = False
        words = vm.flat_words(gains, bad) | junk(rng, count, 0x80FFFFFF)
        before = await counter(env, EVENT_AXI_GAIN_BAD)
        bank = env.shadow(vm.flat_table(set_index))
        await env.upload(vm.REGION_FLAT, set_index, words, bank=bank)
        outside = (gains < gain_min) | (gains > gain_max)
        after = await counter(env, EVENT_AXI_GAIN_BAD)
        check(env, after - before == int(outside.sum()), f"AXI_GAIN_BAD rose by {after - before}, {int(outside.sum())} gains were outside")
        beats = await table_read(env, address(vm.REGION_FLAT, set_index, bank, 0), 8)
        for channel, (data, _) in enumerate(beats):
            want = int(gains[channel]) | (int(outside[channel] or bad[channel]) << 31)
            check(env, data == want, f"flat channel {channel}: read {data:#x}, expected {want:#x}")
        await check_gain_invariant(env, set_index, bank)
        await upload_region(env, vm.REGION_DARK, set_index)
        await upload_region(env, vm.REGION_SLICE, set_index)
    await env.commit(all_tables(env))

    # Narrow the clamp after commit
    new_min, new_max = 0x380000, 0x480000
    await env.write(REG_GAIN_MIN, new_min)
    await env.write(REG_GAIN_MAX, new_max)
    await env.enable()
    views = 3 * env.num_sets
    for _ in range(views):
        env.send(env.next_view())
    await env.wait_idle()

    # Count the samples with a valid gain outside the new clamp and no stored bad flag
    expected = 0
    for set_index in range(env.num_sets):
        bank = env.model.active[vm.flat_table(set_index)]
        gains = env.model.flat_gain[set_index, bank]
        stored_bad = env.model.flat_bad[set_index, bank]
        expected += 3 * int((~stored_bad & ((gains < new_min) | (gains > new_max))).sum())
    got = await counter(env, EVENT_GAIN_CLAMP)
    check(env, got == expected, f"GAIN_CLAMP counts {got}, expected {expected}")
    check(env, expected > 0, "no channel left the narrowed clamp")

    # BAD in the output words: stored bad or outside the new clamp
    data, user, last = env.sink.arrays(0)
    bad_flags = 0
    for set_index in range(env.num_sets):
        bank = env.model.active[vm.flat_table(set_index)]
        gains = env.model.flat_gain[set_index, bank]
        want_bad = env.model.flat_bad[set_index, bank] | (gains < new_min) | (gains > new_max)
        heads = [position for position in np.flatnonzero(user) if (int(data[position]) >> 16 & 1) == set_index or env.num_sets == 1]
        for head in heads:
            samples = data[head + 1 : head + 1 + env.num_chan]
            got_bad = (samples.astype(np.int64) >> 28 & 1).astype(bool)
            bad_flags += int(got_bad.sum())
            check(env, np.array_equal(got_bad, want_bad), f"view at output beat {head}: BAD flags differ on {int((got_bad != want_bad).sum())} channels")
    env.log.info(f"tables: {bad_flags} BAD samples, {expected} GAIN_CLAMP events expected")
    await env.finish()


@cocotb.test()
async def worst_of_burst(dut):
    """A write burst answers with the worst of its beats, and every good beat is written."""
    env = await started(dut)
    await upload_region(env, vm.REGION_DARK, 0)
    await upload_region(env, vm.REGION_SLICE, 0)
    dark_bank = env.shadow(vm.TBL_DARK0)
    slice_bank = env.shadow(vm.TBL_SLICE)
    last_slice = 8 * env.num_conv - 1

    # OKAY and SLVERR beats
    words = dark_entries(env, 4).tolist()
    resp = await env.axi_write(address(vm.REGION_DARK, 0, dark_bank, 40), words, strb=[0xFF, 0xFF, 0x7F, 0xFF])
    check(env, resp == RESP_SLVERR, f"OKAY and SLVERR beats: bresp {resp}")
    beats = await table_read(env, address(vm.REGION_DARK, 0, dark_bank, 40), 4)
    for beat in (0, 1, 3):
        check(env, beats[beat][0] == words[beat] & 0xFFFFFF, f"good beat {beat} of a SLVERR burst not written")

    # OKAY and DECERR beats: a slice burst running past the table
    words = slice_entries(env, 4).tolist()
    resp = await env.axi_write(address(vm.REGION_SLICE, 0, slice_bank, last_slice - 1), words)
    check(env, resp == RESP_DECERR, f"OKAY and DECERR beats: bresp {resp}")
    beats = await table_read(env, address(vm.REGION_SLICE, 0, slice_bank, last_slice - 1), 2)
    for beat in (0, 1):
        check(env, beats[beat][0] == words[beat] & 0x00FFFFFF0000FFFF, f"good beat {beat} of a DECERR burst not written")

    # SLVERR and DECERR beats
    words = slice_entries(env, 4).tolist()
    resp = await env.axi_write(address(vm.REGION_SLICE, 0, slice_bank, last_slice - 1), words, strb=[0x0F, 0xFF, 0xFF, 0xFF])
    check(env, resp == RESP_DECERR, f"SLVERR and DECERR beats: bresp {resp}")
    await table_read(env, address(vm.REGION_SLICE, 0, slice_bank, last_slice - 1), 2)

    # An out-of-clamp gain is not an error
    await env.write(REG_GAIN_MIN, 0x200000)
    words = [0x300000, 0x100000, 0x300000]
    resp = await env.axi_write(address(vm.REGION_FLAT, 0, env.shadow(vm.TBL_FLAT0), 0), words)
    check(env, resp == RESP_OKAY, f"burst with an out-of-clamp gain: bresp {resp}")
    await check_gain_invariant(env, 0, env.shadow(vm.TBL_FLAT0))
    await env.finish()


# Banks, swaps and valid bits


@cocotb.test()
async def complete_swap_valid(dut):
    """COMPLETE, SWAP and the valid bits; invalid tables give identity and UNCAL; AXI writes clear complete."""
    env = await started(dut)
    tables = all_tables(env)
    await env.enable()

    # Reset state: identity everywhere
    for _ in range(2 * env.num_sets):
        env.send(env.next_view())
    await env.wait_idle()

    # Upload every table into bank 1, mark only the dark table of set 0, swap everything
    await upload_all(env)
    got = await env.read(REG_COMPLETE)
    check(env, got == 0, f"COMPLETE reads {got:#x} after uploads")
    await env.complete(1 << vm.TBL_DARK0)
    got = await env.read(REG_COMPLETE)
    check(env, got == 1 << vm.TBL_DARK0, f"COMPLETE reads {got:#x}, expected only dark set 0")
    await env.swap(tables)
    got = await env.read(REG_TABLE_VALID)
    check(env, got == 1 << vm.TBL_DARK0, f"TABLE_VALID {got:#x}, expected only dark set 0")
    for _ in range(2 * env.num_sets):
        env.send(env.next_view())
    await env.wait_idle()

    # Fill bank 0 and swap it in complete: calibrated output
    await upload_all(env)
    await env.commit(tables)
    got = await env.read(REG_TABLE_VALID)
    check(env, got == all_valid(env), f"TABLE_VALID {got:#x} after a complete commit, expected {all_valid(env):#x}")
    for _ in range(2 * env.num_sets):
        env.send(env.next_view())
    await env.wait_idle()

    # Mark the dark shadow complete, then one AXI write clears it again
    await env.complete(1 << vm.TBL_DARK0)
    got = await env.read(REG_COMPLETE)
    check(env, got & 1, "dark shadow not complete after COMPLETE")
    await env.axi_write(address(vm.REGION_DARK, 0, env.shadow(vm.TBL_DARK0), 17), dark_entries(env, 1).tolist())
    got = await env.read(REG_COMPLETE)
    check(env, not got & 1, "an AXI write left the dark shadow complete")
    await env.swap(1 << vm.TBL_DARK0)
    got = await env.read(REG_TABLE_VALID)
    check(env, not got & 1, f"TABLE_VALID {got:#x}: dark set 0 valid on a bank written after COMPLETE")
    for _ in range(2 * env.num_sets):
        env.send(env.next_view())
    await env.wait_idle()

    # The scoreboard checked UNCAL and identity on every view; make sure they all came out
    data, user, last = env.sink.arrays(0)
    trailers = [int(word) for word, is_user, is_last in zip(data, user, last) if is_last and not is_user]
    check(env, len(trailers) == 8 * env.num_sets, f"{len(trailers)} views out, expected {8 * env.num_sets}")
    await env.finish()


@cocotb.test()
async def swap_idle_and_mid_view(dut):
    """An idle swap is taken at once; a swap requested mid-view is taken after that view's trailer."""
    env = await started(dut)
    tables = all_tables(env)
    await upload_all(env)
    await env.commit(tables)
    await upload_all(env)
    await env.complete(tables)
    await env.enable()

    # Mid-view request
    view = env.next_view()
    head, tail = split(view, env.num_chan // 3)
    env.send(head)
    await wait_output_headers(env, 1)
    await env.swap(tables, wait=False)
    got = await env.read(REG_SWAP)
    check(env, got == tables, f"SWAP reads {got:#x} with the view open, expected {tables:#x}")

    # A second request of a pending swap changes nothing
    await env.swap(tables, wait=False)
    env.send(tail)
    env.send(env.next_view())
    await env.wait_swaps(tables)
    await env.wait_idle()
    trailers = env.scoreboard.trailers_seen
    check(env, len(trailers) == 2, f"{len(trailers)} trailers checked, expected 2")
    if len(trailers) == 2:
        check(env, trailers[0] & TRAILER_BANKS == TRAILER_BANKS, f"view open at the request: trailer {trailers[0]:#x}, expected the old banks (1)")
        check(env, trailers[1] & TRAILER_BANKS == 0, f"next view: trailer {trailers[1]:#x}, expected the new banks (0)")
        check(env, trailers[1] & TRAILER_VALIDS == TRAILER_VALIDS, f"next view: trailer {trailers[1]:#x}, expected every table valid")

    # Idle request: taken before the next register read
    await env.complete(tables)
    await env.write(REG_SWAP, tables)
    got, _ = await env.apb.read(REG_SWAP)
    check(env, got == 0, f"SWAP reads {got:#x} right after an idle request")
    env.model.settle()
    got = await env.read(REG_TABLE_ACTIVE)
    check(env, got == tables, f"TABLE_ACTIVE {got:#x} after the idle swap, expected {tables:#x}")
    env.send(env.next_view())
    await env.finish()


@cocotb.test()
async def one_set_slices(dut):
    """DE: slices of one set uploaded, marked complete and swapped in; the other set reads identity."""
    env = await started(dut)
    if env.num_sets != 2:
        raise AssertionError("this case needs the DE build")

    # Dark and flat of both sets, slices of set 0 only, over random memory
    for set_index in range(2):
        await upload_region(env, vm.REGION_DARK, set_index)
        await upload_region(env, vm.REGION_FLAT, set_index)
    await upload_region(env, vm.REGION_SLICE, 0)
    await env.commit(all_tables(env))
    got = await env.read(REG_TABLE_VALID)
    check(env, got == 0x1F, f"TABLE_VALID {got:#x}, expected 0x1f (slices valid for set 0 only)")

    await env.enable()
    for _ in range(6):
        env.send(env.next_view())
    await env.wait_idle()

    # Set 0 views use valid slices; set 1 views use identity, marked UNCAL
    data, user, last = env.sink.arrays(0)
    heads = np.flatnonzero(user)
    ends = np.flatnonzero(last & ~user)
    check(env, heads.size == 6 and ends.size == 6, f"{heads.size} headers and {ends.size} trailers out, expected 6")
    for head, end in zip(heads, ends):
        set_index = int(data[head]) >> 16 & 1
        trailer = int(data[end])
        samples = data[head + 1 : end].astype(np.int64)
        slice_valid = trailer >> 12 & 1
        uncal = samples >> 27 & 1
        check(env, slice_valid == (1 - set_index), f"set {set_index} view: trailer {trailer:#x} SLICE_VALID {slice_valid}")
        check(env, bool(uncal.all()) == bool(set_index) and bool(uncal.any()) == bool(set_index), f"set {set_index} view: UNCAL on {int(uncal.sum())} samples")
    await env.finish()


@cocotb.test()
async def active_reads_streaming(dut):
    """Reads of active banks complete while views stream at full rate, and the stream stays exact."""
    env = await started(dut)
    rng = random.Random(env.seed + "/active_reads")
    await upload_all(env)
    await env.commit(all_tables(env))
    await env.enable()
    env.source.link = LinkModel("full")
    env.sink.set_low(0.0)
    for _ in range(24):
        env.send(env.next_view())
    await ClockCycles(dut.clk, 40)

    start = env.cycle
    done = []
    for burst in (1, 2, 16):
        for set_index in range(env.num_sets):
            for region in REGIONS:
                size = region_size(env, region)
                index = rng.randrange(size - burst + 1)
                bank = env.model.active[table_of(region, set_index)]
                issued = env.cycle
                await table_read(env, address(region, set_index, bank, index), burst)
                done.append((REGION_NAMES[region], burst, env.cycle - issued, env.source.pending))
    check(env, env.cycle - start < READ_WAIT_LIMIT, f"active reads took {env.cycle - start} cycles")
    streaming = sum(1 for *_, pending in done if pending)
    env.log.info(
        f"tables: {len(done)} active reads, {streaming} finished while input was still queued; "
        + ", ".join(f"{name}x{burst}:{cycles}" for name, burst, cycles, _ in done)
    )
    await env.wait_idle()

    # A 256-beat read of an active bank under the link model's 82% load
    env.source.link = LinkModel("random", seed=env.seed + "/link82")
    env.sink.set_low(0.1)
    for _ in range(12):
        env.send(env.next_view())
    check(env, env.source.pending > 0, "the stream ended before the 256-beat active read was issued")
    issued = env.cycle
    await table_read(env, address(vm.REGION_DARK, 0, env.model.active[vm.TBL_DARK0], 0), 256)
    env.log.info(f"tables: 256-beat active read took {env.cycle - issued} cycles, {env.source.pending} input beats still queued")
    await env.finish()


@cocotb.test()
async def bank_in_use_never_written(dut):
    """AXI writes hammer the shadows while views stream and swaps come mid-view; every view matches the bank its trailer names."""
    env = await started(dut)
    rng = random.Random(env.seed + "/hammer")
    tables = all_tables(env)
    await upload_all(env)
    await env.commit(tables)
    await upload_all(env)
    await env.enable()
    for _ in range(40):
        env.send(env.next_view())

    stop = {"flag": False}
    results = {"okay": 0, "slverr": 0}

    async def hammer(single: bool):
        while not stop["flag"]:
            set_index = rng.randrange(env.num_sets)
            region = rng.choice(REGIONS)
            burst = 1 if single else rng.choice((1, 2, 4, 16))
            start = rng.randrange(region_size(env, region) - burst + 1)
            bank = env.shadow(table_of(region, set_index))
            resp = await env.axi_write(address(region, set_index, bank, start), entries(env, region, burst).tolist())
            results["okay" if resp == RESP_OKAY else "slverr"] += 1

    for round_number in range(4):
        # Free shadows take writes
        stop["flag"] = False
        task = cocotb.start_soon(hammer(single=False))
        await ClockCycles(dut.clk, rng.randrange(200, 600))
        stop["flag"] = True
        await task

        # Complete the shadows and request the swap mid-stream, then hammer the pending shadows
        await env.complete(tables)
        await env.swap(tables, wait=False)
        stop["flag"] = False
        task = cocotb.start_soon(hammer(single=True))
        await ClockCycles(dut.clk, rng.randrange(100, 400))
        stop["flag"] = True
        await task
        await env.wait_swaps(tables)
        env.log.info(f"tables: hammer round {round_number}: {results}")
    check(env, results["okay"] > 0 and results["slverr"] > 0, f"hammer results {results}")
    await env.wait_idle()
    banks = {trailer & TRAILER_BANKS for trailer in env.scoreboard.trailers_seen}
    check(env, banks == {0, TRAILER_BANKS}, f"views used the bank combinations {sorted(banks)}, expected all 0 and all 1")
    await env.finish()


# pytest entry points


def _run(config, case, seed):
    run_test(config, MODULE, case, seed=seed)


def test_upload_readback_se():
    _run(SE_SMALL, "upload_readback", "tables_upload_se")


def test_upload_readback_de():
    _run(DE_SMALL, "upload_readback", "tables_upload_de")


def test_same_cycle_write_and_read():
    _run(SE_SMALL, "same_cycle_write_and_read", "tables_same_cycle_se")


def test_undefined_addresses_se():
    _run(SE_SMALL, "undefined_addresses", "tables_decerr_se")


def test_undefined_addresses_de():
    _run(DE_SMALL, "undefined_addresses", "tables_decerr_de")


def test_slave_errors_se():
    _run(SE_SMALL, "slave_errors", "tables_slverr_se")


def test_slave_errors_de():
    _run(DE_SMALL, "slave_errors", "tables_slverr_de")


def test_pending_swap_refuses_writes():
    _run(SE_SMALL, "pending_swap_refuses_writes", "tables_pending_se")


def test_flat_clamp_se():
    _run(SE_SMALL, "flat_clamp", "tables_clamp_se")


def test_flat_clamp_de():
    _run(DE_SMALL, "flat_clamp", "tables_clamp_de")


def test_worst_of_burst():
    _run(SE_SMALL, "worst_of_burst", "tables_worst_se")


def test_complete_swap_valid_se():
    _run(SE_SMALL, "complete_swap_valid", "tables_valid_se")


def test_complete_swap_valid_de():
    _run(DE_SMALL, "complete_swap_valid", "tables_valid_de")


def test_swap_idle_and_mid_view_se():
    _run(SE_SMALL, "swap_idle_and_mid_view", "tables_swap_se")


def test_swap_idle_and_mid_view_de():
    _run(DE_SMALL, "swap_idle_and_mid_view", "tables_swap_de")


def test_one_set_slices_de():
    _run(DE_SMALL, "one_set_slices", "tables_one_set_de")


def test_active_reads_streaming_se():
    _run(SE_SMALL, "active_reads_streaming", "tables_active_reads_se")


def test_active_reads_streaming_de():
    _run(DE_SMALL, "active_reads_streaming", "tables_active_reads_de")


def test_bank_in_use_never_written_se():
    _run(SE_SMALL, "bank_in_use_never_written", "tables_hammer_se")


def test_bank_in_use_never_written_de():
    _run(DE_SMALL, "bank_in_use_never_written", "tables_hammer_de")
