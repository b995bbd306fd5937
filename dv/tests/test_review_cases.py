"""Design review cases: high dark level, shadow reads during a pass or a walk."""

from __future__ import annotations

import time
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly

from model import vhc_model as vm
from tb.axi import RESP_OKAY
from tb.env import VhcEnv
from tb.runner import SimConfig, run_test
from test_capture import DarkScene, check, enable, flat_codes, set_kv, started, table_bit
from test_tracker import TRACK, drift_steps, load_channel_tables, new_scene, read_count
from test_tracker import UNITS as TRACKER_UNITS

MODULE = Path(__file__).stem
SE_TINY = SimConfig(build="se", num_conv=2)
DE_TINY = SimConfig(build="de", num_conv=2)
SE_SMALL = SimConfig(build="se", num_conv=4)
DE_SMALL = SimConfig(build="de", num_conv=4)
SE_WALK = SimConfig(build="se", num_conv=16)
DE_WALK = SimConfig(build="de", num_conv=16)

HIGH_DARK_LSB = 150_000
HIGH_DARK_FRAMES = 1024
HIGH_DARK_BATCH = 128
MEAN_LIMIT_LSB = 0.1
SUM_MAX = (1 << 31) - 1
PASS_FRAMES = 64
EXTRA_VIEWS = 16
MAX_BURST = 24
BOUNDARY_ENTRIES = 512
POLL_LIMIT = 20_000
SAMPLE_MARGIN = 4
WALKS = 18
SHOWN = 8
REGION_NAMES = {vm.REGION_DARK: "dark", vm.REGION_FLAT: "flat", vm.REGION_SLICE: "slice"}


# Reads of a bank while its owner may write it


class ShadowReads:
    """Back-to-back AXI reads sweeping whole banks until told to stop.

    Every beat is kept with its entry, the cycles in which its burst started and ended, and
    the cycle of its handshake as seen by a passive monitor of the R channel.
    """

    def __init__(self, env: VhcEnv, spans):
        self.env = env
        self.spans = spans
        self.beats = []
        self.handshakes = []
        self.bursts = 0
        self.sweeps = 0
        self.stop_cycle = None
        self.running = True
        self.task = None
        self.watch = None

    def start(self) -> None:
        self.watch = cocotb.start_soon(self._watch())
        self.task = cocotb.start_soon(self._sweep())

    async def stop(self) -> None:
        """Finish with one whole sweep that begins after this call."""
        self.stop_cycle = self.env.cycle
        await self.task
        self.running = False
        await self.watch
        check(
            self.env,
            len(self.handshakes) == len(self.beats),
            f"R monitor saw {len(self.handshakes)} handshakes for {len(self.beats)} beats read",
        )

    async def _watch(self) -> None:
        dut = self.env.dut
        while self.running:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if dut.s_axi_rvalid.value.is_resolvable and int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value):
                self.handshakes.append(self.env.cycle + 1)

    async def _sweep(self) -> None:
        env = self.env
        rng = env.rng
        while True:
            began = env.cycle
            for region, set_index, bank, entries in self.spans:
                first = 0
                while first < entries:
                    count = int(rng.integers(1, MAX_BURST + 1))
                    count = min(count, entries - first, BOUNDARY_ENTRIES - first % BOUNDARY_ENTRIES)
                    start = env.cycle
                    beats = await env.axi.read(vm.table_address(region, set_index, bank, first), count)
                    end = env.cycle
                    for offset, (data, resp) in enumerate(beats):
                        self.beats.append(((region, set_index), first + offset, data, resp, start, end))
                    self.bursts += 1
                    first += count
            self.sweeps += 1
            if self.stop_cycle is not None and began > self.stop_cycle:
                return


async def read_spans(env: VhcEnv, spans) -> dict:
    """Whole banks read over AXI and checked against the block model."""
    words = {}
    for region, set_index, bank, entries in spans:
        values = []
        for first in range(0, entries, 256):
            beats = await env.axi_read(vm.table_address(region, set_index, bank, first), min(256, entries - first))
            values += [int(data) for data, _ in beats]
        words[(region, set_index)] = np.array(values, dtype=np.int64)
    return words


