"""Bad-channel handler tests."""

from __future__ import annotations

import random
import time
from collections import Counter
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from model import vhc_model as vm
from tb.axi import RESP_OKAY
from tb.axis import LinkModel, window_excess
from tb.env import VhcEnv
from tb.runner import SimConfig, run_test
from test_capture import ABORT, CaptureBench, DarkScene, bad_crc, flat_codes, other_set_view
from test_regs import ALL_REGISTERS, DEFINED
from test_reset import READY_OUTPUTS, assert_reset, check_clean_state, hold_reset, quiet_outputs

MODULE = Path(__file__).stem
SE_SMALL = SimConfig(build="se", num_conv=4)
DE_SMALL = SimConfig(build="de", num_conv=4)
SE_TINY = SimConfig(build="se", num_conv=2)
DE_TINY = SimConfig(build="de", num_conv=2)
SE_FULL = SimConfig(build="se", num_conv=512)
DE_FULL = SimConfig(build="de", num_conv=512)

ROW = vm.ROW_LEN
AXI_BURST = 256
GAIN_ONE = 1 << 22
FULL_SCALE = (1 << 20) - 1
INTERP_CAUSES = vm.SMP_BAD | vm.SMP_STUCK | vm.SMP_TAG_ERR
HOLD_SETTLE_CYCLES = 500
SERVE_LIMIT = 64
SYNC_CYCLES = 2
IRQ_SETTLE_CYCLES = 3
TRAILER_WAIT_LIMIT = 200_000


# Environment


async def started(dut) -> VhcEnv:
    env = VhcEnv(dut)
    await env.start()
    env.log.info(f"badchan: {env.build.upper()} with {env.num_conv} converters, seed {env.seed}")
    return env


def check(env: VhcEnv, condition, message: str) -> None:
    if not condition:
        env.scoreboard.error(message)


def flat_bits(env: VhcEnv) -> int:
    return sum(1 << vm.flat_table(set_index) for set_index in range(env.num_sets))


def all_bits(env: VhcEnv) -> int:
    bits = 1 << vm.TBL_SLICE
    for set_index in range(env.num_sets):
        bits |= 1 << vm.dark_table(set_index) | 1 << vm.flat_table(set_index)
    return bits


def plain_gains(env: VhcEnv, count: int | None = None) -> np.ndarray:
    count = env.num_chan if count is None else count
    return env.rng.integers(int(0.8 * GAIN_ONE), int(1.25 * GAIN_ONE), count)


def bad_map(env: VhcEnv, channels) -> np.ndarray:
    bad = np.zeros(env.num_chan, bool)
    bad[list(channels)] = True
    return bad


def row_of(row: int) -> list[int]:
    return list(range(row * ROW, (row + 1) * ROW))


def split(beats: vm.Beats, *cuts: int) -> list[vm.Beats]:
    """Cut a run of beats at the given positions."""
    edges = [0, *cuts, len(beats)]
    return [
        vm.Beats(beats.data[first:stop], beats.user[first:stop], beats.last[first:stop])
        for first, stop in zip(edges[:-1], edges[1:])
    ]


# Invariants


async def check_gain_invariant(env: VhcEnv, set_index: int, bank: int, first: int = 0, count: int | None = None) -> None:
    """Every written flat entry holds a gain inside the current clamp or has its bad flag set.

    The entries are read back over AXI, which also compares them with the model. Call this
    only while the clamp is the one the entries were written under.
    """
    gain_min = env.model.regs[vm.REG_GAIN_MIN]
    gain_max = env.model.regs[vm.REG_GAIN_MAX]
    count = env.num_chan - first if count is None else count
    written = env.model.flat_written[set_index, bank]
    broken = []
    checked = 0
    for start in range(first, first + count, AXI_BURST):
        beats = min(AXI_BURST, first + count - start)
        words = await env.axi_read(vm.table_address(vm.REGION_FLAT, set_index, bank, start), beats)
        for offset, (data, resp) in enumerate(words):
            channel = start + offset
            if resp != RESP_OKAY or not written[channel]:
                continue
            checked += 1
            gain = data & vm.GAIN_MASK
            if not data >> vm.FLAT_BAD_BIT & 1 and not gain_min <= gain <= gain_max:
                broken.append(channel)
    check(
        env,
        not broken,
        f"gain invariant: flat set {set_index} bank {bank}: {len(broken)} good gains outside "
        f"[{gain_min:#x}, {gain_max:#x}], first channels {broken[:6]}",
    )
    env.log.info(f"badchan: gain invariant read over {checked} written entries of flat set {set_index} bank {bank}")


async def check_all_gains(env: VhcEnv) -> None:
    for set_index in range(env.num_sets):
        for bank in (0, 1):
            await check_gain_invariant(env, set_index, bank)


async def upload_flat(env: VhcEnv, set_index: int, gain, bad) -> None:
    """Write a flat table into the shadow bank and read it back for the gain invariant."""
    bank = env.shadow(vm.flat_table(set_index))
    await env.upload(vm.REGION_FLAT, set_index, vm.flat_words(gain, bad))
    await check_gain_invariant(env, set_index, bank)


class ShadowWriter:
    """AXI writes into free shadow banks while views stream.

    A bank in use is never written, so every view must still match the bank its trailer
    names, which the scoreboard checks against the table image frozen at the swap. In loud
    mode a quarter of the writes go to an active bank and must be refused (SLVERR), and
    flat writes carry random gains, so that some are stored bad. Quiet mode raises no
    event of its own. Tables that are owned or have a swap pending are left alone.
    """

    def __init__(self, env: VhcEnv, seed: str, loud: bool = True, span: int | None = None, pause: int = 40):
        self.env = env
        self.rng = random.Random(seed)
        self.loud = loud
        self.span = span or env.num_chan
        self.pause = pause
        self.results = Counter()
        self.running = False
        self.task = None

    def start(self) -> None:
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def stop(self) -> None:
        self.running = False
        if self.task is not None:
            await self.task
            self.task = None

    def _words(self, region: int, count: int) -> list[int]:
        rng = self.rng
        if region == vm.REGION_DARK:
            return [rng.getrandbits(24) for _ in range(count)]
        if region == vm.REGION_SLICE:
            return [rng.getrandbits(16) | rng.randrange(int(0.9 * (1 << 23)), int(1.1 * (1 << 23))) << 32 for _ in range(count)]
        if self.loud:
            return [rng.getrandbits(24) | rng.getrandbits(1) << vm.FLAT_BAD_BIT for _ in range(count)]
        low = max(self.env.model.regs[vm.REG_GAIN_MIN], int(0.8 * GAIN_ONE))
        high = min(self.env.model.regs[vm.REG_GAIN_MAX], int(1.25 * GAIN_ONE))
        return [rng.randrange(low, high + 1) | rng.getrandbits(1) << vm.FLAT_BAD_BIT for _ in range(count)]

    async def _run(self) -> None:
        env, rng, model = self.env, self.rng, self.env.model
        while self.running:
            await ClockCycles(env.dut.clk, rng.randrange(1, self.pause))
            set_index = rng.randrange(env.num_sets)
            region = rng.choice((vm.REGION_DARK, vm.REGION_FLAT, vm.REGION_FLAT, vm.REGION_SLICE))
            if region == vm.REGION_SLICE:
                table, size = vm.TBL_SLICE, vm.NUM_SLICES * env.num_conv
            else:
                table = vm.dark_table(set_index) if region == vm.REGION_DARK else vm.flat_table(set_index)
                size = self.span
            if model.pending[table] or (model.owned_bits() | model.locked_bits()) >> table & 1:
                continue
            to_active = self.loud and rng.random() < 0.25
            bank = model.active[table] if to_active else 1 - model.active[table]
            count = min(size, rng.choice((1, 2, 8, 32)))
            first = rng.randrange(size - count + 1)
            resp = await env.axi_write(vm.table_address(region, set_index, bank, first), self._words(region, count))
            self.results["active" if to_active else "shadow", resp] += 1

    def report(self) -> str:
        return ", ".join(f"{place} bresp {resp}: {number}" for (place, resp), number in sorted(self.results.items()))


