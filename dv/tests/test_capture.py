"""Capture engine tests: dark and flat captures, the gain pass and the arm rules."""

from __future__ import annotations

import math
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

from model import vhc_model as vm
from model.vhc_capture_model import CaptureModel
from tb.axi import RESP_OKAY
from tb.axis import LinkModel
from tb.env import VhcEnv
from tb.runner import SimConfig, run_test

MODULE = Path(__file__).stem
SE_SMALL = SimConfig(build="se", num_conv=4)
DE_SMALL = SimConfig(build="de", num_conv=4)
SE_TINY = SimConfig(build="se", num_conv=2)
DE_TINY = SimConfig(build="de", num_conv=2)

ARM = 1
ABORT = 2
FULL_SCALE = (1 << 20) - 1
AXI_BURST = 256
STATUS_POLL_LIMIT = 40_000
ARM_WINDOW = 4
BATCH = 16
SPIKE_TARGET_LSB = 0.25
SPIKE_SHARE = 0.01


# Environment


async def started(dut) -> tuple[VhcEnv, CaptureBench]:
    env = VhcEnv(dut)
    await env.start()
    bench = CaptureBench(env)
    env.log.info(f"capture: {env.build.upper()} with {env.num_conv} converters, seed {env.seed}")
    return env, bench


def check(env: VhcEnv, condition, message: str) -> None:
    if not condition:
        env.scoreboard.error(message)


def split(beats: vm.Beats, cut: int) -> tuple[vm.Beats, vm.Beats]:
    first = vm.Beats(beats.data[:cut], beats.user[:cut], beats.last[:cut])
    rest = vm.Beats(beats.data[cut:], beats.user[cut:], beats.last[cut:])
    return first, rest


def bad_crc(beats: vm.Beats) -> vm.Beats:
    data = beats.data.copy()
    data[-1] ^= 0x1
    return vm.Beats(data, beats.user, beats.last)


def table_bit(table: int) -> int:
    return 1 << table


async def enable(env: VhcEnv) -> None:
    """Enable the datapath with interpolation off, so that every output sample is its own correction."""
    await env.write(vm.REG_CTRL, vm.CTRL_ENABLE)


async def wait_output_headers(env: VhcEnv, count: int, limit: int = 40_000) -> None:
    for _ in range(limit):
        if env.sink.headers >= count:
            return
        await RisingEdge(env.dut.clk)
    check(env, False, f"output header {count} not seen after {limit} cycles")


