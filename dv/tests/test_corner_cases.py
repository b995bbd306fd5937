"""Corner-case tests of the slice walk, the slice complete bits, captures and table reads."""

from __future__ import annotations

from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

from model import vhc_model as vm
from tb.axi import RESP_OKAY
from tb.axis import LinkModel, window_excess
from tb.env import VhcEnv
from tb.runner import SimConfig, run_test
from tb.timing import AcceptedLimitSource, ApbMonitor, AxiReadMonitor, apb_write_completing_in, cycle_now, until_cycle
from test_capture import CaptureBench
from test_tracker import NO_TRACK, TRACK, drift_steps, load_channel_tables, new_scene, read_count

MODULE = Path(__file__).stem
SE_SMALL = SimConfig(build="se", num_conv=4)
DE_SMALL = SimConfig(build="de", num_conv=4)

# A walk takes about one cycle per converter, so a cut needs a walk much longer than a status read
SE_WALK = SimConfig(build="se", num_conv=64)
DE_WALK = SimConfig(build="de", num_conv=64)

# The read wait bound comes from the link's full-rate burst, which only a full-size view holds
SE_FULL = SimConfig(build="se", num_conv=512)
DE_FULL = SimConfig(build="de", num_conv=512)

TRACKER_UNITS = ("badchan", "tracker")
WALKING = 1
POLL_LIMIT = 20_000


# Environment


async def started(dut, units=None) -> VhcEnv:
    env = VhcEnv(dut, units=units)
    await env.start()
    env.log.info(f"corner: {env.build.upper()} with {env.num_conv} converters, seed {env.seed}")
    return env


def check(env: VhcEnv, condition, message: str) -> None:
    if not condition:
        env.scoreboard.error(message)


def slice_valid_bits(env: VhcEnv) -> int:
    """TABLE_VALID bits of the slice table, one per set."""
    return ((1 << env.num_sets) - 1) << vm.TBL_SLICE


async def register(env: VhcEnv, addr: int) -> int:
    value, error = await env.apb.read(addr)
    check(env, not error, f"APB read {addr:#05x} answered with pslverr")
    return value


async def slice_bank(env: VhcEnv, bank: int) -> tuple[np.ndarray, np.ndarray]:
    """Raw slice offsets (signed) and gains of both halves of one bank, read over AXI, shape (sets, entries)."""
    entries = vm.NUM_SLICES * env.num_conv
    offsets, gains = [], []
    for set_index in range(env.num_sets):
        words = []
        for first in range(0, entries, 256):
            count = min(256, entries - first)
            beats = await env.axi.read(vm.table_address(vm.REGION_SLICE, set_index, bank, first), count)
            check(env, all(resp == RESP_OKAY for _, resp in beats), f"slice read of bank {bank} not OKAY")
            words += [data for data, _ in beats]
        words = np.array(words, dtype=np.int64)
        offsets.append(vm.to_signed(words & vm.SLICE_OFFSET_MASK, 16))
        gains.append(words >> vm.SLICE_GAIN_SHIFT & vm.SLICE_GAIN_MASK)
    return np.array(offsets), np.array(gains)


def trailers_since(env: VhcEnv, first: int) -> list[tuple[int, np.ndarray]]:
    """(trailer word, sample words) of every output view from output view first on."""
    data, user, last = env.sink.arrays(0)
    heads = np.flatnonzero(user)
    ends = np.flatnonzero(last & ~user)
    return [(int(data[end]), data[head + 1 : end].astype(np.int64)) for head, end in zip(heads[first:], ends[first:])]


# Slice walk cut short


async def wait_walking(env: VhcEnv) -> bool:
    """Poll TRK_STATUS until WALKING reads 1; False when the view ended without it."""
    for _ in range(POLL_LIMIT):
        value = await register(env, vm.REG_TRK_STATUS)
        if value & WALKING:
            return True
        if not env.source.pending and env.sink.trailers >= env.views_expected() and not value:
            return False
    return False


def cut_position(env: VhcEnv, walk, offsets: np.ndarray, gains: np.ndarray) -> tuple[int, list[str]]:
    """Converters the cut walk wrote before it stopped, judged from the shadow read back.

    Each converter's word in every set must be either the walk's new word or the word from
    before the walk, and the new words must be a run from converter 0, because the walk
    takes the converters in order and stops at once.
    """
    problems = []
    kinds = []
    for conv in range(env.num_conv):
        span = slice(vm.NUM_SLICES * conv, vm.NUM_SLICES * (conv + 1))
        new = all(
            (offsets[s, span] == walk.offset_after[s, span]).all() and (gains[s, span] == walk.gain_after[s, span]).all()
            for s in range(env.num_sets)
        )
        old = all(
            walk.old_written[s, span].all()
            and (offsets[s, span] == walk.old_offset[s, span]).all()
            and (gains[s, span] == walk.old_gain[s, span]).all()
            for s in range(env.num_sets)
        )
        kinds.append("both" if new and old else "new" if new else "old" if old else "neither")
    for conv, kind in enumerate(kinds):
        if kind == "neither":
            problems.append(f"converter {conv}: slice word is neither the walk's nor the one before it")
    written = 0
    while written < len(kinds) and kinds[written] in ("new", "both"):
        written += 1
    later_new = [conv for conv in range(written, len(kinds)) if kinds[conv] == "new"]
    if later_new:
        problems.append(f"walk wrote converters {later_new[:6]} after leaving converter {written} unwritten")
    return written, problems