# Interpolation recheck


def output_views(env: VhcEnv):
    data, user, last = env.sink.arrays()
    ends = np.flatnonzero(last & ~user)
    start = 0
    for end in ends:
        yield data[start : end + 1]
        start = end + 1


def check_interpolation(env: VhcEnv, tally: Counter) -> None:
    """Recheck every output view from its own beats, independently of the model.

    A sample flagged BAD, STUCK or TAG_ERR must carry the average of the nearest samples
    of its row without those flags (their VALUE as sent), or the one neighbour there is,
    with INTERP; with no neighbour it carries INTERP_F. Other samples carry neither flag.
    """
    outputs = [view for view in env.model.views if not view.dropped]
    for number, beats in enumerate(output_views(env)):
        if number >= len(outputs):
            check(env, False, f"output view {number} has no input view")
            return
        view = outputs[number]
        samples = beats[1:-1].astype(np.int64)
        if samples.size != view.samples:
            continue
        _check_rows(env, view, samples, tally)
    tally["views"] += len(outputs)


def _check_rows(env: VhcEnv, view: vm.InputView, samples: np.ndarray, tally: Counter) -> None:
    name = f"view {view.index}"
    value = [int(item) for item in vm.to_signed(samples & vm.SMP_VALUE_MASK, 24)]
    words = [int(item) for item in samples]
    needs = [bool(word & INTERP_CAUSES) for word in words]
    marked = [(word >> 30 & 1, word >> 31 & 1) for word in words]
    if not view.interp_enable:
        flagged = sum(1 for interp, failed in marked if interp or failed)
        check(env, not flagged, f"{name}: {flagged} samples with INTERP or INTERP_F while interpolation was off")
        tally["unchanged"] += sum(needs)
        return
    errors = 0
    for row_start in range(0, len(words), ROW):
        row_stop = min(len(words), row_start + ROW)
        short_row = row_stop - row_start < ROW
        left = {}
        good = None
        for channel in range(row_start, row_stop):
            left[channel] = good
            if not needs[channel]:
                good = channel
        right = {}
        good = None
        for channel in range(row_stop - 1, row_start - 1, -1):
            right[channel] = good
            if not needs[channel]:
                good = channel
        run = 0
        for channel in range(row_start, row_stop):
            interp, failed = marked[channel]
            if not needs[channel]:
                run = 0
                if interp or failed:
                    errors += 1
                    if errors <= 4:
                        check(env, False, f"{name} c{channel}: INTERP {interp} INTERP_F {failed} on a good sample")
                continue
            run += 1
            near_left, near_right = left[channel], right[channel]
            if near_left is not None and near_right is not None:
                want = (value[near_left] + value[near_right] + 1) // 2
                kind = "both"
            elif near_left is not None:
                want, kind = value[near_left], "left only"
            elif near_right is not None:
                want, kind = value[near_right], "right only"
            else:
                want, kind = None, "none"
            if want is None:
                ok = (interp, failed) == (0, 1)
            else:
                ok = (interp, failed) == (1, 0) and value[channel] == want
            if not ok:
                errors += 1
                if errors <= 4:
                    check(
                        env,
                        False,
                        f"{name} c{channel} ({kind}): VALUE {value[channel]} INTERP {interp} INTERP_F {failed}, "
                        f"expected {want} from neighbours {near_left} and {near_right}",
                    )

            # Tally the situations met
            column = channel - row_start
            word = words[channel]
            tally[kind] += 1
            tally["column 0" if column == 0 else "column 127" if column == ROW - 1 else "inner"] += 1
            tally[f"local {channel % vm.CHAN_PER_CONV}"] += 1
            if word & vm.SMP_BAD:
                tally["cause BAD"] += 1
            if word & vm.SMP_STUCK:
                tally["cause STUCK"] += 1
            if word & vm.SMP_TAG_ERR:
                tally["cause TAG_ERR"] += 1
            if run >= 2:
                tally["run of 2 or more"] += 1
            if run >= 8:
                tally["run of 8 or more"] += 1
            if column == 63 and channel + 1 < row_stop and needs[channel + 1]:
                tally["run across converters"] += 1
            if column == 0 and row_start > 0 and needs[row_start - 1]:
                tally["adjacent rows"] += 1
            if short_row:
                tally["short row"] += 1
            for neighbour in (near_left, near_right):
                if neighbour is not None and words[neighbour] & vm.SMP_SAT_OUT:
                    tally["saturated neighbour"] += 1
                if neighbour is not None and words[neighbour] & vm.SMP_SAT_IN:
                    tally["SAT_IN neighbour"] += 1
            if want is None:
                tally["INTERP_F"] += 1
    if errors > 4:
        check(env, False, f"{name}: {errors} interpolation errors in all")


def require(env: VhcEnv, tally: Counter, *situations: str) -> None:
    missing = [situation for situation in situations if not tally[situation]]
    check(env, not missing, f"the test never met: {', '.join(missing)}")


async def finish(env: VhcEnv, tally: Counter | None = None, counted: bool = True) -> Counter:
    """Drain and check everything: the views against the model, the counters and the view balance.

    env.finish checks every output view against the model (so a view's samples match the
    bank its trailer names), every counter against the model and
    VIEW_IN = VIEW_OUT + VIEW_DROPPED on the counters read from the block. With counted, the
    INTERP_FAIL count must also equal the INTERP_F samples seen, which holds while the
    counter was never cleared.
    """
    tally = Counter() if tally is None else tally
    await env.wait_idle()
    check_interpolation(env, tally)
    if counted:
        interp_fail = sum(1 for view in output_views(env) for word in view[1:-1] if int(word) >> 31 & 1)
        check(
            env,
            env.model.counts[vm.EV["INTERP_FAIL"]] == interp_fail,
            f"model INTERP_FAIL {env.model.counts[vm.EV['INTERP_FAIL']]} but {interp_fail} samples left with INTERP_F",
        )
    await env.finish()
    env.log.info("badchan: situations met: " + ", ".join(f"{key} {number}" for key, number in sorted(tally.items())))
    return tally


# Stream contents


def slice_tables(env: VhcEnv, saturating: bool = False) -> tuple[np.ndarray, np.ndarray]:
    """Random slice entries; with saturating, converter 0 drives high codes and converter 1 low codes past full scale."""
    entries = vm.NUM_SLICES * env.num_conv
    offset = env.rng.integers(-300, 300, entries)
    gain = env.rng.integers(int(0.95 * (1 << 23)), int(1.05 * (1 << 23)), entries)
    if saturating:
        offset[0:8] = -(1 << 15)
        offset[8:16] = (1 << 15) - 1
        gain[0:16] = (1 << 24) - 1
    return offset, gain