async def open_view(env: VhcEnv, beats: vm.Beats, cut: int | None = None) -> vm.Beats:
    """Send the head of a view and wait until it is open at the output; returns the tail."""
    head, tail = split(beats, cut or len(beats) // 2)
    env.send(head)
    await wait_output_headers(env, env.views_expected() + 1)
    await ClockCycles(env.dut.clk, 8)
    return tail


def flat_codes(rng: np.random.Generator, sums, frames: int, offset_lsb) -> np.ndarray:
    """Codes of frames whose flat values X - O/16 sum exactly to the given per-channel sums.

    The values alternate around the mean by a random amount, so that no channel repeats a
    code from one view to the next and none looks stuck. O must be a multiple of 16 and the
    slice table identity.
    """
    sums = np.asarray(sums, dtype=np.int64)
    base = sums // frames
    rest = sums % frames
    values = np.empty((frames, sums.size), dtype=np.int64)
    for frame in range(frames):
        values[frame] = base + (frame < rest)
    pairs = frames // 2
    swing = rng.integers(1, 8, (pairs, sums.size))
    values[0 : 2 * pairs : 2] += swing
    values[1 : 2 * pairs : 2] -= swing
    return values + np.asarray(offset_lsb, dtype=np.int64)


class CaptureBench:
    """Glue between the capture model, the block model and the scoreboard.

    Every view the scoreboard checks is handed to the capture model with the tables it
    used. When a capture ends, the captured shadow table is read back over AXI, compared
    with the capture model and written into the block model, which then predicts the
    stream once the table is swapped in.
    """

    def __init__(self, env: VhcEnv):
        self.env = env
        model = env.model
        model.capture_built = True
        self.capture = CaptureModel(env.num_sets, env.num_conv, count=model.count)
        self.readback = None
        self.worst_relative = 0.0
        self.worst_relative_high = 0.0
        self.worst_excess = 0.0
        self.worst_reciprocal = 0.0
        correct = model.correct

        def correct_and_capture(view, tables):
            result = correct(view, tables)
            self.capture.observe(view, tables)
            return result

        model.correct = correct_and_capture

    # Registers

    async def configure(self, **values) -> None:
        for name, value in values.items():
            await self.env.write(getattr(vm, f"REG_{name.upper()}"), value)

    async def arm(self, mode: int, set_index: int = 0, frames: int = 64, expect: int = vm.RESULT_NONE) -> int:
        await self.env.write(vm.REG_CAP_CFG, mode | set_index << 4)
        await self.env.write(vm.REG_CAP_FRAMES, frames)
        return await self.command(ARM, expect)

    async def command(self, data: int, expect: int | None = None) -> int:
        """Write CAP_CMD; the model state must be in step with every view out so far."""
        env, model, capture = self.env, self.env.model, self.capture
        regs = dict(model.regs)
        dark_valid = [model.table_valid(vm.dark_table(s)) for s in range(env.num_sets)]
        pending = list(model.pending)
        await env.write(vm.REG_CAP_CMD, data)
        done_cycle = env.cycle
        result = None
        if data & ARM:
            config = regs[vm.REG_CAP_CFG]
            mode, set_index = config & 3, config >> 4 & 1
            table = vm.flat_table(set_index) if mode == vm.CAP_MODE_FLAT else vm.dark_table(set_index)
            prior = None
            if set_index < env.num_sets and dark_valid[set_index]:
                dark = vm.dark_table(set_index)
                prior = model.dark_offset[set_index, model.active[dark]]
            first = await self.first_used_view(done_cycle)
            result = capture.arm(
                regs, dark_valid, pending, first, 1 - model.active[table], prior, count_refusal=False
            )
            name = {vm.RESULT_NONE: "armed"}.get(result, f"refused with RESULT {result}")
            env.log.info(f"capture: arm mode {mode} set {set_index} N {regs[vm.REG_CAP_FRAMES]}: {name}, first view {first}")
            if expect is not None:
                check(env, result == expect, f"arm: model says RESULT {result}, test expected {expect}")
        if data & ABORT:
            capture.abort()

        # The counts are the capture model's, which has seen every view out so far
        state = model.capture
        state.accepted, state.discarded = capture.accepted, capture.discarded
        check(
            env,
            (state.state, state.result) == (capture.state, capture.result),
            f"block model capture {state.state}/{state.result} differs from capture model {capture.state}/{capture.result}",
        )
        return result

    async def first_used_view(self, done_cycle: int) -> int:
        """Input index of the first view an arm completing near done_cycle uses."""
        await ClockCycles(self.env.dut.clk, ARM_WINDOW + 2)
        source = self.env.source
        heads = [cycle for cycle, user in zip(source.accept_cycles, source.user) if user]
        near = [cycle for cycle in heads if abs(cycle - done_cycle) <= ARM_WINDOW]
        check(self.env, not near, f"arm at cycle {done_cycle} too close to headers at {near}; the test must arm away from a header")
        return sum(1 for cycle in heads if cycle < done_cycle - ARM_WINDOW)

    async def status(self) -> tuple[int, int, int]:
        value, _ = await self.env.apb.read(vm.REG_CAP_STATUS)
        return value & 7, value >> 4 & 0xF, value >> 16 & 0x7FF

    # Frames

    async def run_frames(self, make_view, limit: int = 2000, batch: int = BATCH) -> int:
        """Send views from make_view() in batches until the capture model leaves armed."""
        env = self.env
        sent = 0
        while self.capture.state == vm.CAP_ARMED and sent < limit:
            # Send about as many frames as the capture still needs
            needed = self.capture.config.frames - self.capture.accepted
            for _ in range(max(1, min(batch, needed + 2))):
                env.send(make_view())
                sent += 1
            await env.wait_idle()
        check(env, self.capture.state != vm.CAP_ARMED, f"capture still armed after {sent} views")
        return sent

    # End of a capture

    async def wait_end(self) -> int:
        """Poll until the block's capture is no longer armed or in its pass; returns STATE."""
        for _ in range(STATUS_POLL_LIMIT):
            state, _, _ = await self.status()
            if state not in (vm.CAP_ARMED, vm.CAP_PASS):
                return state
        check(self.env, False, f"capture still running after {STATUS_POLL_LIMIT} status reads")
        return state

    async def finish(self, expect_state: int = vm.CAP_DONE) -> None:
        """Wait for the end, check the captured table and bring the block model in step."""
        env, model, capture = self.env, self.env.model, self.capture
        state = await self.wait_end()
        await env.wait_idle()
        config = capture.config
        check(env, state == expect_state, f"capture ended in STATE {state}, expected {expect_state}")
        if expect_state == vm.CAP_DONE:
            check(env, capture.state == vm.CAP_PASS, f"capture model in state {capture.state} at the block's pass end")
        else:
            check(env, capture.state == expect_state, f"capture model in state {capture.state}, expected {expect_state}")
        if state == vm.CAP_DONE and capture.state == vm.CAP_PASS:
            words = await self.read_table(config.region, config.set, capture.shadow_bank)
            result = capture.check_readback(words)
            self.readback = result
            for problem in result.errors:
                check(env, False, f"captured {vm.TABLE_NAMES[config.table]} bank {capture.shadow_bank}: {problem}")
            capture.finish_pass(result)
            self.store(result)
            if config.mode == vm.CAP_MODE_FLAT:
                self.gain_invariant(words, config.gain_min, config.gain_max)
                self.worst_relative = max(self.worst_relative, result.worst_relative)
                self.worst_relative_high = max(self.worst_relative_high, result.worst_relative_high)
                self.worst_excess = max(self.worst_excess, result.worst_excess)
                self.worst_reciprocal = max(self.worst_reciprocal, result.worst_reciprocal)
                env.log.info(
                    f"capture: flat pass, {result.checked_gains} gains inside the clamp, worst relative error "
                    f"{result.worst_relative:.3e} (2^{math.log2(result.worst_relative or 2.0**-60):.2f}), "
                    f"{result.worst_excess:.3f} of the allowed distance, {result.ambiguous} near a clamp limit, "
                    f"events {result.events}"
                )
            else:
                env.log.info(f"capture: dark pass checked on {len(words)} channels, events {result.events}")

        # Bring the block model in step and compare every capture register
        cap = model.capture
        cap.state, cap.result = capture.state, capture.result
        cap.accepted, cap.discarded = capture.accepted, capture.discarded
        for register in (vm.REG_CAP_STATUS, vm.REG_CAP_DISCARDED, vm.REG_TABLE_OWNER, vm.REG_COMPLETE, vm.REG_TABLE_VALID):
            await env.read(register)

    def result_kept(self) -> np.ndarray:
        return self.capture.result_table.kept_prior

    async def read_table(self, region: int, set_index: int, bank: int) -> list[int]:
        env = self.env
        words = []
        for first in range(0, env.num_chan, AXI_BURST):
            count = min(AXI_BURST, env.num_chan - first)
            beats = await env.axi.read(vm.table_address(region, set_index, bank, first), count)
            for offset, (data, resp) in enumerate(beats):
                check(env, resp == RESP_OKAY, f"table read at entry {first + offset}: response {resp}")
                words.append(data)
        return words

    def store(self, result) -> None:
        model, config, bank = self.env.model, self.capture.config, self.capture.shadow_bank
        if config.mode == vm.CAP_MODE_FLAT:
            model.flat_gain[config.set, bank] = result.gain
            model.flat_bad[config.set, bank] = result.bad
            model.flat_written[config.set, bank] = True
        else:
            model.dark_offset[config.set, bank] = result.words
            model.dark_written[config.set, bank] = True
        model.complete[config.table][bank] = True

    def gain_invariant(self, words, gain_min: int, gain_max: int) -> None:
        """Every gain inside [GAIN_MIN, GAIN_MAX] or its channel marked bad."""
        broken = [
            channel
            for channel, word in enumerate(words)
            if not word >> vm.FLAT_BAD_BIT & 1 and not gain_min <= word & vm.GAIN_MASK <= gain_max
        ]
        check(self.env, not broken, f"gain invariant: {len(broken)} good gains outside the clamp, first channels {broken[:6]}")
        self.env.log.info(f"capture: gain invariant holds over {len(words)} flat entries" if not broken else "capture: gain invariant broken")


# Scenes


class DarkScene:
    """Dark views of channels with known offsets, slice offsets and noise."""

    def __init__(self, env: VhcEnv, offset_lsb=None, noise: float = 2.0, set_index: int = 0):
        self.env = env
        self.rng = env.rng
        count = env.num_chan
        self.offset = np.asarray(offset_lsb, dtype=np.float64) if offset_lsb is not None else self.rng.uniform(400, 3000, count)
        self.noise = noise
        self.set = set_index
        self.slice_offset = None
        self.clean = {}

    def codes(self, view_number: int) -> np.ndarray:
        channels = np.arange(self.env.num_chan)
        level = self.offset.copy()
        if self.slice_offset is not None:
            entry = (channels // vm.CHAN_PER_CONV) * vm.NUM_SLICES + ((channels + view_number) & 7)
            level += vm.to_signed(self.slice_offset[entry], 16) / 16.0
        noisy = level + self.rng.normal(0.0, self.noise, channels.size)
        return np.clip(np.rint(noisy), 0, FULL_SCALE - 1).astype(np.int64)

    def view(self, spikes: str | None = None, share: float = SPIKE_SHARE, leak: float = 0.0, kv: int | None = None, codes=None):
        """One view; spikes replace a share of samples, leak adds charge to every channel."""
        env = self.env
        number = env.view_number
        clean = self.codes(number) if codes is None else np.asarray(codes, dtype=np.int64)
        dirty = clean.copy()
        if leak:
            dirty = np.clip(dirty + int(leak), 0, FULL_SCALE - 1)
        if spikes:
            hit = self.rng.random(dirty.size) < share
            if spikes == "full":
                dirty[hit] = FULL_SCALE
            else:
                dirty[hit] = np.minimum(dirty[hit] + self.rng.integers(400, 60_000, int(hit.sum())), FULL_SCALE - 1)
        beats = env.next_view(dirty, kv=self.set if kv is None and env.num_sets == 2 else kv)
        return beats, clean

    def send(self, beats_and_clean) -> vm.InputView | None:
        beats, clean = beats_and_clean
        views = self.env.send(beats)
        for view in views:
            self.clean[view.index] = clean
        return views[-1] if views else None


def other_set_view(env: VhcEnv, set_index: int, keep: dict | None = None) -> vm.Beats:
    """A view of the other set; keep holds channel codes to repeat, so a stuck channel stays stuck."""
    codes = env.random_codes(high=4000)
    for channel, code in (keep or {}).items():
        codes[channel] = code
    return env.next_view(codes, kv=1 - set_index)


def rms_against_clean(bench: CaptureBench, scene: DarkScene, offsets) -> tuple[float, float]:
    """Rms and worst distance in LSB of captured offsets from the per-channel clean mean."""
    indices = bench.capture.accepted_indices()
    clean = np.array([scene.clean[index] for index in indices], dtype=np.float64)
    mean = clean.mean(axis=0)
    error = np.asarray(offsets, dtype=np.float64) / 16.0 - mean
    return float(np.sqrt(np.mean(error**2))), float(np.abs(error).max())


def set_kv(env: VhcEnv, set_index: int):
    return set_index if env.num_sets == 2 else 0


# Spike-rejection target


async def spike_target(dut, kinds: tuple[str, ...], prior_off_lsb: float | None) -> None:
    env, bench = await started(dut)
    scene = DarkScene(env, noise=2.0)
    await enable(env)

    # Let three or more shielded channels decide leakage, so that a single spike does not
    await bench.configure(leak_count=2)
    dark = vm.TBL_DARK0

    if prior_off_lsb is None:
        env.log.info("capture: minimum-mode capture from reset for the first prior")
        await bench.arm(vm.CAP_MODE_DARK_MIN, frames=64)
        turn = iter(range(1 << 30))

        def minimum_view():
            number = next(turn)
            leak = 150 if number == 5 else 0
            return scene.view(spikes=kinds[number % len(kinds)], leak=leak)[0]

        await bench.run_frames(minimum_view)
        await bench.finish()
        await env.swap(table_bit(dark))
    else:
        env.log.info(f"capture: prior uploaded {prior_off_lsb} LSB off the true offsets")
        sign = np.where(env.rng.random(env.num_chan) < 0.5, -1.0, 1.0)
        prior = np.rint(16 * (scene.offset + sign * prior_off_lsb)).astype(np.int64)
        await env.load_set(0, offset=prior)
        await env.commit(table_bit(dark))

    env.log.info(f"capture: mean-mode capture of 256 frames with 1% {' and '.join(kinds)} spikes and leakage frames")
    await bench.arm(vm.CAP_MODE_DARK_MEAN, frames=256)
    turn = iter(range(1 << 30))
    sent = 0
    while bench.capture.state == vm.CAP_ARMED and sent < 600:
        for _ in range(BATCH):
            number = next(turn)
            leak = 150 if number in (7, 100) else 0
            scene.send(scene.view(spikes=kinds[number % len(kinds)], leak=leak))
            sent += 1
        await env.wait_idle()
    await bench.finish()

    offsets = bench.readback.words
    rms, worst = rms_against_clean(bench, scene, offsets)
    rejects = bench.capture.rejects
    prior_text = "from the minimum capture" if prior_off_lsb is None else f"{prior_off_lsb} LSB off"
    env.log.info(
        f"capture: TARGET spike rejection ({'+'.join(kinds)} spikes, prior {prior_text}): "
        f"rms {rms:.4f} LSB, worst {worst:.4f} LSB against the clean mean (limit {SPIKE_TARGET_LSB} LSB rms); "
        f"{bench.capture.accepted} frames accepted, {bench.capture.discarded} discarded, "
        f"rejects per channel {rejects.mean():.2f} mean, {int(rejects.max())} max"
    )
    check(env, rms <= SPIKE_TARGET_LSB, f"spike rejection: {rms:.4f} LSB rms from the clean result, limit {SPIKE_TARGET_LSB}")
    check(env, bench.capture.discarded >= 2, "the leakage frames were not discarded")

    # Swap the result in and check the corrected stream
    await env.swap(table_bit(dark))
    for _ in range(4):
        scene.send(scene.view())
    await env.finish()


@cocotb.test()
async def spike_full_scale(dut):
    """Minimum capture from reset, swap, mean capture of 256 frames with 1% full-scale spikes."""
    await spike_target(dut, ("full",), None)


@cocotb.test()
async def spike_sub_saturation(dut):
    """As above with 1% spikes below SAT_LEVEL, caught by the distance test."""
    await spike_target(dut, ("sub",), None)


@cocotb.test()
async def spike_prior_off(dut):
    """Mean capture of 256 frames with both spike kinds from a prior 30 LSB off."""
    await spike_target(dut, ("full", "sub"), 30.0)


# Reciprocal accuracy over the flat range


def boundary_sums(rng: np.random.Generator, low: int, high: int, count: int) -> list[int]:
    """Sums at and just below the seed intervals of the reciprocal, 2^n * (1 + j/64)."""
    sums = []
    for exponent in range(int(math.log2(low)), int(math.log2(high)) + 1):
        for step in sorted(set([0, 1, 31, 32, 63] + rng.integers(0, 64, 4).tolist())):
            value = (64 + step) << exponent >> 6
            for candidate in (value, value - 1, value + 1):
                if low <= candidate < high:
                    sums.append(candidate)
    rng.shuffle(sums)
    return sums[:count]


@cocotb.test()
async def reciprocal_range(dut):
    """Flat captures over four bands from just above N*FLAT_MIN to near 2^20 per frame."""
    env, bench = await started(dut)
    frames = 64
    offset_lsb = np.full(env.num_chan, 100, dtype=np.int64)
    await env.load_set(0, offset=16 * offset_lsb)
    await env.commit(table_bit(vm.TBL_DARK0))
    await enable(env)
    flat_min = env.model.regs[vm.REG_FLAT_MIN]

    # Each band spans a factor of 8 and its target keeps every gain between 0.49 and 3.9
    bands = ((flat_min, 1000), (2048, 8000), (16384, 64000), (131072, 512000))
    for number, (low, target) in enumerate(bands):
        high = min(8 * low, FULL_SCALE - 120) if number < 3 else FULL_SCALE - 120
        low_sum, high_sum = frames * low, frames * high
        sums = np.exp(env.rng.uniform(math.log(low_sum + 1), math.log(high_sum), env.num_chan)).astype(np.int64)
        special = boundary_sums(env.rng, low_sum + 1, high_sum, env.num_chan // 2)
        sums[: len(special)] = special
        if number == 0:
            sums[-2:] = (low_sum, low_sum + 1)
        sums = env.rng.permutation(sums)
        codes = flat_codes(env.rng, sums, frames, offset_lsb)
        env.log.info(f"capture: band {number}: per-frame flat {low} to {high}, FLAT_TARGET {target}")
        await bench.configure(flat_target=target)
        await bench.arm(vm.CAP_MODE_FLAT, frames=frames)
        for frame in range(frames):
            env.send(env.next_view(codes[frame]))
        await env.wait_idle()
        await bench.finish()
        result = bench.readback
        expected_low = 1 if number == 0 else 0
        check(env, result.events.get("FLAT_LOW") == expected_low, f"band {number}: FLAT_LOW {result.events}, expected {expected_low}")
        check(env, result.checked_gains == env.num_chan - expected_low, f"band {number}: only {result.checked_gains} gains measured")

    env.log.info(
        f"capture: TARGET reciprocal: worst relative gain error {bench.worst_relative:.3e} "
        f"(2^{math.log2(bench.worst_relative):.2f}) against T*N*2^22/S over {len(bands) * env.num_chan} channels, "
        f"{bench.worst_relative_high:.3e} (2^{math.log2(bench.worst_relative_high):.2f}) over gains of 2 and more, "
        f"{bench.worst_excess:.3f} of the tolerance T*N/S + 1/2 LSB; the reciprocal's own error is at least "
        f"{bench.worst_reciprocal:.3e} once the final 1/2 LSB rounding is taken off (limit 2^-22 = {2.0**-22:.3e})"
    )
    check(env, bench.worst_reciprocal < 2.0**-22, f"reciprocal error {bench.worst_reciprocal:.3e} is not below 2^-22")
    await env.swap(table_bit(vm.TBL_FLAT0))
    for _ in range(3):
        env.send(env.next_view(offset_lsb + env.rng.integers(1000, 100_000, env.num_chan)))
    await env.finish()


# Flat corner cases


def pick(rng: np.random.Generator, pool: list[int], count: int) -> list[int]:
    """Take count channels out of the pool."""
    chosen = [pool.pop(int(rng.integers(0, len(pool)))) for _ in range(count)]
    return chosen


def plain_channels(env: VhcEnv) -> list[int]:
    """Channels that are neither shielded nor charge injection."""
    local = np.arange(env.num_chan) % vm.CHAN_PER_CONV
    return [int(channel) for channel in np.flatnonzero((local >= 2) & (local <= 62))]


@cocotb.test()
async def flat_corners(dut):
    """Low, dead, below-offset, flagged and clamp-edge channels; CRC failure on the last frame; refused swaps."""
    env, bench = await started(dut)
    rng = env.rng
    set_index = env.num_sets - 1
    dark, flat = vm.dark_table(set_index), vm.flat_table(set_index)
    frames = 64
    await enable(env)

    env.log.info("capture: flat arm without a valid dark table")
    await bench.arm(vm.CAP_MODE_FLAT, set_index, frames, expect=vm.RESULT_NO_PRIOR)
    await env.read(vm.REG_CAP_STATUS)

    offset_lsb = 200 + rng.integers(0, 50, env.num_chan)
    await env.load_set(set_index, offset=16 * offset_lsb)
    await env.commit(table_bit(dark))

    # Clamp from 0.75 to 1.25 around a gain of one
    gain_min, gain_max, target = 0x300000, 0x500000, 0x40000
    await bench.configure(stuck_views=4, gain_min=gain_min, gain_max=gain_max, flat_target=target)
    flat_min = env.model.regs[vm.REG_FLAT_MIN]
    nominal = target * frames
    sums = (nominal * rng.uniform(0.85, 1.15, env.num_chan)).astype(np.int64)
    pool = plain_channels(env)
    dead = pick(rng, pool, 4)
    below = pick(rng, pool, 2)
    at_min = pick(rng, pool, 2)
    edges = pick(rng, pool, 14)
    far = pick(rng, pool, 3)
    saturated = pick(rng, pool, 2)
    stuck = pick(rng, pool, 1)
    tagged = pick(rng, pool, 1)
    discarded_only = pick(rng, pool, 1)
    sums[dead] = rng.integers(0, 4 * frames, len(dead))
    sums[below] = -20 * frames
    sums[at_min] = (frames * flat_min, frames * flat_min + 1)
    deltas = (-2.0, -1.0, -0.5, 0.0, 0.5, 1.0, 2.0)
    for number, delta in enumerate(deltas):
        for limit, channel in ((gain_max, edges[number]), (gain_min, edges[number + len(deltas)])):
            sums[channel] = round(target * frames * (1 << 22) / (limit + delta))
    sums[far] = (nominal // 8, nominal * 2, nominal // 64)
    codes = flat_codes(rng, sums, frames, offset_lsb)
    for frame in (3, 10, 20):
        codes[frame, saturated] = FULL_SCALE
    codes[:, stuck] = offset_lsb[stuck] + nominal // frames

    def frame_view(frame: int, discard: bool = False) -> vm.Beats:
        tags = None
        if frame == 30:
            tags = vm.slice_of(np.arange(env.num_chan), env.view_number)
            tags[tagged] ^= 1
        values = codes[frame].copy()
        if discard:
            values[discarded_only] = FULL_SCALE
        beats = env.next_view(values, kv=set_kv(env, set_index), tags=tags)
        return bad_crc(beats) if discard else beats

    def other_views(frame: int) -> None:
        if env.num_sets == 2:
            beats = other_set_view(env, set_index, {stuck[0]: int(codes[0, stuck[0]])})
            env.send(bad_crc(beats) if frame == 7 else beats)

    env.log.info("capture: flat capture with corner channels")
    await bench.arm(vm.CAP_MODE_FLAT, set_index, frames)
    await env.read(vm.REG_TABLE_OWNER)

    # Register writes after the arm apply to the next capture only
    await bench.configure(flat_target=0x1000, flat_min=0, gain_min=0, gain_max=0x400000, cap_frames=200, cap_cfg=vm.CAP_MODE_DARK_MEAN)

    # The captured flat shadow is owned, the locked dark table's shadow is not
    shadow = 1 - env.model.active[flat]
    await env.axi_write(vm.table_address(vm.REGION_FLAT, set_index, shadow, 5), [0x400000])
    await env.axi_write(vm.table_address(vm.REGION_DARK, set_index, 1 - env.model.active[dark], 5), [0x1230])
    for frame in range(frames - 1):
        other_views(frame)
        if frame != 20:
            env.send(frame_view(frame))
            continue

        # Swaps of the captured and the locked table mid-view are refused
        tail = await open_view(env, frame_view(frame))
        await env.read(vm.REG_TABLE_OWNER)
        await env.swap(table_bit(dark), wait=False)
        await env.swap(table_bit(flat), wait=False)
        await env.read(vm.REG_SWAP)
        env.send(tail)

    # CRC failure on the frame that would have been the last; its saturated sample must not stick
    env.send(frame_view(frames - 1, discard=True))
    await env.wait_idle()
    state, result, accepted = await bench.status()
    check(env, (state, accepted) == (vm.CAP_ARMED, frames - 1), f"after the CRC failure: STATE {state}, {accepted} accepted, expected armed with {frames - 1}")
    check(env, bench.capture.status_word() == (state | result << 4 | accepted << 16), f"CAP_STATUS {state}/{result}/{accepted} differs from the capture model")
    discarded, _ = await env.apb.read(vm.REG_CAP_DISCARDED)
    check(env, discarded == bench.capture.discarded == 1, f"CAP_DISCARDED {discarded}, model {bench.capture.discarded}, expected 1")
    env.send(frame_view(frames - 1))
    await bench.finish()

    events = bench.readback.events
    check(env, events["FLAT_LOW"] == len(dead) + len(below) + 1, f"FLAT_LOW {events['FLAT_LOW']}, expected {len(dead) + len(below) + 1}")
    check(env, events["FLAT_STICKY"] == len(saturated) + len(stuck) + len(tagged), f"FLAT_STICKY {events['FLAT_STICKY']}")
    check(env, events["FLAT_CLAMP"] >= len(far) + 1 + 2, f"FLAT_CLAMP {events['FLAT_CLAMP']}, expected the far and outer edge channels")
    env.log.info(f"capture: {bench.readback.ambiguous} channels had G0 within tolerance of a clamp limit")

    # Swap the gains in and check the stream with them
    await env.swap(table_bit(flat))
    for frame in range(3):
        other_views(frame)
        env.send(env.next_view(codes[frame], kv=set_kv(env, set_index)))
    await env.finish()


# Dark corner cases


@cocotb.test()
async def dark_corners(dut):
    """Leakage boundaries, reject limit, flagged channels, distance edges, mid-view swaps and a failed last frame."""
    env, bench = await started(dut)
    rng = env.rng
    set_index = 0
    dark, flat = vm.dark_table(set_index), vm.flat_table(set_index)
    true = rng.integers(400, 3000, env.num_chan)
    scene = DarkScene(env, offset_lsb=true, noise=1.5, set_index=set_index)
    prior = 16 * true + rng.integers(-40, 40, env.num_chan)
    local = np.arange(env.num_chan) % vm.CHAN_PER_CONV
    shielded = np.flatnonzero(local < 2)
    prior[shielded] = 16 * true[shielded]
    pool = plain_channels(env)
    spiked_below, spiked_at = pick(rng, pool, 1)[0], pick(rng, pool, 1)[0]
    saturated = pick(rng, pool, 1)[0]
    stuck = pick(rng, pool, 1)[0]
    edge = pick(rng, pool, 1)[0]
    tagged = pick(rng, pool, 1)[0]
    far_high, far_low = pick(rng, pool, 2)
    prior[[stuck, edge]] = 16 * true[[stuck, edge]]
    prior[far_high] = 16 * (true[far_high] + 300)
    prior[far_low] = 16 * (true[far_low] - 300)

    # Prior in, and complete shadows of the flat and slice tables to swap in mid-capture
    slice_entries = vm.NUM_SLICES * env.num_conv
    slice_offset = rng.integers(-200, 200, slice_entries)
    slice_gain = rng.integers(int(0.95 * (1 << 23)), int(1.05 * (1 << 23)), slice_entries)
    for each in range(env.num_sets):
        await env.load_set(each, offset=prior if each == set_index else 16 * true)
    await env.commit(sum(table_bit(vm.dark_table(each)) for each in range(env.num_sets)))
    await env.load_set(set_index, gain=rng.integers(int(0.9 * (1 << 22)), int(1.1 * (1 << 22)), env.num_chan))
    for each in range(env.num_sets):
        await env.load_set(each, slice_offset=slice_offset, slice_gain=slice_gain)
    await env.complete(table_bit(flat) | table_bit(vm.TBL_SLICE))
    await bench.configure(leak_count=1)
    await enable(env)

    # Frame plan: 68 frames, of which 6, 9, 12 and 66 are discarded
    discarded = (6, 9, 12, 66)
    accepted = [frame for frame in range(68) if frame not in discarded]
    discarded_only = pick(rng, pool, 1)[0]
    spikes = {spiked_below: accepted[:31], spiked_at: accepted[-32:], saturated: accepted[10:20], discarded_only: discarded}

    def frame_view(frame: int) -> vm.Beats:
        codes = scene.codes(env.view_number)
        for channel, hits in spikes.items():
            if frame in hits:
                codes[channel] = FULL_SCALE
        codes[stuck] = true[stuck]
        boundary = {1: 256, 2: 257, 3: -256, 4: -257}
        if frame in boundary:
            codes[edge] = true[edge] + boundary[frame]
        if frame == 5:
            codes[shielded[0]] = true[shielded[0]] + 65
        if frame == 6:
            codes[shielded[[0, 2]]] = true[shielded[[0, 2]]] + 65
        if frame == 8:
            codes[shielded[[0, 2]]] = true[shielded[[0, 2]]] + 64
        if frame == 9:
            codes[shielded[[1, 3]]] = FULL_SCALE
        if frame == 12:
            codes = codes + 150
        tags = vm.slice_of(np.arange(env.num_chan), env.view_number)
        if frame in (2, 3):
            tags[tagged] ^= 4
        beats = env.next_view(codes, kv=set_kv(env, set_index), tags=tags)
        return bad_crc(beats) if frame in (12, 66) else beats

    env.log.info("capture: mean dark capture with corner channels")
    await bench.arm(vm.CAP_MODE_DARK_MEAN, set_index, 64)
    await env.read(vm.REG_TABLE_OWNER)

    # Register writes after the arm apply to the next capture only; the captured shadow refuses AXI writes
    await bench.configure(dark_distance=0x100, leak_threshold=0x10, leak_count=0, reject_limit=1, cap_discard_limit=1, cap_frames=100)
    await env.axi_write(vm.table_address(vm.REGION_DARK, set_index, 1 - env.model.active[dark], 7), [0x4560])
    for frame in range(68):
        if env.num_sets == 2:
            env.send(other_set_view(env, set_index, {stuck: int(true[stuck])}))
        if frame != 20:
            env.send(frame_view(frame))
            continue

        # Mid-view: the dark swap is refused, the flat and slice swaps are taken after this view
        tail = await open_view(env, frame_view(frame))
        await env.read(vm.REG_TABLE_OWNER)
        await env.swap(table_bit(dark), wait=False)
        await env.swap(table_bit(flat), wait=False)
        await env.swap(table_bit(vm.TBL_SLICE), wait=False)
        await env.read(vm.REG_SWAP)
        env.send(tail)
        await env.wait_swaps(table_bit(flat) | table_bit(vm.TBL_SLICE))
        scene.slice_offset = slice_offset
        await env.wait_idle()
        state, _, count = await bench.status()
        check(env, (state, count) == (vm.CAP_ARMED, 18), f"after frame 20: STATE {state}, {count} accepted, expected armed with 18")
    await bench.finish()

    rejects = bench.capture.rejects
    kept = bench.result_kept()
    for channel, name in ((spiked_at, "32 spikes"), (far_high, "prior 300 LSB high"), (far_low, "prior 300 LSB low"), (stuck, "stuck")):
        check(env, kept[channel], f"channel {channel} ({name}, {rejects[channel]} rejects) did not keep its prior")
    for channel, name in ((spiked_below, "31 spikes"), (saturated, "10 saturated"), (edge, "distance edges"), (tagged, "tag errors")):
        check(env, not kept[channel], f"channel {channel} ({name}, {rejects[channel]} rejects) kept its prior")
    check(env, rejects[edge] == 2 and rejects[tagged] == 2, f"rejects: edge {rejects[edge]}, tagged {rejects[tagged]}, expected 2 each")
    leak_frames = sum(1 for record in bench.capture.frames if record.leakage)
    check(env, leak_frames == 3, f"{leak_frames} leakage frames in the model, expected 3")

    await env.swap(table_bit(dark))
    for _ in range(3):
        env.send(env.next_view(scene.codes(env.view_number), kv=set_kv(env, set_index)))
    await env.finish()


# Abort and re-arm


@cocotb.test()
async def abort_rearm(dut):
    """Abort mid-view, re-arm in the same view, ARM with ABORT, ABORT while idle."""
    env, bench = await started(dut)
    scene = DarkScene(env, noise=2.0)
    await enable(env)
    await bench.arm(vm.CAP_MODE_DARK_MIN, frames=64)
    for _ in range(10):
        env.send(scene.view(spikes="full")[0])
    await env.wait_idle()

    # Abort with a clean view open, then arm again inside the same view
    tail = await open_view(env, scene.view()[0])
    await env.wait_idle()
    await bench.command(ABORT)
    await env.read(vm.REG_CAP_STATUS)
    await env.read(vm.REG_TABLE_OWNER)
    await bench.arm(vm.CAP_MODE_DARK_MIN, frames=64)
    await env.read(vm.REG_CAP_STATUS)
    await env.read(vm.REG_TABLE_OWNER)
    env.send(tail)

    # A low sample with a wrong tag must not reach the minimum, and an always saturated channel has none
    low_tagged, always_saturated = pick(env.rng, plain_channels(env), 2)
    turn = iter(range(1 << 30))

    def minimum_view():
        number = next(turn)
        codes = scene.codes(env.view_number)
        codes[always_saturated] = FULL_SCALE
        tags = vm.slice_of(np.arange(env.num_chan), env.view_number)
        if number == 5:
            codes[low_tagged] = 0
            tags[low_tagged] ^= 2
        return env.next_view(codes, tags=tags)

    await bench.run_frames(minimum_view)
    await bench.finish()
    check(env, bench.capture.first_view == 11 and bench.capture.frames[0].index == 11, "the re-armed capture used the view open at its arm")
    offsets = bench.readback.words
    check(env, offsets[always_saturated] == (1 << 24) - 1, f"always saturated channel: offset {int(offsets[always_saturated]):#x}, expected 0xffffff")
    check(env, offsets[low_tagged] > 16 * 100, f"flagged low sample reached the minimum: offset {int(offsets[low_tagged]):#x}")
    await env.swap(table_bit(vm.TBL_DARK0))

    # ARM and ABORT in one write while idle: armed, then aborted
    await bench.arm(vm.CAP_MODE_DARK_MEAN, frames=64)
    await bench.command(ARM | ABORT, expect=vm.RESULT_BUSY)
    await env.read(vm.REG_CAP_STATUS)
    await bench.command(ARM | ABORT, expect=vm.RESULT_NONE)
    await env.read(vm.REG_CAP_STATUS)

    # ABORT with nothing armed changes nothing
    await bench.command(ABORT)
    await env.read(vm.REG_CAP_STATUS)
    env.send(scene.view()[0])
    await env.finish()


# Arm refusals


async def expect_status(env: VhcEnv, bench: CaptureBench, state: int, result: int) -> None:
    got = await bench.status()
    check(env, got[:2] == (state, result), f"CAP_STATUS STATE {got[0]} RESULT {got[1]}, expected {state} and {result}")
    check(env, (bench.capture.state, bench.capture.result) == (state, result), f"capture model {bench.capture.state}/{bench.capture.result}")


@cocotb.test()
async def arm_refusals(dut):
    """Every refusal, in the specification's order: busy, bad config, pending swap, no prior."""
    env, bench = await started(dut)
    scene = DarkScene(env, noise=2.0)
    await enable(env)
    other = 1 if env.num_sets == 1 else None

    # No prior
    await bench.arm(vm.CAP_MODE_DARK_MEAN, expect=vm.RESULT_NO_PRIOR)
    await bench.arm(vm.CAP_MODE_FLAT, expect=vm.RESULT_NO_PRIOR)
    await expect_status(env, bench, vm.CAP_IDLE, vm.RESULT_NO_PRIOR)

    # Bad config, ahead of no prior
    for mode, set_index, frames in ((3, 0, 64), (vm.CAP_MODE_DARK_MEAN, 0, 63), (vm.CAP_MODE_FLAT, 0, 1025), (vm.CAP_MODE_DARK_MEAN, 0, 0)):
        await bench.arm(mode, set_index, frames, expect=vm.RESULT_BAD_CONFIG)
    if other is not None:
        await bench.arm(vm.CAP_MODE_DARK_MIN, other, 64, expect=vm.RESULT_BAD_CONFIG)
    else:
        await bench.arm(vm.CAP_MODE_DARK_MEAN, 1, 64, expect=vm.RESULT_NO_PRIOR)
    await bench.arm(vm.CAP_MODE_DARK_MIN, 0, 1024, expect=vm.RESULT_NONE)
    await bench.command(ABORT)
    await env.read(vm.REG_CAP_STATUS)

    # Busy, ahead of bad config; the running capture goes on
    await bench.arm(vm.CAP_MODE_DARK_MIN, frames=64)
    await bench.arm(3, 0, 64, expect=vm.RESULT_BUSY)
    await bench.arm(vm.CAP_MODE_DARK_MIN, 0, 2000, expect=vm.RESULT_BUSY)
    for _ in range(20):
        env.send(scene.view()[0])
    await env.wait_idle()
    state, result, accepted = await bench.status()
    check(env, (state, result, accepted) == (vm.CAP_ARMED, vm.RESULT_BUSY, 20), f"CAP_STATUS {state}/{result}/{accepted}, expected armed, busy, 20 accepted")
    await bench.arm(vm.CAP_MODE_DARK_MIN, frames=64, expect=vm.RESULT_BUSY)
    await bench.run_frames(lambda: scene.view()[0])
    await bench.finish()

    # A pending swap of the dark table: bad config still comes first, then busy
    tail = await open_view(env, scene.view()[0])
    await env.swap(table_bit(vm.TBL_DARK0), wait=False)
    await bench.arm(3, 0, 64, expect=vm.RESULT_BAD_CONFIG)
    await bench.arm(vm.CAP_MODE_DARK_MEAN, 0, 64, expect=vm.RESULT_BUSY)
    await bench.arm(vm.CAP_MODE_FLAT, 0, 64, expect=vm.RESULT_BUSY)
    await bench.arm(vm.CAP_MODE_DARK_MIN, 0, 64, expect=vm.RESULT_BUSY)
    if env.num_sets == 2:
        await bench.arm(vm.CAP_MODE_DARK_MIN, 1, 64, expect=vm.RESULT_NONE)
        await bench.command(ABORT)
    env.send(tail)
    await env.wait_swaps(table_bit(vm.TBL_DARK0))
    await env.wait_idle()

    # A pending swap of the flat table blocks a flat capture only
    tail = await open_view(env, scene.view()[0])
    await env.swap(table_bit(vm.TBL_FLAT0), wait=False)
    await bench.arm(vm.CAP_MODE_FLAT, 0, 64, expect=vm.RESULT_BUSY)
    await bench.arm(vm.CAP_MODE_DARK_MEAN, 0, 64, expect=vm.RESULT_NONE)
    await bench.command(ABORT)
    env.send(tail)
    await env.wait_swaps(table_bit(vm.TBL_FLAT0))
    await env.wait_idle()
    await expect_status(env, bench, vm.CAP_IDLE, vm.RESULT_ABORTED)

    # Busy during the pass; ABORT has no effect there
    await bench.arm(vm.CAP_MODE_DARK_MEAN, 0, 64)
    views = [scene.view()[0] for _ in range(64 + 24)]
    env.send(vm.Beats.concat(views))
    seen_pass = False
    for _ in range(STATUS_POLL_LIMIT):
        state, _, _ = await bench.status()
        if state != vm.CAP_ARMED:
            seen_pass = state == vm.CAP_PASS
            break
    check(env, seen_pass, f"the pass was not seen (STATE went to {state})")
    if seen_pass:
        await env.apb.write(vm.REG_CAP_CMD, ARM)
        env.model.count("ARM_REFUSED")
        state, result, _ = await bench.status()
        check(env, (state, result) == (vm.CAP_PASS, vm.RESULT_BUSY), f"arm during the pass: STATE {state} RESULT {result}, expected pass and busy")
        await env.apb.write(vm.REG_CAP_CMD, ABORT)
        state, result, _ = await bench.status()
        check(env, state in (vm.CAP_PASS, vm.CAP_DONE) and result != vm.RESULT_ABORTED, f"abort during the pass: STATE {state} RESULT {result}")
    await bench.finish()
    await env.finish()


# Discard limit


@cocotb.test()
async def discard_limit(dut):
    """Leakage in every frame ends at CAP_DISCARD_LIMIT; a limit of 0 acts as 1; the shadow stays untouched."""
    env, bench = await started(dut)
    scene = DarkScene(env, noise=2.0)
    await env.load_set(0, offset=np.rint(16 * scene.offset).astype(np.int64))
    await env.commit(table_bit(vm.TBL_DARK0))
    await env.load_set(0, offset=env.rng.integers(0, 1 << 24, env.num_chan))
    await enable(env)

    await bench.configure(cap_discard_limit=6)
    await bench.arm(vm.CAP_MODE_DARK_MEAN, frames=64)
    await bench.run_frames(lambda: scene.view(leak=200)[0], batch=4)
    await bench.finish(expect_state=vm.CAP_FAILED)
    check(env, bench.capture.discarded == 6 and bench.capture.result == vm.RESULT_DISCARD_LIMIT, "the capture did not fail at 6 discards")
    await env.axi_read(vm.table_address(vm.REGION_DARK, 0, 1, 0), env.num_chan)

    # A limit of 0 fails at the first discarded frame; later views are not frames
    await bench.configure(cap_discard_limit=0)
    await bench.arm(vm.CAP_MODE_DARK_MEAN, frames=64)
    env.send(bad_crc(scene.view()[0]))
    for _ in range(3):
        env.send(scene.view()[0])
    await env.wait_idle()
    await bench.finish(expect_state=vm.CAP_FAILED)
    check(env, (bench.capture.discarded, bench.capture.accepted) == (1, 0), "limit 0: the capture did not fail at the first discard")
    await env.axi_read(vm.table_address(vm.REGION_DARK, 0, 1, 0), env.num_chan)
    await env.swap(table_bit(vm.TBL_DARK0))
    env.send(scene.view()[0])
    await env.finish()


# Reject limits


@cocotb.test()
async def reject_limits(dut):
    """REJECT_LIMIT of 63 around the saturating reject count, then a limit of 0 that keeps every prior."""
    env, bench = await started(dut)
    scene = DarkScene(env, noise=2.0)
    await env.load_set(0, offset=np.rint(16 * scene.offset).astype(np.int64))
    await env.commit(table_bit(vm.TBL_DARK0))
    await enable(env)
    pool = plain_channels(env)
    below, at, every = pick(env.rng, pool, 3)
    counts = {below: 62, at: 63, every: 1 << 20}
    turn = iter(range(1 << 30))

    def spiked_view() -> vm.Beats:
        number = next(turn)
        codes = scene.codes(env.view_number)
        for channel, count in counts.items():
            if number < count:
                codes[channel] = FULL_SCALE
        return env.next_view(codes)

    # Every sample of one channel is rejected, more than the 6-bit count holds
    await bench.configure(reject_limit=63)
    await bench.arm(vm.CAP_MODE_DARK_MEAN, frames=100)
    await bench.run_frames(spiked_view)
    await bench.finish()
    kept = bench.result_kept()
    rejects = bench.capture.rejects
    check(env, (rejects[below], rejects[at], rejects[every]) == (62, 63, 63), f"reject counts {rejects[below]}, {rejects[at]}, {rejects[every]}")
    check(env, not kept[below] and kept[at] and kept[every], "REJECT_LIMIT 63: wrong channels kept their prior")
    check(env, bench.readback.events["REJECT_LIMIT"] == 2, f"REJECT_LIMIT events {bench.readback.events}")

    await bench.configure(reject_limit=0)
    await bench.arm(vm.CAP_MODE_DARK_MEAN, frames=64)
    await bench.run_frames(lambda: scene.view()[0])
    await bench.finish()
    check(env, bench.result_kept().all(), "REJECT_LIMIT 0 did not keep every prior")
    await env.swap(table_bit(vm.TBL_DARK0))
    env.send(scene.view()[0])
    await env.finish()


# Dark recapture under slice offsets


@cocotb.test()
async def slice_recapture(dut):
    """Minimum then mean capture under nonzero slice offsets, with offsets clamped at both ends.

    The corrected dark output is then centred on zero, and a flat capture through the slice
    gains brings the corrected flat output to FLAT_TARGET.
    """
    env, bench = await started(dut)
    rng = env.rng
    scene = DarkScene(env, noise=1.0)
    entries = vm.NUM_SLICES * env.num_conv
    slice_offset = rng.integers(-400, 400, entries)
    slice_offset[: vm.NUM_SLICES] = rng.integers(-400, -100, vm.NUM_SLICES)
    slice_offset[vm.NUM_SLICES : 2 * vm.NUM_SLICES] = rng.integers(100, 400, vm.NUM_SLICES)
    scene.slice_offset = slice_offset.astype(np.int64) & 0xFFFF
    slice_gain = rng.integers(int(0.9 * (1 << 23)), int(1.1 * (1 << 23)), entries)
    await env.load_set(0, slice_offset=scene.slice_offset, slice_gain=slice_gain)
    await env.commit(table_bit(vm.TBL_SLICE))
    await enable(env)

    # One channel reads near full scale under negative slice offsets, one near zero under positive ones
    high, low = 5, vm.CHAN_PER_CONV + 5
    clamped = [high, low]
    regular = np.setdiff1d(np.arange(env.num_chan), clamped)

    def dark_view() -> vm.Beats:
        codes = scene.codes(env.view_number)
        codes[high] = FULL_SCALE - 1 - (env.view_number & 1)
        codes[low] = env.view_number & 1
        return scene.view(spikes="full", share=0.005, codes=codes)[0]

    for mode in (vm.CAP_MODE_DARK_MIN, vm.CAP_MODE_DARK_MEAN):
        await bench.arm(mode, frames=64)
        await bench.run_frames(dark_view)
        await bench.finish()
        offsets = bench.readback.words
        check(env, (offsets[high], offsets[low]) == ((1 << 24) - 1, 0), f"mode {mode}: clamped offsets {int(offsets[high]):#x} and {int(offsets[low]):#x}")
        await env.swap(table_bit(vm.TBL_DARK0))

    # Corrected dark views: mean of the output against the noise each view carried
    first = len(env.scoreboard.trailers_seen)
    ideal = []
    channels = np.arange(env.num_chan)
    for _ in range(16):
        number = env.view_number
        codes = scene.codes(number)
        entry = (channels // vm.CHAN_PER_CONV) * vm.NUM_SLICES + ((channels + number) & 7)
        level = scene.offset + vm.to_signed(scene.slice_offset[entry], 16) / 16.0
        ideal.append((codes - level) * slice_gain[entry] / float(1 << 23))
        env.send(env.next_view(codes))
    await env.wait_idle()
    data, user, last = env.sink.arrays(0)
    ends = np.flatnonzero(last & ~user)[first:]
    starts = np.flatnonzero(user)[first:]
    values = np.array([vm.to_signed(data[start + 1 : end] & vm.SMP_VALUE_MASK, 24) for start, end in zip(starts, ends)], dtype=np.float64)
    residual = (values.mean(axis=0) - np.mean(ideal, axis=0))[regular]
    overall = float(values[:, regular].mean())
    env.log.info(
        f"capture: corrected dark output after the recapture: mean {overall:.4f} LSB over {values[:, regular].size} samples, "
        f"worst channel residual {np.abs(residual).max():.4f} LSB"
    )
    check(env, abs(overall) < 1.0, f"corrected dark output mean {overall:.3f} LSB, limit 1")
    check(env, np.abs(residual).max() < 1.0, f"a channel's corrected dark output is {np.abs(residual).max():.3f} LSB off, limit 1")

    # Flat capture through the slice gains; the corrected flat output then sits at FLAT_TARGET
    target = env.model.regs[vm.REG_FLAT_TARGET]
    levels = rng.uniform(200_000, 700_000, env.num_chan)
    dark_now = env.model.dark_offset[0, env.model.active[vm.TBL_DARK0]] / 16.0

    def flat_view() -> vm.Beats:
        entry = (channels // vm.CHAN_PER_CONV) * vm.NUM_SLICES + ((channels + env.view_number) & 7)
        spread = levels * rng.normal(1.0, 0.005, env.num_chan) * (1 << 23) / slice_gain[entry]
        codes = np.rint(dark_now + vm.to_signed(scene.slice_offset[entry], 16) / 16.0 + spread)
        return env.next_view(np.clip(codes, 0, FULL_SCALE - 1).astype(np.int64))

    await bench.arm(vm.CAP_MODE_FLAT, 0, 64)
    await bench.run_frames(flat_view)
    await bench.finish()
    await env.swap(table_bit(vm.TBL_FLAT0))
    first = len(env.scoreboard.trailers_seen)
    for _ in range(4):
        env.send(flat_view())
    await env.wait_idle()
    data, user, last = env.sink.arrays(0)
    ends = np.flatnonzero(last & ~user)[first:]
    starts = np.flatnonzero(user)[first:]
    values = np.array([vm.to_signed(data[start + 1 : end] & vm.SMP_VALUE_MASK, 24) for start, end in zip(starts, ends)], dtype=np.float64)
    means = values.mean(axis=0)[regular]
    ratio = float(means.mean() / target)
    worst = float(np.abs(means / target - 1.0).max())
    env.log.info(f"capture: corrected flat output after the flat capture: mean {ratio:.5f} of FLAT_TARGET, worst channel {worst:.4f} off")
    check(env, abs(ratio - 1.0) < 0.002 and worst < 0.01, f"corrected flat output {ratio:.5f} of FLAT_TARGET, worst channel {worst:.4f} off")
    await env.finish()


# DE captures of each set with the other set interleaved


@cocotb.test()
async def de_sets(dut):
    """Dark mean capture of set 1 with N = 100, then flat capture of set 0 with N = 64, kV views interleaved."""
    env, bench = await started(dut)
    if env.num_sets != 2:
        raise AssertionError("this case needs the DE build")
    rng = env.rng
    scenes = [DarkScene(env, noise=2.0, set_index=each) for each in range(2)]
    for each in range(2):
        await env.load_set(each, offset=np.rint(16 * scenes[each].offset).astype(np.int64) + rng.integers(-50, 50, env.num_chan))
    await env.commit(table_bit(vm.TBL_DARK0) | table_bit(vm.TBL_DARK1))
    await bench.configure(leak_count=2)
    await enable(env)

    # Set 1 dark; the set 0 views between its frames include a CRC failure and leakage
    await bench.arm(vm.CAP_MODE_DARK_MEAN, 1, 100)
    turn = iter(range(1 << 30))

    def dark_pair():
        number = next(turn)
        beats = scenes[0].view(kv=0, leak=200 if number == 3 else 0)[0]
        env.send(bad_crc(beats) if number == 5 else beats)
        return scenes[1].view(kv=1, spikes="full")[0]

    await bench.run_frames(dark_pair)
    await bench.finish()
    check(env, (bench.capture.accepted, bench.capture.discarded) == (100, 0), "set 1 capture counted views of set 0")
    await env.swap(table_bit(vm.TBL_DARK1))

    # Set 0 flat over the set 0 prior
    levels = rng.uniform(200_000, 700_000, env.num_chan)
    prior0 = env.model.dark_offset[0, env.model.active[vm.TBL_DARK0]]
    await bench.arm(vm.CAP_MODE_FLAT, 0, 64)

    def flat_pair():
        env.send(scenes[1].view(kv=1)[0])
        codes = prior0 // 16 + np.rint(levels * rng.normal(1.0, 0.01, env.num_chan)).astype(np.int64)
        return env.next_view(np.clip(codes, 0, FULL_SCALE - 1), kv=0)

    await bench.run_frames(flat_pair)
    await bench.finish()
    await env.swap(table_bit(vm.TBL_FLAT0))
    env.send(scenes[0].view(kv=0)[0])
    env.send(scenes[1].view(kv=1)[0])
    await env.finish()


@cocotb.test()
async def long_capture(dut):
    """Minimum capture of 1,024 frames of set 1 (DE) with a view of set 0 after every eighth frame."""
    env, bench = await started(dut)
    set_index = env.num_sets - 1
    scene = DarkScene(env, noise=2.0, set_index=set_index)
    await enable(env)
    await bench.arm(vm.CAP_MODE_DARK_MIN, set_index, 1024)
    turn = iter(range(1 << 30))

    def next_frame():
        number = next(turn)
        if env.num_sets == 2 and number % 8 == 7:
            env.send(other_set_view(env, set_index))
        beats = scene.view(spikes="full")[0]
        return bad_crc(beats) if number == 500 else beats

    await bench.run_frames(next_frame, limit=1100, batch=128)
    await bench.finish()
    check(env, (bench.capture.accepted, bench.capture.discarded) == (1024, 1), "1,024 accepted and 1 discarded expected")
    await env.swap(table_bit(vm.dark_table(set_index)))
    env.send(scene.view()[0])
    await env.finish()


# Back-to-back views


@cocotb.test()
async def back_to_back(dut):
    """Frames with no gap beyond header and trailer: dark mean then flat, every channel checked."""
    env, bench = await started(dut)
    env.link = LinkModel("full")
    env.source.link = env.link
    env.sink.set_low(0.0)
    await enable(env)
    for set_index in range(env.num_sets):
        kv = set_kv(env, set_index)
        scene = DarkScene(env, noise=3.0, set_index=set_index)
        prior = np.rint(16 * scene.offset).astype(np.int64) + env.rng.integers(-80, 80, env.num_chan)
        await env.load_set(set_index, offset=prior)
        await env.commit(table_bit(vm.dark_table(set_index)))

        # Dark mean capture with spikes away from the shielded channels
        await bench.arm(vm.CAP_MODE_DARK_MEAN, set_index, 64)
        views = []
        for _ in range(66):
            codes = scene.codes(env.view_number)
            hit = (env.rng.random(env.num_chan) < 0.02) & ~bench.capture.shielded
            codes[hit] = FULL_SCALE
            views.append(env.next_view(codes, kv=kv))
        stalls = len(env.source.stall_cycles)
        env.send(vm.Beats.concat(views))
        await env.wait_idle()
        check(env, len(env.source.stall_cycles) == stalls, f"input stalled {len(env.source.stall_cycles) - stalls} times")
        await bench.finish()

        # Flat capture over the old prior
        levels = env.rng.uniform(150_000, 900_000, env.num_chan)
        views = []
        for _ in range(66):
            codes = prior // 16 + np.rint(levels * env.rng.normal(1.0, 0.01, env.num_chan)).astype(np.int64)
            views.append(env.next_view(np.clip(codes, 0, FULL_SCALE - 1), kv=kv))
        await bench.arm(vm.CAP_MODE_FLAT, set_index, 64)
        stalls = len(env.source.stall_cycles)
        env.send(vm.Beats.concat(views))
        await env.wait_idle()
        check(env, len(env.source.stall_cycles) == stalls, f"input stalled {len(env.source.stall_cycles) - stalls} times")
        await bench.finish()
        await env.swap(table_bit(vm.dark_table(set_index)) | table_bit(vm.flat_table(set_index)))
        env.send(env.next_view(scene.codes(env.view_number), kv=kv))
    await env.finish()


# pytest entry points


def _run(config, case, seed):
    run_test(config, MODULE, case, seed=seed)


def test_spike_full_scale():
    _run(SE_SMALL, "spike_full_scale", "capture_spike_full_se")


def test_spike_sub_saturation():
    _run(SE_SMALL, "spike_sub_saturation", "capture_spike_sub_se")


def test_spike_prior_off():
    _run(SE_SMALL, "spike_prior_off", "capture_spike_prior_se")


def test_reciprocal_range():
    _run(SE_SMALL, "reciprocal_range", "capture_reciprocal_se")


def test_flat_corners_se():
    _run(SE_SMALL, "flat_corners", "capture_flat_corners_se")


def test_flat_corners_de():
    _run(DE_SMALL, "flat_corners", "capture_flat_corners_de")


def test_dark_corners_se():
    _run(SE_SMALL, "dark_corners", "capture_dark_corners_se")


def test_dark_corners_de():
    _run(DE_SMALL, "dark_corners", "capture_dark_corners_de")


def test_abort_rearm():
    _run(SE_SMALL, "abort_rearm", "capture_abort_se")


def test_arm_refusals_se():
    _run(SE_SMALL, "arm_refusals", "capture_arm_refusals_se")


def test_arm_refusals_de():
    _run(DE_SMALL, "arm_refusals", "capture_arm_refusals_de")


def test_discard_limit():
    _run(SE_TINY, "discard_limit", "capture_discard_limit_se")


def test_reject_limits():
    _run(SE_TINY, "reject_limits", "capture_reject_limits_se")


def test_slice_recapture():
    _run(SE_SMALL, "slice_recapture", "capture_slice_recapture_se")


def test_de_sets():
    _run(DE_SMALL, "de_sets", "capture_de_sets")


def test_long_capture_de():
    _run(DE_TINY, "long_capture", "capture_long_de")


def test_back_to_back_se():
    _run(SE_SMALL, "back_to_back", "capture_back_to_back_se")


def test_back_to_back_de():
    _run(DE_SMALL, "back_to_back", "capture_back_to_back_de")