def judge(env: VhcEnv, label: str, reads: ShadowReads, old: dict, new: dict, before: int, after: int, inside) -> dict:
    """Every beat must be the old or the new entry.

    A burst that ended before cycle ``before`` must return the old entry and one that began
    after cycle ``after`` the new one. ``inside`` lists (first, last) cycle windows in which
    the writer was seen running; beats handed over there are counted for the report.
    """
    stats = {"beats": len(reads.beats), "bursts": reads.bursts, "sweeps": reads.sweeps, "inside": 0, "inside_old": 0, "inside_new": 0}
    problems = []
    cycles = reads.handshakes if len(reads.handshakes) == len(reads.beats) else [None] * len(reads.beats)
    for (key, index, data, resp, start, end), cycle in zip(reads.beats, cycles):
        was, now = int(old[key][index]), int(new[key][index])
        where = f"{REGION_NAMES[key[0]]} set {key[1]} entry {index}"
        if resp != RESP_OKAY:
            problems.append(f"{where}: response {resp} in burst {start}..{end}")
        elif data not in (was, now):
            problems.append(f"{where}: read {data:#x} in burst {start}..{end}, old {was:#x}, new {now:#x}")
        elif end < before and data != was:
            problems.append(f"{where}: new entry {data:#x} in burst {start}..{end}, before the writer could start at {before}")
        elif start > after and data != now:
            problems.append(f"{where}: old entry {data:#x} in burst {start}..{end}, after the writer ended by {after}")
        if cycle is not None and any(first <= cycle <= last for first, last in inside):
            stats["inside"] += 1
            if was != now:
                stats["inside_old" if data == was else "inside_new"] += 1
    for problem in problems[:SHOWN]:
        check(env, False, f"{label}: {problem}")
    if len(problems) > SHOWN:
        check(env, False, f"{label}: {len(problems)} wrong beats in all")
    stats["changed"] = int(sum(int((old[key] != new[key]).sum()) for key in old))
    stats["wrong"] = len(problems)
    env.log.info(
        f"review: {label}: {stats['beats']} beats in {stats['bursts']} bursts over {stats['sweeps']} sweeps, "
        f"{stats['changed']} entries changed; {stats['inside']} beats handed over while the writer was seen running "
        f"({stats['inside_old']} old, {stats['inside_new']} new among changed entries), {stats['wrong']} wrong"
    )
    return stats


async def watch_capture(env: VhcEnv, bench) -> list:
    """Poll CAP_STATUS until the capture has ended; returns (cycle, STATE) pairs."""
    polls = []
    for _ in range(POLL_LIMIT):
        state, _, _ = await bench.status()
        polls.append((env.cycle, state))
        if state not in (vm.CAP_ARMED, vm.CAP_PASS):
            return polls
    check(env, False, f"capture still running after {POLL_LIMIT} status reads")
    return polls


def capture_windows(env: VhcEnv, label: str, polls: list) -> tuple[int, int, list]:
    """Last cycle before the pass, first cycle after it and the window in which it was seen."""
    armed = [cycle for cycle, state in polls if state == vm.CAP_ARMED]
    running = [cycle for cycle, state in polls if state == vm.CAP_PASS]
    ended = [cycle for cycle, state in polls if state not in (vm.CAP_ARMED, vm.CAP_PASS)]
    check(env, bool(running), f"{label}: STATE never read as pass, so the reads cannot be shown to overlap it")
    check(env, bool(ended), f"{label}: the capture did not end")
    before = (max(armed) if armed else 0) - SAMPLE_MARGIN
    after = min(ended) if ended else env.cycle
    inside = [(min(running) - SAMPLE_MARGIN, max(running))] if running else []
    env.log.info(f"review: {label}: STATE pass read from cycle {inside[0][0] if inside else '-'} to {inside[0][1] if inside else '-'}, done by {after}")
    return before, after, inside


def overlapped(reads: ShadowReads, inside) -> int:
    """Bursts that were in flight during a window in which the writer was seen running."""
    starts = {(start, end) for _, _, _, _, start, end in reads.beats}
    return sum(1 for start, end in starts for first, last in inside if start <= last and end >= first)


# High dark level without overflow