class Scene:
    """Codes of a sequence of views: stuck channels repeat their code, the rest are random."""

    def __init__(self, env: VhcEnv, stuck=(), high=(), low=()):
        self.env = env
        self.stuck = list(stuck)
        self.stuck_code = {channel: int(env.rng.integers(0, 1 << 19)) for channel in self.stuck}
        self.high = list(high)
        self.low = list(low)

    def codes(self, count: int | None = None) -> np.ndarray:
        env = self.env
        codes = env.random_codes(low=1000, high=900_000)
        for channel in self.stuck:
            codes[channel] = self.stuck_code[channel]
        codes[self.high] = FULL_SCALE
        codes[self.low] = 0
        if count is not None and count > codes.size:
            codes = np.concatenate([codes, env.random_codes(count - codes.size)])
        return codes[: codes.size if count is None else count]

    def view(self, tag_errors=(), count: int | None = None, **options) -> vm.Beats:
        env = self.env
        codes = self.codes(count)
        tags = None
        if len(tag_errors):
            tags = vm.slice_of(np.arange(codes.size), env.view_number)
            for channel in tag_errors:
                if channel < codes.size:
                    tags[channel] = (tags[channel] + 1 + int(env.rng.integers(0, 7))) % 8
        return env.next_view(codes, tags=tags, **options)


async def stream(env: VhcEnv, views, writer: ShadowWriter | None = None) -> None:
    """Send views with the shadow writer running, and wait until they are out."""
    if writer is not None:
        writer.start()
    for beats in views:
        env.send(beats)
    await env.wait_idle()
    if writer is not None:
        await writer.stop()


# Geometry


@cocotb.test()
async def edges_and_runs(dut):
    """Bad channels at both row edges, isolated, in runs of two and of many, across converters and rows; stuck and wrong-tag samples."""
    env = await started(dut)
    rng = env.rng
    tally = Counter()
    writer = ShadowWriter(env, env.seed + "/writer")
    await env.write(vm.REG_STUCK_VIEWS, 2)
    await env.write(vm.REG_SAT_LEVEL, 0xFFFF0)

    # Set 0: edges, isolated, runs, converter boundary, reference channels, adjacent rows
    maps = [
        bad_map(env, [0, 10, 20, 21, *range(40, 57), 63, 64, 90, 126, 127, 128, 160, 191, 192, 193, 255]),
        bad_map(env, [0, 1, 2, 64, 65, 90, *range(100, 111), 127, 128, 190, *range(250, 256)]),
    ]
    scene = Scene(env, stuck=[2, 66, 130, 254], high=[9, 62], low=[65, 89, 91])
    tag_errors = [3, 4, 100, 127, 129, 200, 201, 202]

    # Saturating neighbours: full gain next to bad channels 10, 63/64 and 90
    gain = [plain_gains(env) for _ in range(env.num_sets)]
    offset = [rng.integers(0, 16 * 2000, env.num_chan) for _ in range(env.num_sets)]
    for set_index in range(env.num_sets):
        gain[set_index][[9, 62, 65, 89, 91]] = (1 << 24) - 1
        offset[set_index][[9, 62]] = 0
        offset[set_index][[65, 89, 91]] = (1 << 24) - 1

    env.log.info("badchan: flat tables only, so every sample is UNCAL")
    for set_index in range(env.num_sets):
        await upload_flat(env, set_index, gain[set_index], maps[set_index])
    await env.commit(flat_bits(env))
    await env.enable()
    await stream(env, [scene.view(tag_errors if number else ()) for number in range(4)], writer)

    env.log.info("badchan: every table valid, with slices that saturate converters 0 and 1")
    slice_offset, slice_gain = slice_tables(env, saturating=True)
    for set_index in range(env.num_sets):
        await upload_flat(env, set_index, gain[set_index], maps[set_index])
        await env.load_set(set_index, offset=offset[set_index], slice_offset=slice_offset, slice_gain=slice_gain)
    await env.commit(all_bits(env))
    await stream(env, [scene.view(tag_errors) for _ in range(8)], writer)
    env.log.info(f"badchan: shadow writes: {writer.report()}")

    await check_all_gains(env)
    await finish(env, tally)
    require(
        env, tally, "column 0", "column 127", "both", "left only", "right only", "run of 2 or more", "run of 8 or more",
        "run across converters", "adjacent rows", "local 0", "local 1", "local 63", "cause STUCK", "cause TAG_ERR",
        "cause BAD", "saturated neighbour", "SAT_IN neighbour",
    )  # fmt: skip
    check(env, writer.results["active", vm.RESP_SLVERR] > 0, "no write to an active bank was tried")


@cocotb.test()
async def full_rows_and_references(dut):
    """A fully bad row (INTERP_F on every channel, counted), bad reference channels, and rows with a single good channel."""
    env = await started(dut)
    tally = Counter()
    writer = ShadowWriter(env, env.seed + "/writer")
    scene = Scene(env)
    references = [channel for channel in range(env.num_chan) if channel % vm.CHAN_PER_CONV in (0, 1, 63)]

    # Phase 1: row 1 fully bad in set 0, row 0 in set 1; the reference channels bad elsewhere
    maps = [
        bad_map(env, [channel for channel in references if channel < ROW] + row_of(1)),
        bad_map(env, row_of(0) + [channel for channel in references if channel >= ROW]),
    ]
    for set_index in range(env.num_sets):
        await upload_flat(env, set_index, plain_gains(env), maps[set_index])
        await env.load_set(set_index, offset=env.rng.integers(0, 16 * 2000, env.num_chan))
    bits = flat_bits(env) | sum(1 << vm.dark_table(set_index) for set_index in range(env.num_sets))
    await env.commit(bits)
    await env.enable()
    views = 6
    await stream(env, [scene.view() for _ in range(views)], writer)
    count, _ = await env.apb.read(vm.REG_COUNT_BASE + 4 * vm.EV["INTERP_FAIL"])
    check(env, count == ROW * views, f"INTERP_FAIL counts {count} after {views} views with one fully bad row, expected {ROW * views}")

    # Phase 2: a single good channel per row, inside, at column 0 and at column 127
    maps = [
        bad_map(env, [channel for channel in range(env.num_chan) if channel not in (77, ROW)]),
        bad_map(env, [channel for channel in range(env.num_chan) if channel not in (ROW - 1, ROW + 72)]),
    ]
    for set_index in range(env.num_sets):
        await upload_flat(env, set_index, plain_gains(env), maps[set_index])
    await env.commit(flat_bits(env))
    await stream(env, [scene.view() for _ in range(4)], writer)
    env.log.info(f"badchan: shadow writes: {writer.report()}")

    await check_all_gains(env)
    await finish(env, tally)
    require(env, tally, "INTERP_F", "left only", "right only", "local 0", "local 1", "local 63", "column 0", "column 127")
    check(env, tally["INTERP_F"] == ROW * views, f"{tally['INTERP_F']} samples with INTERP_F, expected {ROW * views}")