@cocotb.test()
async def slice_walk_cut_short(dut):
    """Tracking cleared mid-walk: the shadow loses its complete bit, a software swap gives identity slices.

    Two full walks first leave both slice banks complete, so the cut walk writes a complete
    shadow. After the cut and a software swap the slice table must be invalid and every
    view corrected with identity slice values. A full walk into that incomplete bank then
    makes it complete again, and its own swap sets the valid bit.
    """
    env = await started(dut, units=TRACKER_UNITS)
    scene = new_scene(env)
    await load_channel_tables(env, scene)
    drift_steps(env, scene)
    slice_bits = slice_valid_bits(env)

    def send_view() -> vm.InputView:
        views = env.send(env.next_view(scene.codes(env.view_number)))
        return views[-1]

    # Two full walks, each swapped in by the tracker
    env.log.info("corner: two tracked views, each walked in full and swapped in")
    await env.write(vm.REG_CTRL, TRACK)
    for number in range(2):
        send_view()
        await env.wait_idle()
        valid = await env.read(vm.REG_TABLE_VALID)
        check(env, valid & slice_bits == slice_bits, f"TABLE_VALID {valid:#x} after full walk {number}: slice table not valid")
    complete = await env.read(vm.REG_COMPLETE)
    check(env, complete >> vm.TBL_SLICE & 1, f"COMPLETE {complete:#x}: slice shadow from the first walk not complete")
    swaps = await read_count(env, "TRK_SWAP")
    check(env, swaps == 2, f"TRK_SWAP {swaps} after two walks")
    cut_bank = env.shadow(vm.TBL_SLICE)
    kept_bank = env.model.active[vm.TBL_SLICE]

    # Cut the third walk about halfway, since its first words leave the update pipeline some cycles after it starts
    env.log.info(f"corner: third walk into complete bank {cut_bank}, TRACK_ENABLE cleared halfway through it")
    view = send_view()
    env.model.tracker.cut(view.index)
    seen = await wait_walking(env)
    check(env, seen, "TRK_STATUS.WALKING never read 1 during the third walk")
    await ClockCycles(dut.clk, env.num_conv // 2)
    await env.write(vm.REG_CTRL, NO_TRACK)
    status = await register(env, vm.REG_TRK_STATUS)
    check(env, status == 0, f"TRK_STATUS {status:#x} right after TRACK_ENABLE was cleared, expected 0")
    await env.wait_idle()
    check(env, await read_count(env, "TRK_SWAP") == swaps, "the cut walk requested a slice swap")
    check(env, len(env.model.tracker.cut_walks) == 1, "the model did not see the cut walk's view as used")

    # The shadow holds a run of new words and the rest from before
    if env.model.tracker.cut_walks:
        walk = env.model.tracker.cut_walks[0]
        offsets, gains = await slice_bank(env, cut_bank)
        written, problems = cut_position(env, walk, offsets, gains)
        for problem in problems:
            check(env, False, f"cut walk: {problem}")
        env.log.info(f"corner: the cut walk wrote {written} of {env.num_conv} converters before it stopped")
        check(env, written < env.num_conv, "the walk was not cut: every converter holds its new word")
        check(env, written > 0, "the walk was cut before its first write, which leaves the complete bits as they were")

    complete = await env.read(vm.REG_COMPLETE)
    check(env, not complete >> vm.TBL_SLICE & 1, f"COMPLETE {complete:#x}: slice shadow still complete after the cut")
    valid = await env.read(vm.REG_TABLE_VALID)
    check(env, valid & slice_bits == slice_bits, f"TABLE_VALID {valid:#x}: active slice bank lost its valid bit")

    # Software swap of the cut bank: invalid, identity slices and UNCAL
    env.log.info("corner: software swap of the cut bank, then views with tracking off")
    await env.swap(1 << vm.TBL_SLICE)
    valid = await env.read(vm.REG_TABLE_VALID)
    check(env, not valid & slice_bits, f"TABLE_VALID {valid:#x}: slice table valid after swapping in a cut walk")
    first = env.sink.headers
    for _ in range(2 * env.num_sets):
        send_view()
    await env.wait_idle()
    for trailer, samples in trailers_since(env, first):
        check(env, trailer >> 8 & 1 == cut_bank, f"trailer {trailer:#x}: slice bank is not the cut bank {cut_bank}")
        check(env, not trailer >> 12 & 1, f"trailer {trailer:#x}: SLICE_VALID set on the cut bank")
        check(env, bool((samples >> 27 & 1).all()), f"trailer {trailer:#x}: {int((samples >> 27 & 1).sum())} samples UNCAL")

    # A full walk into the incomplete bank makes it complete and its swap sets valid
    env.log.info(f"corner: software swap back to bank {kept_bank}, then one full walk into bank {cut_bank}")
    await env.swap(1 << vm.TBL_SLICE)
    complete = await env.read(vm.REG_COMPLETE)
    check(env, not complete >> vm.TBL_SLICE & 1, f"COMPLETE {complete:#x}: cut bank complete before the full walk")
    await env.write(vm.REG_CTRL, TRACK)
    send_view()
    await env.wait_idle()
    check(env, await read_count(env, "TRK_SWAP") == swaps + 1, "the full walk after the cut requested no swap")
    check(env, env.model.active[vm.TBL_SLICE] == cut_bank, "the full walk's swap did not bring in the cut bank")
    valid = await env.read(vm.REG_TABLE_VALID)
    check(env, valid & slice_bits == slice_bits, f"TABLE_VALID {valid:#x}: full walk into the cut bank left it invalid")
    await env.write(vm.REG_CTRL, NO_TRACK)
    first = env.sink.headers
    for _ in range(2 * env.num_sets):
        send_view()
    await env.wait_idle()
    for trailer, _ in trailers_since(env, first):
        check(env, trailer >> 8 & 1 == cut_bank and trailer >> 12 & 1, f"trailer {trailer:#x}: expected the valid bank {cut_bank}")
    await env.finish()


# Slice complete bits of each set in DE


async def expect_complete(env: VhcEnv, halves: tuple[bool, bool], when: str) -> None:
    """COMPLETE bit 4 must read 1 exactly when both halves of the slice shadow are complete."""
    value = await env.read(vm.REG_COMPLETE)
    want = all(halves)
    env.log.info(f"corner: COMPLETE {value:#x} {when} (halves complete: set 0 {halves[0]}, set 1 {halves[1]})")
    check(env, bool(value >> vm.TBL_SLICE & 1) == want, f"COMPLETE {value:#x} {when}: slice bit should read {int(want)}")
    check(env, not value >> (vm.TBL_SLICE + 1), f"COMPLETE {value:#x} {when}: bits above the slice bit set")


async def expect_valid_after_swap(env: VhcEnv, halves: tuple[bool, bool]) -> None:
    """Swap the slice shadow in and check that TABLE_VALID shows each half as it was marked."""
    await env.swap(1 << vm.TBL_SLICE)
    value = await env.read(vm.REG_TABLE_VALID)
    want = halves[0] | halves[1] << 1
    check(env, value >> vm.TBL_SLICE & 3 == want, f"TABLE_VALID {value:#x}: slice bits {value >> vm.TBL_SLICE & 3:#x}, expected {want:#x}")
    for _ in range(4):
        env.send(env.next_view())
    await env.wait_idle()


async def upload_half(env: VhcEnv, set_index: int) -> None:
    entries = vm.NUM_SLICES * env.num_conv
    offsets = env.rng.integers(-400, 400, entries)
    gains = env.rng.integers(int(0.95 * vm.IDENTITY_SLICE_GAIN), int(1.05 * vm.IDENTITY_SLICE_GAIN), entries)
    await env.upload(vm.REGION_SLICE, set_index, vm.slice_words(offsets, gains))


@cocotb.test()
async def slice_complete_per_set(dut):
    """DE: each set's half of the slice shadow marked complete on its own; COMPLETE reads 1 only with both.

    Each half is marked alone (a half never written since reset is not marked), read back
    through COMPLETE and then swapped in, where TABLE_VALID shows which halves were
    complete and the views of each set show identity or the uploaded slices.
    """
    env = await started(dut)
    if env.num_sets != 2:
        raise AssertionError("this case needs the DE build")
    for set_index in range(2):
        await env.load_set(set_index, offset=env.rng.integers(0, 16 * 2000, env.num_chan))
    await env.commit(1 << vm.TBL_DARK0 | 1 << vm.TBL_DARK1)
    await env.enable()
    await expect_complete(env, (False, False), "after reset")

    env.log.info("corner: set 1 half alone in slice bank 1")
    await upload_half(env, 1)
    await expect_complete(env, (False, False), "after the set 1 upload")
    await env.complete(1 << vm.TBL_SLICE)
    await expect_complete(env, (False, True), "with only set 1 written and marked")
    await expect_valid_after_swap(env, (False, True))

    env.log.info("corner: set 0 half alone in slice bank 0")
    await upload_half(env, 0)
    await env.complete(1 << vm.TBL_SLICE)
    await expect_complete(env, (True, False), "with only set 0 written and marked")
    await expect_valid_after_swap(env, (True, False))

    # Bank 1 is the shadow again, with set 1 still complete and set 0 never written
    env.log.info("corner: set 0 half added to bank 1 beside its complete set 1 half, then set 1 rewritten")
    await expect_complete(env, (False, True), "with bank 1 back as the shadow")
    await upload_half(env, 0)
    await expect_complete(env, (False, True), "after the set 0 upload")
    await env.complete(1 << vm.TBL_SLICE)
    await expect_complete(env, (True, True), "after marking with both halves written")
    await upload_half(env, 1)
    await expect_complete(env, (True, False), "after a set 1 upload beside the complete set 0")
    await env.complete(1 << vm.TBL_SLICE)
    await expect_complete(env, (True, True), "after marking both halves")

    env.log.info("corner: one AXI write into the set 0 half clears set 0 alone")
    await env.axi_write(vm.table_address(vm.REGION_SLICE, 0, env.shadow(vm.TBL_SLICE), 5), [vm.IDENTITY_SLICE_GAIN << 32])
    await expect_complete(env, (False, True), "after one write into the set 0 half")
    await env.complete(1 << vm.TBL_SLICE)
    await expect_complete(env, (True, True), "after marking again")
    await expect_valid_after_swap(env, (True, True))
    await expect_complete(env, (True, False), "with bank 0 back as the shadow")
    await env.finish()


# Flat sum limit


SUM_MAX = (1 << 31) - 1
SUM_MIN = -(1 << 31)
LIMIT_FRAMES = 1024
INSIDE_FRAMES = 1022
LIMIT_BATCH = 64
FULL_SCALE = (1 << 20) - 1
OFFSET_MAX = (1 << 24) - 1
SLICE_OFFSET_MIN = -(1 << 15)
SLICE_OFFSET_MAX = (1 << 15) - 1
SLICE_GAIN_MAX = (1 << 24) - 1

# Extremes of p and the 1,022-frame sums stated for the flat sum
P_MAX = 2_101_244
P_MIN = -2_101_248
INSIDE_SUM_MAX = 2_147_471_368
INSIDE_SUM_MIN = -2_147_475_456


def flat_value(code, offset, slice_offset, slice_gain):
    """p of one sample, as the flat capture accumulates it."""
    diff = 16 * np.asarray(code, np.int64) - offset - slice_offset
    scaled = (diff * slice_gain + (1 << 20)) >> 21
    return (scaled + 32) >> 6


class LimitScene:
    """Four converters whose flat sums reach the limits, and one that ends just inside.

    Converter 0 reads X = 2^20 - 2 through O = 0, o = -2^15 and the largest slice gain, the
    largest p, so its sum passes 2^31 - 1 in the 1,023rd frame. Converter 1 reads X = 0
    against the largest offsets, the smallest p, and passes -2^31. Converter 2 is an
    ordinary flat level. Converter 3 reads like converter 0 for 1,022 frames, the largest
    legal sum that stays inside, and then X = 0 for the last two frames. Stuck detection is
    off, because the extreme codes repeat in every view.
    """

    def __init__(self, env: VhcEnv):
        self.env = env
        count = env.num_chan
        self.conv = np.arange(count) // vm.CHAN_PER_CONV
        conv = self.conv
        self.offset = np.select([conv == 1, conv == 2], [OFFSET_MAX, 16 * 1000], 0).astype(np.int64)
        entries = vm.NUM_SLICES * env.num_conv
        entry_conv = np.arange(entries) // vm.NUM_SLICES
        self.slice_offset = np.select([entry_conv == 1, entry_conv == 2], [SLICE_OFFSET_MAX, 0], SLICE_OFFSET_MIN).astype(np.int64)
        self.slice_gain = np.where(entry_conv == 2, vm.IDENTITY_SLICE_GAIN, SLICE_GAIN_MAX).astype(np.int64)
        self.base = np.select([conv == 1, conv == 2], [0, 301_000], FULL_SCALE - 1).astype(np.int64)

    def codes(self, frame: int) -> np.ndarray:
        codes = self.base.copy()
        if frame >= INSIDE_FRAMES:
            codes[self.conv == 3] = 0
        return codes

    def values(self, frame: int, view_number: int) -> np.ndarray:
        channels = np.arange(self.env.num_chan)
        entry = self.conv * vm.NUM_SLICES + ((channels + view_number) & 7)
        return flat_value(self.codes(frame), self.offset, self.slice_offset[entry], self.slice_gain[entry])


@cocotb.test()
async def flat_sum_limit(dut):
    """Flat sums of 1,024 extreme frames saturate at 2^31 - 1 (bad, sticky) and -2^31 (low); 1,022 stay exact."""
    env = await started(dut)
    bench = CaptureBench(env)
    set_index = env.num_sets - 1
    scene = LimitScene(env)

    # The stated extremes of p, recomputed from the flat arithmetic
    largest = int(flat_value(FULL_SCALE - 1, 0, SLICE_OFFSET_MIN, SLICE_GAIN_MAX))
    smallest = int(flat_value(0, OFFSET_MAX, SLICE_OFFSET_MAX, SLICE_GAIN_MAX))
    env.log.info(f"corner: p from {smallest} to {largest}; 1,022 frames sum to {INSIDE_FRAMES * smallest} .. {INSIDE_FRAMES * largest}")
    check(env, (largest, smallest) == (P_MAX, P_MIN), f"extremes of p {largest} and {smallest} differ from the stated {P_MAX} and {P_MIN}")
    check(env, (INSIDE_FRAMES * largest, INSIDE_FRAMES * smallest) == (INSIDE_SUM_MAX, INSIDE_SUM_MIN), "1,022-frame sums differ from the stated ones")
    check(env, (INSIDE_FRAMES + 1) * largest > SUM_MAX and (INSIDE_FRAMES + 1) * smallest < SUM_MIN, "1,023 extreme frames stay inside the limits")

    # Tables and clamp wide open, so every gain is written as computed
    await env.write(vm.REG_GAIN_MIN, 0)
    await env.write(vm.REG_GAIN_MAX, vm.GAIN_MASK)
    await env.write(vm.REG_STUCK_VIEWS, 0)
    await env.load_set(set_index, offset=scene.offset, slice_offset=scene.slice_offset, slice_gain=scene.slice_gain)
    await env.commit(1 << vm.dark_table(set_index) | 1 << vm.TBL_SLICE)
    await env.write(vm.REG_CTRL, vm.CTRL_ENABLE)

    # Every view carries the captured set's tag, so every view is a frame
    env.log.info(f"corner: flat capture of {LIMIT_FRAMES} frames into set {set_index}")
    await bench.arm(vm.CAP_MODE_FLAT, set_index, LIMIT_FRAMES)
    sent = []
    while bench.capture.state == vm.CAP_ARMED and len(sent) < LIMIT_FRAMES + LIMIT_BATCH:
        count = max(1, min(LIMIT_BATCH, LIMIT_FRAMES - bench.capture.accepted))
        for _ in range(count):
            sent.append(env.view_number)
            env.send(env.next_view(scene.codes(len(sent) - 1), kv=set_index))
        await env.wait_idle()
        env.log.info(f"corner: {len(sent)} flat views sent, {bench.capture.accepted} accepted")
    await bench.finish()

    # Sums without a limit over the frames sent, against the sums the pass used
    first = bench.capture.first_view
    accepted = bench.capture.accepted_indices()
    check(env, accepted == list(range(first, first + LIMIT_FRAMES)), f"accepted frames {accepted[:3]}..., expected {LIMIT_FRAMES} from view {first}")
    raw = sum(scene.values(frame, number) for frame, number in enumerate(sent[:LIMIT_FRAMES]))
    kept = bench.capture.total
    for converter in range(4):
        span = scene.conv == converter
        env.log.info(
            f"corner: converter {converter}: sum without limit {int(raw[span].min())} .. {int(raw[span].max())}, "
            f"saturated sum {int(kept[span].min())} .. {int(kept[span].max())}"
        )
    check(env, (raw[scene.conv == 0] > SUM_MAX).all() and (kept[scene.conv == 0] == SUM_MAX).all(), "converter 0 did not pass 2^31 - 1")
    check(env, (raw[scene.conv == 1] < SUM_MIN).all() and (kept[scene.conv == 1] == SUM_MIN).all(), "converter 1 did not pass -2^31")
    check(env, (kept[scene.conv == 3] == raw[scene.conv == 3]).all() and (raw[scene.conv == 3] < SUM_MAX).all(), "converter 3 did not stay inside")

    # The readback was checked entry by entry; these are the outcomes the limits must give
    result = bench.readback
    if result is not None and result.gain is not None:
        bad_by_conv = [int(result.bad[scene.conv == c].sum()) for c in range(4)]
        env.log.info(f"corner: bad channels per converter {bad_by_conv}, events {result.events}")
        check(env, bad_by_conv == [vm.CHAN_PER_CONV, vm.CHAN_PER_CONV, 0, 0], f"bad channels per converter {bad_by_conv}, expected [64, 64, 0, 0]")
        gains = result.gain[scene.conv == 1]
        check(env, (gains == vm.GAIN_MASK).all(), "channels low at -2^31 do not carry GAIN_MAX")
    await env.finish()


# Capture arm and abort timing


ARM = 1
ABORT = 2
JUDGE_LATENCY = 21
TIMING_FRAMES = 64
LEAD_CYCLES = 40
ARM_OFFSETS = (-1, 0, 1)
ABORT_OFFSETS = (-1, 0, 1)
TRAILER_OFFSETS = (-JUDGE_LATENCY - 1, -JUDGE_LATENCY, -JUDGE_LATENCY + 1)


class TimingBench:
    """Cycle-exact arm and abort writes against views offered at chosen cycles.

    The output is ready in every cycle from reset on and the link offers one beat per
    cycle, so a beat released for cycle c is accepted in cycle c. Each timed write is
    checked afterwards against the cycles that the monitors saw.
    """

    def __init__(self, env: VhcEnv):
        self.env = env
        self.bench = CaptureBench(env)
        self.capture = self.bench.capture
        self.apb = ApbMonitor(env)
        env.source.link = LinkModel("full")
        self.kv = 0

    def sync(self) -> None:
        """Bring the block model's capture registers in step with the capture model."""
        cap, capture = self.env.model.capture, self.capture
        cap.state, cap.result = capture.state, capture.result
        cap.accepted, cap.discarded = capture.accepted, capture.discarded

    def view(self, crc=None, trailer: bool = True) -> vm.Beats:
        codes = self.env.rng.integers(100, 4000, self.env.num_chan)
        return self.env.next_view(codes, kv=self.kv, crc=crc, trailer=trailer)

    async def timed_send(self, beats: vm.Beats, lead: int = LEAD_CYCLES) -> tuple[int, int, vm.InputView | None]:
        """Offer beats one per cycle from a cycle lead cycles ahead; returns (first beat cycle, first beat index, view)."""
        env = self.env
        release = await cycle_now(env) + lead
        env.source.link.next_cycle = release
        first = len(env.source.data)
        views = env.send(beats)
        return release, first, views[-1] if views else None

    async def accepted_cycle(self, beat: int) -> int:
        """Cycle in which the given input beat was accepted."""
        source = self.env.source
        while len(source.accept_cycles) <= beat:
            await RisingEdge(self.env.dut.clk)
        return source.accept_cycles[beat]

    async def arm_at(self, cycle: int) -> dict:
        """Write ARM so that it completes in the given cycle; returns what the capture model needs."""
        env, model = self.env, self.env.model
        before = {
            "regs": dict(model.regs),
            "dark_valid": [model.table_valid(vm.dark_table(s)) for s in range(env.num_sets)],
            "pending": list(model.pending),
            "shadow": env.shadow(vm.dark_table(self.kv)),
        }
        await apb_write_completing_in(env, cycle, vm.REG_CAP_CMD, ARM)
        before["cycle"] = self.apb.last_write(vm.REG_CAP_CMD)
        return before

    def armed(self, before: dict, first_view: int) -> None:
        """Arm the capture model once the first used view is known."""
        result = self.capture.arm(
            before["regs"], before["dark_valid"], before["pending"], first_view, before["shadow"], count_refusal=False
        )
        check(self.env, result == vm.RESULT_NONE, f"arm refused with RESULT {result}")
        self.sync()

    async def status(self) -> tuple[int, int, int, int]:
        self.sync()
        value = await self.env.read(vm.REG_CAP_STATUS)
        discarded = await self.env.read(vm.REG_CAP_DISCARDED)
        return value & 7, value >> 4 & 0xF, value >> 16 & 0x7FF, discarded


async def timing_started(dut) -> tuple[VhcEnv, TimingBench]:
    """Output ready in every cycle since reset, which the judgement latency needs."""
    env = VhcEnv(dut)
    env.sink.set_low(0.0)
    await env.start()
    env.log.info(f"corner: {env.build.upper()} with {env.num_conv} converters, seed {env.seed}, output always ready")
    await env.write(vm.REG_CAP_CFG, vm.CAP_MODE_DARK_MIN)
    await env.write(vm.REG_CAP_FRAMES, TIMING_FRAMES)
    await env.write(vm.REG_CTRL, vm.CTRL_ENABLE)
    return env, TimingBench(env)


@cocotb.test()
async def capture_arm_at_header(dut):
    """ARM completing one cycle before, in and one cycle after the header's cycle, from idle and closing an open view.

    A view is used exactly when its header is accepted in or after the arm's cycle. The
    view after the boundary view has a bad CRC, so CAP_STATUS shows whether the boundary
    view was the first frame (one frame accepted) or not (none), and CAP_DISCARDED shows
    that the view after it was a frame in either case.
    """
    env, timing = await timing_started(dut)
    outcomes = []
    for closing in (False, True):
        # A header that closes an open view can wait a cycle, so learn its delay with no capture armed
        delay = 0
        if closing:
            env.send(timing.view(trailer=False))
            await timing.accepted_cycle(len(env.source.data) - 1)
            release, header_beat, _ = await timing.timed_send(timing.view())
            delay = await timing.accepted_cycle(header_beat) - release
            await env.wait_idle()
            env.log.info(f"corner: a header closing an open view is accepted {delay} cycles after it is offered")

        for offset in ARM_OFFSETS:
            label = f"header {'closing an open view' if closing else 'from idle'}, header {offset:+d} from the arm"
            if closing:
                env.send(timing.view(trailer=False))
                await timing.accepted_cycle(len(env.source.data) - 1)

            # Boundary view offered at a known cycle, ARM completing offset cycles before its header
            release, header_beat, _ = await timing.timed_send(timing.view())
            boundary = env.model.views_opened - 1
            planned = release + delay - offset
            before = await timing.arm_at(planned)
            header_cycle = await timing.accepted_cycle(header_beat)
            arm_cycle = before["cycle"]
            check(env, header_cycle - arm_cycle == offset,
                  f"{label}: header in cycle {header_cycle} and arm in {arm_cycle}, planned {release + delay} and {planned}")
            used = header_cycle >= arm_cycle
            timing.armed(before, boundary if used else boundary + 1)

            # The next view fails its CRC, so it is a discarded frame either way
            bad = timing.view()
            bad.data[-1] ^= 1
            env.send(bad)
            await env.wait_idle()
            state, result, accepted, discarded = await timing.status()
            expected = (vm.CAP_ARMED, vm.RESULT_NONE, int(used), 1)
            outcomes.append(f"{label}: boundary view {'used' if used else 'not used'}, accepted {accepted}, discarded {discarded}")
            env.log.info(f"corner: {outcomes[-1]}")
            check(env, (state, result, accepted, discarded) == expected,
                  f"{label}: CAP_STATUS state {state} result {result} accepted {accepted}, discarded {discarded}; expected {expected}")

            # End the capture for the next case
            await env.write(vm.REG_CAP_CMD, ABORT)
            timing.capture.abort()
            timing.sync()
            await env.read(vm.REG_CAP_STATUS)
    await env.finish()


async def arm_before_next(env: VhcEnv, timing: TimingBench) -> None:
    """Arm a few cycles before the header of a view offered at a known cycle, so that view is the first frame."""
    release, _, _ = await timing.timed_send(timing.view())
    before = await timing.arm_at(release - 8)
    timing.armed(before, env.model.views_opened - 1)


async def abort_frame(env: VhcEnv, timing: TimingBench, offset: int, label: str) -> bool:
    """Send one frame and ABORT offset cycles after its judgement cycle; returns whether the frame should count."""
    release, first_beat, view = await timing.timed_send(timing.view())
    trailer_cycle = release + env.num_chan + 1
    abort_cycle = trailer_cycle + JUDGE_LATENCY + offset
    counts = trailer_cycle + JUDGE_LATENCY < abort_cycle

    # The model must see the frame before the abort when it counts, and after it otherwise
    if not counts:
        timing.capture.abort()
    await apb_write_completing_in(env, abort_cycle, vm.REG_CAP_CMD, ABORT)
    seen_trailer = await timing.accepted_cycle(first_beat + env.num_chan + 1)
    seen_abort = timing.apb.last_write(vm.REG_CAP_CMD)
    check(env, (seen_trailer, seen_abort) == (trailer_cycle, abort_cycle),
          f"{label}: trailer in cycle {seen_trailer} and abort in {seen_abort}, planned {trailer_cycle} and {abort_cycle}")
    await env.wait_idle()
    if counts:
        timing.capture.abort()
    timing.sync()
    return counts


@cocotb.test()
async def capture_abort_at_trailer(dut):
    """ABORT one cycle before, in and one cycle after a frame's judgement, and around its trailer on s_axis.

    A frame judged before the abort's cycle counts, so CAP_STATUS shows whether it was
    accepted. When the frame is the last one, a frame that counts starts the pass and the
    capture ends done with its table written. One that does not leaves the capture
    aborted, the shadow incomplete and nothing owned.
    """
    env, timing = await timing_started(dut)
    outcomes = []

    # A frame in the middle of a capture
    for offset in ABORT_OFFSETS + TRAILER_OFFSETS:
        if offset in TRAILER_OFFSETS:
            label = f"abort {offset + JUDGE_LATENCY:+d} from the trailer of a middle frame"
        else:
            label = f"abort {offset:+d} from the judgement of a middle frame"
        await arm_before_next(env, timing)
        for _ in range(2):
            env.send(timing.view())
        await env.wait_idle()
        counts = await abort_frame(env, timing, offset, label)
        state, result, accepted, discarded = await timing.status()
        expected = (vm.CAP_IDLE, vm.RESULT_ABORTED, 3 + int(counts), 0)
        outcomes.append(f"{label}: frame {'counts' if counts else 'dropped'}, accepted {accepted}")
        env.log.info(f"corner: {outcomes[-1]}")
        check(env, (state, result, accepted, discarded) == expected,
              f"{label}: CAP_STATUS state {state} result {result} accepted {accepted}, discarded {discarded}; expected {expected}")

    # The last frame, first the aborts that win, then the one that comes too late
    for offset in sorted(ABORT_OFFSETS):
        label = f"abort {offset:+d} from the judgement of the last frame"
        await arm_before_next(env, timing)
        for _ in range(TIMING_FRAMES - 2):
            env.send(timing.view())
        await env.wait_idle()
        counts = await abort_frame(env, timing, offset, label)
        if counts:
            await timing.bench.finish()
            state, result, accepted, _ = await timing.status()
            expected = (vm.CAP_DONE, vm.RESULT_OK, TIMING_FRAMES)
        else:
            state, result, accepted, _ = await timing.status()
            expected = (vm.CAP_IDLE, vm.RESULT_ABORTED, TIMING_FRAMES - 1)
            owner = await env.read(vm.REG_TABLE_OWNER)
            complete = await env.read(vm.REG_COMPLETE)
            check(env, not owner and not complete & 1 << vm.dark_table(timing.kv),
                  f"{label}: TABLE_OWNER {owner:#x}, COMPLETE {complete:#x} after an abort before the last frame")
        outcomes.append(f"{label}: frame {'counts' if counts else 'dropped'}, STATE {state}, accepted {accepted}")
        env.log.info(f"corner: {outcomes[-1]}")
        check(env, (state, result, accepted) == expected,
              f"{label}: CAP_STATUS state {state} result {result} accepted {accepted}; expected {expected}")
    await env.finish()


# Read wait of the active banks


READ_WAIT_OUTPUT_READY = 1047
READ_WAIT_ANY_OUTPUT = 2498
READ_WAIT_IDLE = 5
LINK_BURST = 185.0
WAIT_VIEWS = 2
OUTPUT_HOLD = 700


class ActiveReader:
    """Single-beat AXI reads of active banks, back to back, until stopped."""

    def __init__(self, env: VhcEnv):
        self.env = env
        self.running = False
        self.task = None
        self.reads = 0
        self.targets = [(region, set_index) for set_index in range(env.num_sets) for region in (vm.REGION_DARK, vm.REGION_FLAT, vm.REGION_SLICE)]

    def start(self) -> None:
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def stop(self) -> None:
        self.running = False
        await self.task

    async def _run(self) -> None:
        env = self.env
        rng = env.rng
        while self.running:
            region, set_index = self.targets[self.reads % len(self.targets)]
            table = vm.TBL_SLICE if region == vm.REGION_SLICE else (vm.dark_table(set_index) if region == vm.REGION_DARK else vm.flat_table(set_index))
            size = vm.NUM_SLICES * env.num_conv if region == vm.REGION_SLICE else env.num_chan
            address = vm.table_address(region, set_index, env.model.active[table], int(rng.integers(0, size)))
            await env.axi_read(address, 1)
            self.reads += 1


async def load_active_tables(env: VhcEnv) -> None:
    """Valid tables in every active bank, so the datapath reads real entries."""
    bits = 1 << vm.TBL_SLICE
    entries = vm.NUM_SLICES * env.num_conv
    for set_index in range(env.num_sets):
        await env.load_set(
            set_index,
            offset=env.rng.integers(0, 16 * 3000, env.num_chan),
            gain=env.rng.integers(int(0.9 * vm.IDENTITY_GAIN), int(1.1 * vm.IDENTITY_GAIN), env.num_chan),
            slice_offset=env.rng.integers(-200, 200, entries),
            slice_gain=env.rng.integers(int(0.95 * vm.IDENTITY_SLICE_GAIN), int(1.05 * vm.IDENTITY_SLICE_GAIN), entries),
        )
        bits |= 1 << vm.dark_table(set_index) | 1 << vm.flat_table(set_index)
    await env.commit(bits)


async def measured_waits(env: VhcEnv, monitor: AxiReadMonitor, label: str, views: int, hold: int = 0) -> list[int]:
    """Reads under views sent at the link limit, the output first held low for hold cycles; returns every wait."""
    first_burst = len(monitor.bursts)
    first_beat = len(env.source.release)
    reader = ActiveReader(env)
    reader.start()
    env.sink.hold(env.cycle + hold)
    for _ in range(views):
        env.send(env.next_view())
    while env.source.pending or env.sink.trailers < env.views_expected():
        await ClockCycles(env.dut.clk, 64)
    await reader.stop()
    await env.wait_idle()
    bursts = monitor.bursts[first_burst:]
    waits = [burst.wait_after_accept for burst in bursts]
    check(env, None not in waits, f"{label}: a read burst never showed RVALID")
    waits = [wait for wait in waits if wait is not None]
    # The link's offer times keep the limit even where backpressure bunches the accepted beats
    offered = env.source.release[first_beat:]
    excess = window_excess(offered)
    env.log.info(
        f"corner: {label}: {len(waits)} active reads, AR handshake to RVALID worst {max(waits)} cycles, "
        f"least {min(waits)}, mean {np.mean(waits):.1f}; input {len(offered)} beats offered with largest window "
        f"excess {excess:.1f} (limit {LINK_BURST:.0f}), {len(env.source.ready_low_cycles)} cycles with s_axis_tready low so far"
    )
    check(env, excess <= LINK_BURST + 1e-9, f"{label}: the link model broke the burst limit ({excess:.1f})")
    check(env, excess > LINK_BURST - 35, f"{label}: the link model did not reach the burst limit ({excess:.1f})")
    return waits


@cocotb.test()
async def active_read_wait(dut):
    """Active-bank reads under input at the link burst limit: worst AR-to-RVALID wait within the stated bounds.

    The first views run with the output ready in every cycle since reset. The later ones
    start with the output held low through part of the link's full-rate burst, so that
    the queues fill, and then run with the output ready low in 10% of cycles at random.
    Reads run back to back through every view, so one of them meets the start of a
    full-rate burst.
    """
    env = VhcEnv(dut)
    env.sink.set_low(0.0)
    await env.start()
    env.log.info(f"corner: {env.build.upper()} with {env.num_conv} converters, seed {env.seed}")
    monitor = AxiReadMonitor(env)

    await load_active_tables(env)
    await env.enable()

    # Reads with nothing streaming take the stated minimum
    idle = []
    for _ in range(6):
        count = len(monitor.bursts)
        await env.axi_read(vm.table_address(vm.REGION_DARK, 0, env.model.active[vm.TBL_DARK0], 0), 1)
        idle += [burst.wait_after_accept for burst in monitor.bursts[count:]]
    env.log.info(f"corner: idle reads took {idle} cycles from AR handshake to RVALID")
    check(env, all(wait == READ_WAIT_IDLE for wait in idle), f"idle reads took {idle} cycles, expected {READ_WAIT_IDLE}")

    env.source.monitor = True
    env.source.link = LinkModel("greedy", seed=f"{env.seed}/link")
    ready_waits = await measured_waits(env, monitor, "output always ready", WAIT_VIEWS)
    check(env, not env.source.ready_low_cycles, f"s_axis_tready low in {len(env.source.ready_low_cycles)} cycles with the output always ready")

    # Holding the output through part of the full-rate burst fills the queues before the datapath runs again
    env.sink.set_low(0.1)
    stalled_waits = await measured_waits(
        env, monitor, f"output held for {OUTPUT_HOLD} cycles, then low in 10% of cycles", WAIT_VIEWS, hold=OUTPUT_HOLD
    )

    worst_ready, worst_stalled = max(ready_waits, default=0), max(stalled_waits, default=0)
    env.log.info(
        f"corner: TARGET read wait: worst {worst_ready} cycles with the output always ready "
        f"(bound {READ_WAIT_OUTPUT_READY}), worst {worst_stalled} cycles with the output held and stalled (bound {READ_WAIT_ANY_OUTPUT})"
    )
    check(env, worst_ready <= READ_WAIT_OUTPUT_READY, f"read waited {worst_ready} cycles with the output always ready, bound {READ_WAIT_OUTPUT_READY}")
    check(env, worst_stalled <= READ_WAIT_ANY_OUTPUT, f"read waited {worst_stalled} cycles with output stalls, bound {READ_WAIT_ANY_OUTPUT}")
    monitor.stop()
    await env.finish()


QUEUE_HOLD = 3000
QUEUE_PACE = 0.8


@cocotb.test()
async def active_read_wait_queued(dut):
    """Active-bank reads when a full queue meets a full-rate burst: worst wait within the bound for any output pattern.

    The output is held while the input arrives at 0.8 beats per cycle, until the block's
    queues are full and input ready stays low long enough for the link's allowance to
    refill. Then the output is released for good and the input runs as fast as the limit
    on accepted beats allows, so the datapath reads without a break while the queue and
    the burst last. Reads run back to back throughout.
    """
    env = VhcEnv(dut)
    await env.start()
    env.log.info(f"corner: {env.build.upper()} with {env.num_conv} converters, seed {env.seed}")
    monitor = AxiReadMonitor(env)
    await load_active_tables(env)
    await env.enable()

    # Queue filling behind a held output
    driver = AcceptedLimitSource(env)
    for _ in range(WAIT_VIEWS):
        driver.send(env.next_view())
    release = await cycle_now(env) + QUEUE_HOLD
    env.sink.hold(release)
    env.sink.set_low(0.0)
    driver.paced(QUEUE_PACE)
    driver.start()
    first_burst = len(monitor.bursts)
    reader = ActiveReader(env)
    reader.start()
    await until_cycle(env, release)
    queued = len(driver.accept_cycles)
    low = driver.ready_low_cycles
    low_run = 0
    while low_run < len(low) and low[-1 - low_run] == low[-1] - low_run:
        low_run += 1
    if low and low[-1] < release - 4:
        low_run = 0
    env.log.info(f"corner: {queued} beats taken while the output was held, input ready low for the last {low_run} cycles of the hold")
    check(env, low_run * 0.82 > LINK_BURST, f"input ready low for only {low_run} cycles before the release, too short to refill the link allowance")

    # Full-rate burst into the full queue
    driver.greedy()
    while driver.pending or env.sink.trailers < env.views_expected():
        await ClockCycles(dut.clk, 64)
    await reader.stop()
    driver.stop()
    await env.wait_idle()
    bursts = monitor.bursts[first_burst:]
    waits = [burst.wait_after_accept for burst in bursts]
    check(env, None not in waits, "a read burst never showed RVALID")
    waits = [wait for wait in waits if wait is not None] or [0]
    excess = window_excess(driver.accept_cycles)
    worst = max(waits)
    env.log.info(
        f"corner: TARGET read wait with a full queue: worst {worst} cycles from AR handshake to RVALID over {len(waits)} reads "
        f"(bound {READ_WAIT_ANY_OUTPUT}); accepted input {len(driver.accept_cycles)} beats with largest "
        f"window excess {excess:.1f} (limit {LINK_BURST:.0f})"
    )
    check(env, excess <= LINK_BURST + 1e-9, f"the accepted input broke the burst limit ({excess:.1f})")
    check(env, excess > LINK_BURST - 35, f"the accepted input did not reach the burst limit ({excess:.1f})")
    check(env, worst <= READ_WAIT_ANY_OUTPUT, f"read waited {worst} cycles with a full queue, bound {READ_WAIT_ANY_OUTPUT}")
    monitor.stop()
    await env.finish()


# Pytest entry points


def _run(config, case, seed):
    run_test(config, MODULE, case, seed=seed)


def test_slice_walk_cut_short_se():
    _run(SE_WALK, "slice_walk_cut_short", "corner_walk_cut_se")


def test_slice_walk_cut_short_de():
    _run(DE_WALK, "slice_walk_cut_short", "corner_walk_cut_de")


def test_slice_complete_per_set_de():
    _run(DE_SMALL, "slice_complete_per_set", "corner_slice_complete_de")


def test_flat_sum_limit_se():
    _run(SE_SMALL, "flat_sum_limit", "corner_flat_limit_se")


def test_flat_sum_limit_de():
    _run(DE_SMALL, "flat_sum_limit", "corner_flat_limit_de")


def test_capture_arm_at_header_se():
    _run(SE_SMALL, "capture_arm_at_header", "corner_arm_header_se")


def test_capture_arm_at_header_de():
    _run(DE_SMALL, "capture_arm_at_header", "corner_arm_header_de")


def test_capture_abort_at_trailer_se():
    _run(SE_SMALL, "capture_abort_at_trailer", "corner_abort_trailer_se")


def test_capture_abort_at_trailer_de():
    _run(DE_SMALL, "capture_abort_at_trailer", "corner_abort_trailer_de")


def test_active_read_wait_full_se():
    _run(SE_FULL, "active_read_wait", "corner_read_wait_se")


def test_active_read_wait_full_de():
    _run(DE_FULL, "active_read_wait", "corner_read_wait_de")


def test_active_read_wait_queued_full_se():
    _run(SE_FULL, "active_read_wait_queued", "corner_read_wait_queued_se")


def test_active_read_wait_queued_full_de():
    _run(DE_FULL, "active_read_wait_queued", "corner_read_wait_queued_de")