@cocotb.test()
async def high_dark_level(dut):
    """Mean dark capture of 1,024 frames at about 150,000 codes, where a 32-bit raw sum overflows."""
    wall = time.monotonic()
    env, bench = await started(dut)
    rng = env.rng
    set_index = env.num_sets - 1
    dark = vm.dark_table(set_index)

    # Prior within 10 LSB and true levels within 20 LSB of 150,000 codes
    level = HIGH_DARK_LSB + rng.uniform(-20.0, 20.0, env.num_chan)
    prior = 16 * HIGH_DARK_LSB + rng.integers(-160, 161, env.num_chan)
    scene = DarkScene(env, offset_lsb=level, noise=2.0, set_index=set_index)
    env.log.info(f"review: dark prior of set {set_index} uploaded at {prior.min() / 16:.1f} to {prior.max() / 16:.1f} LSB")
    await env.load_set(set_index, offset=prior)
    await env.commit(table_bit(dark))
    await enable(env)

    # Capture
    await bench.arm(vm.CAP_MODE_DARK_MEAN, set_index, HIGH_DARK_FRAMES)
    sent = 0
    while bench.capture.state == vm.CAP_ARMED and sent < HIGH_DARK_FRAMES + HIGH_DARK_BATCH:
        count = max(1, min(HIGH_DARK_BATCH, HIGH_DARK_FRAMES - bench.capture.accepted))
        for _ in range(count):
            scene.send(scene.view())
        sent += count
        await env.wait_idle()
        env.log.info(f"review: {sent} dark views sent, {bench.capture.accepted} accepted")
    await bench.finish()

    # Independent result from the accepted frames
    offsets = np.asarray(bench.readback.words, dtype=np.int64)
    indices = bench.capture.accepted_indices()
    codes = np.array([scene.clean[index] for index in indices], dtype=np.int64)
    raw_sum = (16 * codes).sum(axis=0)
    total = (16 * codes - prior).sum(axis=0)
    frames = len(indices)
    expected = np.clip(prior + (2 * total + frames) // (2 * frames), 0, (1 << 24) - 1)
    mean = codes.mean(axis=0)
    error = offsets / 16.0 - mean
    worst = float(np.abs(error).max())
    rms = float(np.sqrt(np.mean(error**2)))
    against_level = float(np.abs(offsets / 16.0 - level).max())
    env.log.info(
        f"review: TARGET high dark level: {frames} frames, raw sums of 16 X from {int(raw_sum.min())} to "
        f"{int(raw_sum.max())} (32-bit limit {SUM_MAX}); worst error {worst:.4f} LSB, rms {rms:.4f} LSB against "
        f"the mean of the samples sent (limit {MEAN_LIMIT_LSB} LSB); {against_level:.4f} LSB worst against the "
        f"generating level; {int(bench.capture.rejects.sum())} rejects"
    )
    check(env, frames == HIGH_DARK_FRAMES, f"{frames} frames accepted, expected {HIGH_DARK_FRAMES}")
    check(env, raw_sum.min() > SUM_MAX, "the raw sum stays inside 32 bits, so this run does not test the overflow")
    check(env, not bench.capture.rejects.any(), f"{int(bench.capture.rejects.sum())} samples rejected in a clean capture")
    check(env, not bench.result_kept().any(), "a channel kept its prior")
    wrong = np.flatnonzero(offsets != expected)
    check(env, wrong.size == 0, f"{wrong.size} offsets differ from S / d rounded, first {[(int(c), int(offsets[c]), int(expected[c])) for c in wrong[:4]]}")
    check(env, worst <= MEAN_LIMIT_LSB, f"worst offset error {worst:.4f} LSB, limit {MEAN_LIMIT_LSB}")

    # Corrected dark output with the new table
    await env.swap(table_bit(dark))
    for _ in range(4):
        scene.send(scene.view())
    await env.finish()
    env.log.info(f"review: high dark level run took {time.monotonic() - wall:.1f} s of wall time")


# Shadow reads during capture passes


async def flat_pass_reads(env: VhcEnv, bench, set_index: int, offset_lsb) -> dict:
    """Flat capture whose gain pass runs under back-to-back reads of its shadow."""
    rng = env.rng
    kv = set_kv(env, set_index)
    flat = vm.flat_table(set_index)
    shadow = env.shadow(flat)
    spans = [(vm.REGION_FLAT, set_index, shadow, env.num_chan)]

    # Old entries far from the captured gains, a quarter of them bad
    old_gain = rng.integers(0x580000, 0x680000, env.num_chan)
    old_bad = rng.random(env.num_chan) < 0.25
    await env.load_set(set_index, gain=old_gain, bad=old_bad)
    old = await read_spans(env, spans)

    # Flat frames with gains from about 0.8 to 1.25
    target = env.model.regs[vm.REG_FLAT_TARGET]
    sums = (target * PASS_FRAMES * rng.uniform(0.8, 1.25, env.num_chan)).astype(np.int64)
    codes = flat_codes(rng, sums, PASS_FRAMES, offset_lsb)
    await bench.arm(vm.CAP_MODE_FLAT, set_index, PASS_FRAMES)
    for frame in range(PASS_FRAMES - 1):
        env.send(env.next_view(codes[frame], kv=kv))
    await env.wait_idle()
    state, _, accepted = await bench.status()
    check(env, (state, accepted) == (vm.CAP_ARMED, PASS_FRAMES - 1), f"flat: STATE {state} with {accepted} accepted before the last frame")

    # Last frame under reads
    reads = ShadowReads(env, spans)
    reads.start()
    env.send(env.next_view(codes[PASS_FRAMES - 1], kv=kv))
    polls = await watch_capture(env, bench)
    await reads.stop()
    await bench.finish()
    new = {(vm.REGION_FLAT, set_index): np.asarray(bench.readback.words, dtype=np.int64)}
    label = f"flat pass of set {set_index}"
    before, after, inside = capture_windows(env, label, polls)
    check(env, overlapped(reads, inside) > 0, f"{label}: no read burst was in flight during the pass")
    return judge(env, label, reads, old, new, before, after, inside)


async def dark_pass_reads(env: VhcEnv, bench, set_index: int, offset_lsb) -> dict:
    """Mean dark capture whose pass is slowed by views of its set, under reads of its shadow."""
    rng = env.rng
    dark = vm.dark_table(set_index)
    shadow = env.shadow(dark)
    spans = [(vm.REGION_DARK, set_index, shadow, env.num_chan)]
    scene = DarkScene(env, offset_lsb=offset_lsb.astype(np.float64), noise=2.0, set_index=set_index)

    await env.load_set(set_index, offset=rng.integers(0, 1 << 24, env.num_chan))
    old = await read_spans(env, spans)
    await bench.arm(vm.CAP_MODE_DARK_MEAN, set_index, PASS_FRAMES)
    for _ in range(PASS_FRAMES - 4):
        env.send(scene.view()[0])
    await env.wait_idle()

    # The views after the last frame keep the datapath reading the dark table during the pass
    reads = ShadowReads(env, spans)
    reads.start()
    for _ in range(4 + EXTRA_VIEWS):
        env.send(scene.view()[0])
    polls = await watch_capture(env, bench)
    await reads.stop()
    await bench.finish()
    new = {(vm.REGION_DARK, set_index): np.asarray(bench.readback.words, dtype=np.int64)}
    label = f"mean dark pass of set {set_index} beside streaming views"
    before, after, inside = capture_windows(env, label, polls)
    check(env, overlapped(reads, inside) > 0, f"{label}: no read burst was in flight during the pass")
    return judge(env, label, reads, old, new, before, after, inside)


@cocotb.test()
async def shadow_reads_pass(dut):
    """Back-to-back AXI reads of a capture's shadow through a flat gain pass and a slowed dark pass.

    Every entry read is the entry before the pass or the final one, and the final table
    matches the capture model (no owner write lost).
    """
    wall = time.monotonic()
    env, bench = await started(dut)
    set_index = env.num_sets - 1
    offset_lsb = 200 + env.rng.integers(0, 50, env.num_chan)
    await env.load_set(set_index, offset=16 * offset_lsb)
    await env.commit(table_bit(vm.dark_table(set_index)))
    await enable(env)

    await flat_pass_reads(env, bench, set_index, offset_lsb)
    await dark_pass_reads(env, bench, set_index, offset_lsb)

    # Both results in use
    await env.swap(table_bit(vm.dark_table(set_index)) | table_bit(vm.flat_table(set_index)))
    env.send(env.next_view(offset_lsb + env.rng.integers(1000, 100_000, env.num_chan), kv=set_kv(env, set_index)))
    await env.finish()
    env.log.info(f"review: shadow reads during passes took {time.monotonic() - wall:.1f} s of wall time")


# Shadow reads during tracker walks


async def watch_walk(env: VhcEnv, swaps: int) -> list:
    """Poll TRK_STATUS until the views are out, TRK_SWAP has reached swaps and nothing is pending."""
    polls = []
    for _ in range(POLL_LIMIT):
        value, _ = await env.apb.read(vm.REG_TRK_STATUS)
        polls.append((env.cycle, value))
        idle = not env.source.pending and env.sink.trailers >= env.views_expected()
        if idle and not value & 3 and await read_count(env, "TRK_SWAP") >= swaps:
            return polls
    check(env, False, f"tracker walk not finished after {POLL_LIMIT} status reads")
    return polls


def walk_windows(polls: list) -> list:
    """Runs of polls that read TRK_STATUS.WALKING as 1."""
    windows = []
    first = None
    previous = None
    for cycle, value in polls:
        if value & 1 and first is None:
            first = cycle - SAMPLE_MARGIN
        if not value & 1 and first is not None:
            windows.append((first, previous))
            first = None
        previous = cycle
    if first is not None:
        windows.append((first, previous))
    return windows


@cocotb.test()
async def shadow_reads_walk(dut):
    """Back-to-back AXI reads of the slice shadow while tracker walks write it.

    Each round reads the shadow bank, sends one view (every third round two views back to
    back, so a walk runs while the next view streams), hammers that bank until the walk has
    swapped, and reads it again, checked against the tracker model. Every entry read must be
    the one before the walk or the one after it.
    """
    wall = time.monotonic()
    env = VhcEnv(dut, units=TRACKER_UNITS)
    await env.start()
    scene = new_scene(env)
    await load_channel_tables(env, scene)
    drift_steps(env, scene)
    await env.write(vm.REG_CTRL, TRACK)

    # Two walks, so that both slice banks hold tracker words
    for _ in range(2):
        env.send(env.next_view(scene.codes(env.view_number)))
    await env.wait_idle()

    totals = {"beats": 0, "inside": 0, "inside_old": 0, "inside_new": 0, "changed": 0, "wrong": 0}
    seen_walking = 0
    for round_number in range(WALKS):
        bank = env.shadow(vm.TBL_SLICE)
        spans = [(vm.REGION_SLICE, set_index, bank, vm.NUM_SLICES * env.num_conv) for set_index in range(env.num_sets)]
        old = await read_spans(env, spans)
        swaps = await read_count(env, "TRK_SWAP")
        views = 2 if round_number % 3 == 2 else 1

        # Views under reads; the first view's trailer is the earliest the walk can start
        reads = ShadowReads(env, spans)
        reads.start()
        trailer_beat = len(env.source.accept_cycles) + env.num_chan + 1
        for _ in range(views):
            env.send(env.next_view(scene.codes(env.view_number)))
        polls = await watch_walk(env, swaps + views)
        after = env.cycle
        await reads.stop()
        await env.wait_idle()
        new = await read_spans(env, spans)

        before = env.source.accept_cycles[trailer_beat] if trailer_beat < len(env.source.accept_cycles) else 0
        inside = walk_windows(polls)
        seen_walking += bool(inside)
        stats = judge(env, f"walk round {round_number} (bank {bank}, {views} views)", reads, old, new, before, after, inside)
        for name in totals:
            totals[name] += stats[name]

    env.log.info(
        f"review: {WALKS} walk rounds, WALKING read in {seen_walking}; {totals['beats']} beats, "
        f"{totals['inside']} handed over while a walk was seen running ({totals['inside_old']} old, "
        f"{totals['inside_new']} new among changed entries), {totals['changed']} entries changed, {totals['wrong']} wrong"
    )
    check(env, seen_walking > 0, "TRK_STATUS.WALKING never read as 1, so the reads cannot be shown to overlap a walk")
    check(env, totals["changed"] > 0, "no walk changed an entry of the bank read")
    await env.finish()
    env.log.info(f"review: shadow reads during walks took {time.monotonic() - wall:.1f} s of wall time")


# pytest entry points


def _run(config, case, seed):
    run_test(config, MODULE, case, seed=seed)


def test_high_dark_level_se():
    _run(SE_TINY, "high_dark_level", "review_high_dark_se")


def test_high_dark_level_de():
    _run(DE_TINY, "high_dark_level", "review_high_dark_de")


def test_shadow_reads_pass_se():
    _run(SE_SMALL, "shadow_reads_pass", "review_shadow_pass_se")


def test_shadow_reads_pass_de():
    _run(DE_SMALL, "shadow_reads_pass", "review_shadow_pass_de")


def test_shadow_reads_walk_se():
    _run(SE_WALK, "shadow_reads_walk", "review_shadow_walk_se")


def test_shadow_reads_walk_de():
    _run(DE_WALK, "shadow_reads_walk", "review_shadow_walk_de")