@cocotb.test()
async def stuck_and_tags(dut):
    """No valid flat table: stuck codes and wrong tags alone make channels bad, up to a whole row."""
    env = await started(dut)
    tally = Counter()
    writer = ShadowWriter(env, env.seed + "/writer")
    await env.write(vm.REG_STUCK_VIEWS, 1)
    await env.enable()
    edges = [0, 30, 31, 32, 63, 64, 127, 128, 255]
    scene = Scene(env, stuck=edges)
    views = [scene.view() for _ in range(3)]

    # Random wrong tags, then a view whose row 0 has every tag wrong
    for _ in range(3):
        wrong = env.rng.permutation(env.num_chan)[: env.num_chan // 20]
        views.append(scene.view(tag_errors=list(wrong) + [1, 126]))
    views.append(scene.view(tag_errors=row_of(0)))
    await stream(env, views, writer)

    # Row 1 stuck as a whole from the second of these views on
    env.log.info("badchan: row 1 stuck")
    scene = Scene(env, stuck=row_of(1))
    await stream(env, [scene.view() for _ in range(3)], writer)
    env.log.info(f"badchan: shadow writes: {writer.report()}")

    await check_all_gains(env)
    await finish(env, tally)
    require(env, tally, "cause STUCK", "cause TAG_ERR", "INTERP_F", "column 0", "column 127", "both", "run of 2 or more")
    check(env, not tally["cause BAD"], "BAD set with no valid flat table")


# Short views and holding


async def settle(env: VhcEnv) -> None:
    """Let every offered input beat in and the block run long enough to send what it may."""
    while env.source.pending:
        await ClockCycles(env.dut.clk, 8)
    await ClockCycles(env.dut.clk, HOLD_SETTLE_CYCLES)


async def expect_out(env: VhcEnv, base: int, beats: int, what: str) -> None:
    await settle(env)
    got = len(env.sink.data) - base
    check(env, got == beats, f"{what}: {got} output beats, expected {beats}")
    env.log.info(f"badchan: {what}: {got} beats out")


@cocotb.test()
async def short_views_and_holding(dut):
    """The handler holds a row until its column 127 or the trailer, never a header; short, cut and long views."""
    env = await started(dut)
    tally = Counter()
    writer = ShadowWriter(env, env.seed + "/writer")
    num_chan = env.num_chan
    maps = [bad_map(env, [0, 5, 99, 100, 127, 128, 140, 149, 150, 199, 255]) for _ in range(env.num_sets)]
    maps[-1][[1, 98, 198, 254]] = True
    for set_index in range(env.num_sets):
        await upload_flat(env, set_index, plain_gains(env), maps[set_index])
    await env.commit(flat_bits(env))
    await env.enable()
    env.source.link = LinkModel("full")
    scene = Scene(env)

    env.log.info("badchan: a full view in pieces")
    base = len(env.sink.data)
    first, second, third, fourth = split(scene.view(), 1 + 100, 1 + ROW + 40, 1 + num_chan)
    env.send(first)
    await expect_out(env, base, 1, "header and 100 samples in")
    env.send(second)
    await expect_out(env, base, 1 + ROW, "row 0 and 40 samples of row 1 in")
    env.send(third)
    await expect_out(env, base, 1 + num_chan, "every sample in, no trailer")
    env.send(fourth)
    await expect_out(env, base, 2 + num_chan, "trailer in")

    env.log.info("badchan: a short view whose last row is cut, trailer held back")
    base = len(env.sink.data)
    samples, trailer = split(scene.view(count=200), 1 + 200)
    env.send(samples)
    await expect_out(env, base, 1 + ROW, "200 of 256 samples in")
    env.send(trailer)
    await expect_out(env, base, 2 + 200, "short view trailer in")

    env.log.info("badchan: a view closed by the next header")
    base = len(env.sink.data)
    env.send(scene.view(count=150, trailer=False))
    await expect_out(env, base, 1 + ROW, "150 samples in, no trailer")
    head, rest = split(scene.view(), 1)
    env.send(head)
    await expect_out(env, base, 2 + 150 + 1, "next header in")
    env.send(rest)
    await env.wait_idle()

    # Recheck the views so far, before the back-to-back cases below
    interim = Counter()
    check_interpolation(env, interim)
    require(env, interim, "short row", "right only")

    env.log.info("badchan: views cut at a row boundary, inside row 0, empty, and long")
    views = [
        scene.view(count=ROW),
        scene.view(count=50),
        scene.view(count=100),
        scene.view(count=1),
        scene.view(count=0),
        scene.view(count=num_chan + 7),
        scene.view(count=ROW + 1, trailer=False),
        scene.view(count=num_chan - 1),
    ]
    await stream(env, views, writer)

    env.log.info("badchan: the same with random link and output stalls")
    env.source.link = LinkModel("random", seed=env.seed + "/link")
    counts = [ROW, 50, 200, num_chan, 2 * ROW - 1, num_chan + 3, 1, 0]
    await stream(env, [scene.view(count=count) for count in counts], writer)
    env.log.info(f"badchan: shadow writes: {writer.report()}")

    await check_all_gains(env)
    await finish(env, tally)
    require(env, tally, "short row", "left only", "right only", "column 0", "column 127")


# Interpolation off


def view_mode(words: np.ndarray) -> bool | None:
    """Interpolation state a view was sent with: True, False, or None when it cannot tell or is mixed."""
    words = words.astype(np.int64)
    needs = (words & INTERP_CAUSES) != 0
    marked = (words & (vm.SMP_INTERP | vm.SMP_INTERP_F)) != 0
    if not needs.any():
        return None
    if (marked == needs).all():
        return True
    if not marked.any():
        return False
    return None


async def toggle_mid_stream(env: VhcEnv, scene: Scene, turn_on: bool, writer: ShadowWriter) -> None:
    """Change INTERP_ENABLE while views are queued; each view must take one value as a whole, in order."""
    first_index = env.model.views_opened
    views = 8
    writer.start()
    for _ in range(views):
        env.send(scene.view())

    # Write while at least one view is taken in but not yet headed out, so that it may go either way
    for _ in range(TRAILER_WAIT_LIMIT):
        if env.sink.headers >= first_index + 2 and env.source.headers_accepted > env.sink.headers:
            break
        await RisingEdge(env.dut.clk)
    headers_out = env.sink.headers
    value = vm.CTRL_ENABLE | (vm.CTRL_INTERP_ENABLE if turn_on else 0)
    await env.write(vm.REG_CTRL, value)
    headers_in = env.source.headers_accepted
    for _ in range(TRAILER_WAIT_LIMIT // 32):
        if env.sink.trailers >= len(env.out_order):
            break
        await ClockCycles(env.dut.clk, 32)
    await writer.stop()

    # Views headed out before the write keep the old value, views taken in after it get
    # the new one, and the views between may take either, but once new stays new
    outputs = list(output_views(env))
    modes = []
    for index in range(first_index, first_index + views):
        view = env.model.views[index]
        seen = view_mode(outputs[index][1:-1]) if index < len(outputs) else None
        if index < headers_out:
            allowed = {not turn_on}
        elif index >= headers_in:
            allowed = {turn_on}
        else:
            allowed = {True, False}
        if modes and modes[-1] == turn_on:
            allowed &= {turn_on}
        check(env, seen in allowed, f"view {index}: sent with interpolation {seen}, allowed {sorted(allowed)}")
        if seen in (True, False):
            view.interp_enable = seen
            modes.append(seen)
    env.log.info(
        f"badchan: INTERP_ENABLE {int(turn_on)} written after {headers_out} output headers with {headers_in} "
        f"input headers taken; views {first_index}..{first_index + views - 1} sent with {modes}"
    )
    await env.wait_idle()


@cocotb.test()
async def interp_disabled(dut):
    """INTERP_ENABLE cleared: every sample passes unchanged and nothing is counted; the bit applies to whole views."""
    env = await started(dut)
    tally = Counter()
    writer = ShadowWriter(env, env.seed + "/writer")
    await env.write(vm.REG_STUCK_VIEWS, 2)
    maps = [bad_map(env, [0, 7, 8, 64, 127, *row_of(1)]) for _ in range(env.num_sets)]
    for set_index in range(env.num_sets):
        await upload_flat(env, set_index, plain_gains(env), maps[set_index])
    await env.commit(flat_bits(env))
    scene = Scene(env, stuck=[3, 100])

    env.log.info("badchan: interpolation off")
    await env.write(vm.REG_CTRL, vm.CTRL_ENABLE)
    await stream(env, [scene.view(tag_errors=[50, 51]) for _ in range(4)], writer)
    await env.check_counters()
    check(env, env.model.counts[vm.EV["INTERP_FAIL"]] == 0, "INTERP_FAIL counted with interpolation off")

    env.log.info("badchan: interpolation on")
    await env.write(vm.REG_CTRL, vm.CTRL_ENABLE | vm.CTRL_INTERP_ENABLE)
    await stream(env, [scene.view(tag_errors=[50, 51]) for _ in range(3)], writer)

    env.log.info("badchan: interpolation turned off and on with views queued")
    env.sink.set_low(0.3)
    await toggle_mid_stream(env, scene, False, writer)
    await toggle_mid_stream(env, scene, True, writer)
    env.log.info(f"badchan: shadow writes: {writer.report()}")

    await check_all_gains(env)
    await finish(env, tally)
    require(env, tally, "unchanged", "INTERP_F", "cause STUCK", "cause TAG_ERR")


# Gain clamp


@cocotb.test()
async def gain_clamp_bad(dut):
    """Valid gains outside a narrowed clamp make their channels BAD and interpolated, counted per sample."""
    env = await started(dut)
    tally = Counter()
    writer = ShadowWriter(env, env.seed + "/writer")
    scene = Scene(env)
    low_gain, high_gain = 0x200000, 0xC00000
    narrow_min, narrow_max = 0x300000, 0x500000
    outside = [0, 30, 31, 32, 63, 64, 127, 200]
    row_outside = row_of(1) if env.num_sets == 1 else []
    gains, bads = [], []
    for set_index in range(env.num_sets):
        gain = plain_gains(env)
        gain[outside[::2]] = low_gain
        gain[outside[1::2]] = high_gain
        if set_index == 0:
            gain[row_outside] = low_gain
        bad = bad_map(env, [5, 6])
        gain[5] = low_gain
        gains.append(gain)
        bads.append(bad)
        await upload_flat(env, set_index, gain, bad)
    await env.commit(flat_bits(env))
    await env.enable()

    env.log.info("badchan: default clamp, only the flagged channels are bad")
    await stream(env, [scene.view() for _ in range(2)], writer)
    await env.check_counters()
    check(env, env.model.counts[vm.EV["GAIN_CLAMP"]] == 0, "GAIN_CLAMP counted inside the clamp")

    env.log.info(f"badchan: clamp narrowed to [{narrow_min:#x}, {narrow_max:#x}]")
    await env.write(vm.REG_GAIN_MIN, narrow_min)
    await env.write(vm.REG_GAIN_MAX, narrow_max)
    views = 4
    before = env.model.views_opened
    await stream(env, [scene.view() for _ in range(views)], writer)
    expected = 0
    for view in env.model.views[before:]:
        gain, bad = gains[view.set], bads[view.set]
        expected += int(((~bad) & ((gain < narrow_min) | (gain > narrow_max))).sum())
    count, _ = await env.apb.read(vm.REG_COUNT_BASE + 4 * vm.EV["GAIN_CLAMP"])
    check(env, count == expected, f"GAIN_CLAMP counts {count} after {views} views, expected {expected}")
    env.log.info(f"badchan: GAIN_CLAMP {count}")

    env.log.info("badchan: upload under the narrow clamp stores outside gains as bad")
    for set_index in range(env.num_sets):
        await upload_flat(env, set_index, gains[set_index], bads[set_index])
    await env.commit(flat_bits(env))
    await stream(env, [scene.view() for _ in range(3)], writer)
    check(env, env.model.counts[vm.EV["AXI_GAIN_BAD"]] > 0, "no upload was stored bad because of the clamp")

    # The narrow clamp lies inside the default one, so every entry keeps the invariant under it
    env.log.info("badchan: default clamp again")
    await env.write(vm.REG_GAIN_MIN, vm.RW_REGISTERS[vm.REG_GAIN_MIN][1])
    await env.write(vm.REG_GAIN_MAX, vm.RW_REGISTERS[vm.REG_GAIN_MAX][1])
    await stream(env, [scene.view() for _ in range(2)], writer)
    env.log.info(f"badchan: shadow writes: {writer.report()}")
    await check_all_gains(env)
    await finish(env, tally)
    require(env, tally, "cause BAD", "column 0", "column 127", "run of 2 or more", "run across converters")


# Reset with a row held


async def wait_input_stalled(env: VhcEnv, quiet: int = 64, limit: int = 20_000) -> None:
    """Wait until the input has stopped taking beats for a while."""
    taken = len(env.source.accept_cycles)
    still = 0
    for _ in range(limit):
        await RisingEdge(env.dut.clk)
        now = len(env.source.accept_cycles)
        still = still + 1 if now == taken else 0
        taken = now
        if still >= quiet:
            return
    check(env, False, f"input still taking beats after {limit} cycles with the output stalled")


def forget_traffic(env: VhcEnv) -> None:
    """Drop every expectation, as reset empties the block."""
    env.scoreboard.expected.clear()
    env.scoreboard.position = 0
    env.source.clear()
    errors = env.sink.protocol_errors
    env.sink.clear()
    env.sink.protocol_errors = errors
    env.sink.hold(-1)
    env.model.reset()
    env.out_order = []
    env.source.link = LinkModel("full")
    env.sink.set_low(0.0)


async def release_and_offer(env: VhcEnv, rng: random.Random, scene: Scene) -> None:
    """Release reset, then offer a transfer on every port in the first cycle after the synchronization."""
    dut = env.dut
    await FallingEdge(dut.clk)
    await Timer(rng.randrange(100, 900), unit="ps")
    dut.rst_n.value = 1
    forget_traffic(env)

    # Two cycles of synchronization, with every port closed
    for cycle in range(SYNC_CYCLES):
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        await ReadOnly()
        loud = quiet_outputs(env)
        check(env, not loud, f"{cycle + 1} cycles after the release: {loud}")
    env.send(scene.view())

    # Offer on every port in the next cycle
    offered_cycle = env.cycle + 1
    await RisingEdge(dut.clk)
    where = vm.table_address(vm.REGION_DARK, 0, 1, 5)
    word = 0x00C0FFEE
    write_task = cocotb.start_soon(env.axi.write(where, [word], aligned=True, order="together", awid=3))
    read_task = cocotb.start_soon(env.axi.read(where, 1, aligned=True, arid=6))
    apb_task = cocotb.start_soon(env.apb.read(vm.REG_GAIN_MIN, now=True))
    await FallingEdge(dut.clk)
    await ReadOnly()
    offered = {name: int(getattr(dut, name).value) for name in ("s_axis_tvalid", "s_axi_awvalid", "s_axi_wvalid", "s_axi_arvalid", "psel")}
    ready = {name: str(getattr(dut, name).value) for name in READY_OUTPUTS}
    check(env, all(offered.values()), f"not every port offered in the first cycle after reset: {offered}")
    env.log.info(f"badchan: first cycle after reset: offered {offered}, ready outputs {ready}")

    # Every transfer is served
    resp = await write_task
    ((data, rresp),) = await read_task
    value, error = await apb_task
    env.model.axi_write(where, [word])
    served = env.cycle - offered_cycle
    check(env, resp == RESP_OKAY, f"first write after reset: bresp {resp}")
    check(env, (data, rresp) == (word, RESP_OKAY), f"first read after reset: {data:#x}/{rresp}, expected the written {word:#x}")
    check(env, (value, error) == (vm.RW_REGISTERS[vm.REG_GAIN_MIN][1], False), f"first APB read after reset: {value:#x}/{error}")
    check(env, served < SERVE_LIMIT, f"first transfers took {served} cycles")
    header_taken = env.source.accept_cycles[0] - offered_cycle if env.source.accept_cycles else None
    check(env, header_taken is not None and header_taken < SERVE_LIMIT, f"first header taken after {header_taken} cycles")
    env.log.info(f"badchan: first transfers served within {served} cycles, header taken after {header_taken}")


@cocotb.test()
async def reset_holding_row(dut):
    """Reset while the output is stalled and the handler holds a row, then every port in the first cycle after it."""
    env = await started(dut)
    rng = random.Random(env.seed + "/reset")
    tally = Counter()
    writer = ShadowWriter(env, env.seed + "/writer")
    await env.write(vm.REG_STUCK_VIEWS, 2)
    await env.write(vm.REG_IRQ_ENABLE, 0xFFFFFFFF)
    maps = [bad_map(env, [0, 1, 40, 41, 42, 127, 128, 190, 255]), bad_map(env, [3, 64, 65, 126, 127, 129, 254])]
    scene = Scene(env, stuck=[20, 140])

    # Both flat banks written, so the memory that survives reset is known
    for set_index in range(env.num_sets):
        await upload_flat(env, set_index, plain_gains(env), maps[set_index])
        await env.load_set(set_index, offset=env.rng.integers(0, 16 * 2000, env.num_chan))
    await env.commit(all_bits(env) & ~(1 << vm.TBL_SLICE))
    second_maps = [bad_map(env, [10, 11, 12, 128 + 64]), bad_map(env, [0, 255])]
    for set_index in range(env.num_sets):
        await upload_flat(env, set_index, plain_gains(env), second_maps[set_index])
    await env.enable()
    await stream(env, [scene.view(tag_errors=[70]) for _ in range(3)], writer)

    env.log.info("badchan: output stalled with views streaming")
    env.sink.hold(env.cycle + 10**9)
    taken_before = len(env.source.accept_cycles)
    out_before = len(env.sink.data)
    for _ in range(3):
        env.send(scene.view(tag_errors=[70]))
    await wait_input_stalled(env)
    taken = len(env.source.accept_cycles) - taken_before
    check(env, len(env.sink.data) == out_before, "beats left a stalled output")
    check(env, taken > ROW + 2, f"only {taken} input beats taken behind the stalled output")

    # A table write and APB reads in flight as reset comes
    shadow = env.shadow(vm.flat_table(0))
    rewrite = [env.model.stored_entry(vm.REGION_FLAT, 0, shadow, index) for index in range(AXI_BURST)]

    async def apb_reads():
        while True:
            await env.apb.read(vm.REG_ID)

    tasks = [
        cocotb.start_soon(env.axi.write(vm.table_address(vm.REGION_FLAT, 0, shadow, 0), rewrite)),
        cocotb.start_soon(apb_reads()),
    ]
    for _ in range(2000):
        if 0 < env.axi.write_beats_done < AXI_BURST - 8:
            break
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, rng.randrange(1, 8))
    env.log.info(
        f"badchan: reset with {taken} input beats taken behind the stalled output, "
        f"{env.axi.write_beats_done} of {AXI_BURST} write beats done"
    )
    await assert_reset(env, rng, tasks)
    await hold_reset(env)
    await release_and_offer(env, rng, scene)

    # The first view came while ENABLE was back at 0, so it is dropped; the rest is clean
    await env.wait_idle()
    await check_clean_state(env)
    env.log.info("badchan: the flat banks kept their content; mark one complete and swap it in")
    await env.write(vm.REG_STUCK_VIEWS, 2)
    await env.commit(flat_bits(env))
    await env.enable()
    env.sink.set_low(0.1)
    env.source.link = LinkModel("random", seed=env.seed + "/after")
    await stream(env, [scene.view(tag_errors=[70]) for _ in range(5)], writer)
    env.log.info(f"badchan: shadow writes: {writer.report()}")
    await check_all_gains(env)
    await finish(env, tally)
    require(env, tally, "cause BAD", "cause STUCK", "cause TAG_ERR", "column 0", "column 127")
    check(env, env.model.counts[vm.EV["VIEW_DROPPED"]] == 1, "the view offered in the first cycle was not dropped")


# Events, counters and interrupts


async def irq_level(env: VhcEnv) -> int:
    await ClockCycles(env.dut.clk, IRQ_SETTLE_CYCLES)
    await ReadOnly()
    value = int(env.dut.irq.value)
    await RisingEdge(env.dut.clk)
    return value


class EventBench:
    """Drives one event at a time from cleared counters, then reads, checks and clears it."""

    def __init__(self, env: VhcEnv):
        self.env = env
        self.rng = random.Random(env.seed + "/events")
        self.driven = []

    async def clear_all(self) -> None:
        env = self.env
        for index in range(vm.NUM_EVENTS):
            await env.write(vm.REG_COUNT_BASE + 4 * index, self.rng.getrandbits(32))
        await env.write(vm.REG_IRQ_STATUS, 0xFFFFFFFF)

    async def step(self, events: dict, stimulus) -> None:
        """Run stimulus from clear counters; events maps each event it must raise to its count, or None for any."""
        env = self.env
        await self.clear_all()
        env.log.info(f"events: driving {', '.join(events)}")
        await stimulus()
        await env.wait_idle()
        await env.check_counters()
        status = await env.read(vm.REG_IRQ_STATUS)
        for name, want in events.items():
            index = vm.EV[name]
            count, _ = await env.apb.read(vm.REG_COUNT_BASE + 4 * index)
            check(env, count > 0 and (want is None or count == want), f"{name}: counts {count}, expected {want or 'some'}")
            check(env, status >> index & 1, f"{name}: IRQ_STATUS bit {index} clear after the event ({status:#010x})")

            # irq follows this bit alone, then every other one
            await env.write(vm.REG_IRQ_ENABLE, 1 << index)
            check(env, await irq_level(env) == 1, f"{name}: irq low with its status bit set and enabled")
            others = status & ~(1 << index)
            await env.write(vm.REG_IRQ_ENABLE, 0xFFFFFFFF & ~(1 << index))
            check(env, await irq_level(env) == int(bool(others)), f"{name}: irq wrong with every other bit enabled")

            # Clear the counter by any write and the status bit by W1C
            await env.write(vm.REG_COUNT_BASE + 4 * index, self.rng.getrandbits(32))
            await env.write(vm.REG_IRQ_STATUS, 1 << index)
            count, _ = await env.apb.read(vm.REG_COUNT_BASE + 4 * index)
            status = await env.read(vm.REG_IRQ_STATUS)
            check(env, count == 0 and not status >> index & 1, f"{name}: count {count}, status {status:#010x} after clearing")
            await env.write(vm.REG_IRQ_ENABLE, 1 << index)
            check(env, await irq_level(env) == 0, f"{name}: irq high after its status bit was cleared")
            await env.write(vm.REG_IRQ_ENABLE, 0)
            self.driven.append(name)


@cocotb.test()
async def counters_and_irqs(dut):
    """Every event that the main path, the captures and the handler raise, each counted, signalled and cleared.

    Not driven here: TRK_FROZEN, TRK_SKIP_CONV and TRK_SWAP, because the reference model has no
    tracker, so no view can be predicted with tracking on (the tracker's own tests cover
    them); KV_SEQ in SE, which has no kV sets; and counter saturation at 2^32 - 1, which
    would take 4 billion events.
    """
    env = await started(dut)
    bench = CaptureBench(env)
    events = EventBench(env)
    writer = ShadowWriter(env, env.seed + "/writer", loud=False)
    num_chan = env.num_chan
    await env.write(vm.REG_STUCK_VIEWS, 0)
    await env.enable()

    async def send(*views):
        await stream(env, views, writer)

    async def good_view():
        await send(env.next_view())

    # Main path
    await events.step({"VIEW_IN": 1, "VIEW_OUT": 1}, good_view)
    await events.step({"CRC_ERR": 1}, lambda: send(env.next_view(crc=0xDEADBEEF), env.next_view()))

    async def gap(skip):
        env.view_number += skip
        await send(env.next_view())

    await events.step({"GAP": 1}, lambda: gap(1))
    await events.step({"MISSING": 5}, lambda: gap(5))
    await events.step({"SHORT": 1}, lambda: send(env.next_view(env.random_codes(num_chan - 9))))
    await events.step({"LONG": 1}, lambda: send(env.next_view(env.random_codes(num_chan + 3))))
    await events.step({"NO_TRAILER": 1}, lambda: send(env.next_view(trailer=False), env.next_view()))

    async def orphans():
        env.send(vm.loose_beats([1, 2, 3]))
        env.send(vm.loose_beats([4], last=True))
        await env.wait_idle()

    await events.step({"ORPHAN": 4}, orphans)

    async def wrong_tags():
        tags = vm.slice_of(np.arange(num_chan), env.view_number)
        tags[[7, 50, 51]] ^= 4
        await send(env.next_view(tags=tags))

    await events.step({"TAG_ERR": 3}, wrong_tags)

    async def saturated():
        await env.write(vm.REG_SAT_LEVEL, 0xF0000)
        codes = env.random_codes(high=0xE0000)
        codes[[0, 64, 100, 101, 127]] = 0xF0000 + np.arange(5)
        await send(env.next_view(codes))
        await env.write(vm.REG_SAT_LEVEL, FULL_SCALE)

    await events.step({"SAT": 5}, saturated)

    async def stuck():
        await env.write(vm.REG_STUCK_VIEWS, 1)
        first = env.random_codes()
        second = env.random_codes()
        second[[10, 11, 90, 127]] = first[[10, 11, 90, 127]]
        await send(env.next_view(first), env.next_view(second))
        await env.write(vm.REG_STUCK_VIEWS, 0)

    await events.step({"STUCK": None}, stuck)
    if env.num_sets == 2:
        kv = env.next_kv
        await events.step({"KV_SEQ": 1}, lambda: send(env.next_view(kv=kv), env.next_view(kv=kv)))

    async def dropped():
        await env.enable(False)
        await send(env.next_view())
        await env.enable(True)

    await events.step({"VIEW_DROPPED": 1}, dropped)
    await events.step({"AXI_ERROR": 2}, lambda: env.axi_read(0x700000, 2))

    async def gain_bad():
        shadow = env.shadow(vm.TBL_FLAT0)
        await env.axi_write(vm.table_address(vm.REGION_FLAT, 0, shadow, 20), [0x100, GAIN_ONE, 0xFFFFFF + 1, 0x0FFFFF])

    await events.step({"AXI_GAIN_BAD": 3}, gain_bad)

    # Handler and datapath
    async def fully_bad():
        for set_index in range(env.num_sets):
            await upload_flat(env, set_index, plain_gains(env), np.ones(num_chan, bool))
        await env.commit(flat_bits(env))
        await send(env.next_view())

    await events.step({"INTERP_FAIL": num_chan}, fully_bad)

    async def clamp():
        for set_index in range(env.num_sets):
            gain = plain_gains(env)
            gain[[0, 33, 64, 127]] = 0x200000
            await upload_flat(env, set_index, gain, np.zeros(num_chan, bool))
        await env.commit(flat_bits(env))
        await env.write(vm.REG_GAIN_MIN, 0x300000)
        await send(env.next_view())
        await env.write(vm.REG_GAIN_MIN, vm.RW_REGISTERS[vm.REG_GAIN_MIN][1])

    await events.step({"GAIN_CLAMP": 4}, clamp)

    # Capture commands
    async def arm_without_prior():
        await bench.arm(vm.CAP_MODE_DARK_MEAN, expect=vm.RESULT_NO_PRIOR)

    await events.step({"ARM_REFUSED": 1}, arm_without_prior)

    async def refused_swap():
        await bench.arm(vm.CAP_MODE_DARK_MIN)
        await env.write(vm.REG_SWAP, 1 << vm.TBL_DARK0)
        await bench.command(ABORT)

    await events.step({"CMD_REFUSED": 1}, refused_swap)

    # Captures
    scene = DarkScene(env, noise=2.0)

    def frame(beats):
        return vm.Beats.concat([beats, other_set_view(env, 0)]) if env.num_sets == 2 else beats

    async def capture(mode, expect_state=vm.CAP_DONE, make=None):
        await bench.arm(mode)
        writer.start()
        await bench.run_frames(make or (lambda: frame(scene.view()[0])))
        await writer.stop()
        await bench.finish(expect_state=expect_state)

    async def minimum():
        await capture(vm.CAP_MODE_DARK_MIN)
        await env.swap(1 << vm.TBL_DARK0)

    await events.step({"CAP_DONE": 1}, minimum)

    async def armed_then_abort(beats):
        await bench.arm(vm.CAP_MODE_DARK_MEAN)
        await send(frame(beats))
        await bench.command(ABORT)

    async def outlier():
        beats, _ = scene.view()
        beats.data[1 + 10] += 2000
        beats.data[-1] = vm.crc32_words(beats.data[:-1])
        await armed_then_abort(beats)

    await events.step({"DARK_OUTLIER": 1}, outlier)
    await events.step({"LEAK_FRAME": 1}, lambda: armed_then_abort(scene.view(leak=200)[0]))
    await events.step({"FRAME_DISCARD": 1}, lambda: armed_then_abort(bad_crc(scene.view()[0])))

    async def failing():
        await env.write(vm.REG_CAP_DISCARD_LIMIT, 1)
        await capture(vm.CAP_MODE_DARK_MEAN, vm.CAP_FAILED, lambda: frame(bad_crc(scene.view()[0])))
        await env.write(vm.REG_CAP_DISCARD_LIMIT, vm.RW_REGISTERS[vm.REG_CAP_DISCARD_LIMIT][1])

    await events.step({"CAP_ERROR": 1}, failing)

    async def keep_priors():
        await env.write(vm.REG_REJECT_LIMIT, 0)
        await capture(vm.CAP_MODE_DARK_MEAN)
        await env.write(vm.REG_REJECT_LIMIT, vm.RW_REGISTERS[vm.REG_REJECT_LIMIT][1])
        await env.swap(1 << vm.TBL_DARK0)

    await events.step({"REJECT_LIMIT": num_chan}, keep_priors)

    # Flat capture with one low, one flagged and one clamped channel
    frames = 64
    target = vm.RW_REGISTERS[vm.REG_FLAT_TARGET][1]
    offset = env.model.dark_offset[0, env.model.active[vm.TBL_DARK0]]
    check(env, not (offset % 16).any(), "dark offsets are not whole codes, which the flat scene needs")
    sums = (target * frames * env.rng.uniform(0.9, 1.1, num_chan)).astype(np.int64)
    low, sticky, clamped = 20, 30, 40
    sums[low] = 100 * frames
    sums[clamped] = target * frames // 8
    codes = flat_codes(env.rng, sums, frames, offset // 16)
    turn = iter(range(1 << 30))

    def flat_frame():
        number = next(turn) % frames
        tags = vm.slice_of(np.arange(num_chan), env.view_number)
        if number == 5:
            tags[sticky] ^= 1
        beats = env.next_view(codes[number], kv=0 if env.num_sets == 2 else None, tags=tags)
        return frame(beats)

    await events.step(
        {"FLAT_LOW": 1, "FLAT_STICKY": 1, "FLAT_CLAMP": 1},
        lambda: capture(vm.CAP_MODE_FLAT, make=flat_frame),
    )

    # Reserved addresses and read-only fields, with counters and status bits set
    env.send(vm.loose_beats([9, 9]))
    await env.wait_idle()
    before = {register.name: await env.read(register.offset) for register in ALL_REGISTERS}
    reserved = [address for address in range(0, 0x1000, 4) if address not in DEFINED]
    for address in reserved:
        await env.write(address, 0xFFFFFFFF)
        await env.read(address)
    for register in ALL_REGISTERS:
        if register.kind == "RO":
            await env.write(register.offset, 0xFFFFFFFF)
    after = {register.name: await env.read(register.offset) for register in ALL_REGISTERS}
    changed = [name for name in before if before[name] != after[name]]
    check(env, not changed, f"writes to reserved addresses and read-only registers changed {changed}")
    check(env, after[f"COUNT_{vm.EV['ORPHAN']}"] == 2, "ORPHAN count lost")
    env.log.info(f"events: {len(reserved)} reserved addresses written and read")

    await check_all_gains(env)
    await finish(env, counted=False)
    env.log.info(f"events: driven, counted, signalled and cleared: {', '.join(events.driven)}")
    expected = set(vm.EVENT_NAMES) - {"TRK_FROZEN", "TRK_SKIP_CONV", "TRK_SWAP"}
    if env.num_sets == 1:
        expected.discard("KV_SEQ")
    missing = expected - set(events.driven)
    check(env, not missing, f"events never driven: {sorted(missing)}")
    errors = env.scoreboard.errors
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# Throughput at full size


@cocotb.test()
async def throughput_bad_channels(dut):
    """Full rate at the link limit with 10% random output stalls, 1% random bad channels and a bad row."""
    env = await started(dut)
    tally = Counter()
    rng = env.rng
    rows = env.num_chan // ROW
    bad_rows = []
    for set_index in range(env.num_sets):
        bad = rng.random(env.num_chan) < 0.01
        row = int(rng.integers(0, rows))
        bad[row * ROW : (row + 1) * ROW] = True
        bad_rows.append(row)
        env.log.info(f"badchan: set {set_index}: {int(bad.sum())} bad channels, row {row} fully bad")
        await upload_flat(env, set_index, plain_gains(env), bad)
    slice_offset, slice_gain = slice_tables(env)
    for set_index in range(env.num_sets):
        await env.load_set(set_index, slice_offset=slice_offset, slice_gain=slice_gain)
    await env.commit(flat_bits(env) | 1 << vm.TBL_SLICE)
    await env.enable()
    await ClockCycles(env.dut.clk, 8)

    # Shadow writes during the views, in a small span so that the readback stays short
    span = 1024
    writer = ShadowWriter(env, env.seed + "/writer", loud=False, span=span, pause=400)
    writer.start()
    env.source.monitor = True
    start_cycle = env.cycle
    ready_start = env.sink.ready_cycles
    wall = time.monotonic()
    env.link.mode = "burst"
    env.send(env.next_view())
    env.link.mode = "greedy"
    env.send(env.next_view())
    env.send(env.next_view())
    await env.wait_idle()
    await writer.stop()
    wall = time.monotonic() - wall
    env.log.info(f"badchan: shadow writes: {writer.report()}")
    for set_index in range(env.num_sets):
        await check_gain_invariant(env, set_index, env.shadow(vm.flat_table(set_index)), 0, span)
    await finish(env, tally)

    source, sink = env.source, env.sink
    beats = len(source.accept_cycles)
    span_cycles = source.accept_cycles[-1] - source.accept_cycles[0] + 1
    excess = window_excess(source.accept_cycles)
    ready_share = (sink.ready_cycles - ready_start) / max(1, env.cycle - start_cycle)
    env.log.info(
        f"badchan: throughput: {beats} input beats in {span_cycles} cycles ({beats / span_cycles:.4f} per cycle), "
        f"largest window excess {excess:.1f} beats (limit 185), {len(source.ready_low_cycles)} cycles with "
        f"s_axis_tready low, output ready low in {1 - ready_share:.3f} of cycles, "
        f"{env.scoreboard.views_checked} views out, {wall:.0f} s of wall time"
    )
    check(env, excess <= 185.0 + 1e-9, "the link model broke the burst limit")
    check(env, excess > 150.0, "the link model did not reach the burst limit")
    check(env, not source.ready_low_cycles, f"s_axis_tready low in {len(source.ready_low_cycles)} cycles, first {source.ready_low_cycles[:5]}")
    check(env, 0.08 < 1 - ready_share < 0.12, "the output was not stalled in 10% of cycles")
    check(env, env.scoreboard.views_checked == 3, f"{env.scoreboard.views_checked} of 3 views out")
    require(env, tally, "INTERP_F", "both", "column 0", "column 127")
    errors = env.scoreboard.errors
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# pytest entry points


def test_edges_and_runs_se():
    run_test(SE_SMALL, MODULE, "edges_and_runs", seed="badchan_edges_se")


def test_edges_and_runs_de():
    run_test(DE_SMALL, MODULE, "edges_and_runs", seed="badchan_edges_de")


def test_full_rows_and_references_se():
    run_test(SE_SMALL, MODULE, "full_rows_and_references", seed="badchan_rows_se")


def test_full_rows_and_references_de():
    run_test(DE_SMALL, MODULE, "full_rows_and_references", seed="badchan_rows_de")


def test_stuck_and_tags_se():
    run_test(SE_SMALL, MODULE, "stuck_and_tags", seed="badchan_stuck_se")


def test_stuck_and_tags_de():
    run_test(DE_SMALL, MODULE, "stuck_and_tags", seed="badchan_stuck_de")


def test_short_views_and_holding_se():
    run_test(SE_SMALL, MODULE, "short_views_and_holding", seed="badchan_short_se")


def test_short_views_and_holding_de():
    run_test(DE_SMALL, MODULE, "short_views_and_holding", seed="badchan_short_de")


def test_interp_disabled_se():
    run_test(SE_SMALL, MODULE, "interp_disabled", seed="badchan_off_se")


def test_interp_disabled_de():
    run_test(DE_SMALL, MODULE, "interp_disabled", seed="badchan_off_de")


def test_gain_clamp_bad_se():
    run_test(SE_SMALL, MODULE, "gain_clamp_bad", seed="badchan_clamp_se")


def test_gain_clamp_bad_de():
    run_test(DE_SMALL, MODULE, "gain_clamp_bad", seed="badchan_clamp_de")


def test_reset_holding_row_se():
    run_test(SE_SMALL, MODULE, "reset_holding_row", seed="badchan_reset_se")


def test_reset_holding_row_de():
    run_test(DE_SMALL, MODULE, "reset_holding_row", seed="badchan_reset_de")


def test_counters_and_irqs_se():
    run_test(SE_TINY, MODULE, "counters_and_irqs", seed="badchan_events_se")


def test_counters_and_irqs_de():
    run_test(DE_TINY, MODULE, "counters_and_irqs", seed="badchan_events_de")


def test_throughput_bad_channels_full_se():
    run_test(SE_FULL, MODULE, "throughput_bad_channels", seed="badchan_throughput_full_se")


def test_throughput_bad_channels_full_de():
    run_test(DE_FULL, MODULE, "throughput_bad_channels", seed="badchan_throughput_full_de")
