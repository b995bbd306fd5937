"""Capture engine model."""

from __future__ import annotations

from dataclasses import dataclass, field
from fractions import Fraction

import numpy as np

from model import vhc_model as vm

OFFSET_MAX = (1 << 24) - 1
REJECT_COUNT_MAX = 63
SUM_MIN = -(1 << 31)
SUM_MAX = (1 << 31) - 1
FRAMES_MIN = 64
FRAMES_MAX = 1024
SHIELDED = (0, 1)


@dataclass
class CaptureConfig:
    """Registers sampled by an accepted arm."""

    mode: int
    set: int
    frames: int
    discard_limit: int
    distance: int
    leak_threshold: int
    leak_count: int
    reject_limit: int
    target: int
    flat_min: int
    gain_min: int
    gain_max: int

    @staticmethod
    def sample(regs: dict) -> CaptureConfig:
        config = regs[vm.REG_CAP_CFG]
        return CaptureConfig(
            mode=config & 3,
            set=config >> 4 & 1,
            frames=regs[vm.REG_CAP_FRAMES],
            discard_limit=max(1, regs[vm.REG_CAP_DISCARD_LIMIT]),
            distance=regs[vm.REG_DARK_DISTANCE],
            leak_threshold=regs[vm.REG_LEAK_THRESHOLD],
            leak_count=regs[vm.REG_LEAK_COUNT],
            reject_limit=regs[vm.REG_REJECT_LIMIT],
            target=regs[vm.REG_FLAT_TARGET],
            flat_min=regs[vm.REG_FLAT_MIN],
            gain_min=regs[vm.REG_GAIN_MIN],
            gain_max=regs[vm.REG_GAIN_MAX],
        )

    @property
    def table(self) -> int:
        if self.mode == vm.CAP_MODE_FLAT:
            return vm.flat_table(self.set)
        return vm.dark_table(self.set)

    @property
    def region(self) -> int:
        return vm.REGION_FLAT if self.mode == vm.CAP_MODE_FLAT else vm.REGION_DARK


@dataclass
class FrameRecord:
    """What the capture made of one used view."""

    index: int
    accepted: bool
    leakage: bool
    outliers: int


@dataclass
class PassResult:
    """Expected content of the captured table.

    Dark passes are exact (``offset``). A flat gain is known only to lie in
    ``[g0_low, g0_high]``, so the readback picks the design's choice within that range.
    """

    mode: int
    offset: np.ndarray | None = None
    prior: np.ndarray | None = None
    kept_prior: np.ndarray | None = None
    low: np.ndarray | None = None
    sticky: np.ndarray | None = None
    quotient: list = field(default_factory=list)
    g0_low: np.ndarray | None = None
    g0_high: np.ndarray | None = None


@dataclass
class ReadbackCheck:
    """Outcome of comparing a captured table with the pass result."""

    errors: list
    words: np.ndarray
    gain: np.ndarray | None = None
    bad: np.ndarray | None = None
    events: dict = field(default_factory=dict)
    worst_relative: float = 0.0
    worst_relative_high: float = 0.0
    worst_excess: float = 0.0
    worst_reciprocal: float = 0.0
    ambiguous: int = 0
    checked_gains: int = 0


def flat_tolerance(target: int, frames: int, total: int) -> tuple[Fraction, Fraction]:
    """Real quotient T*N*2^22/S and the allowed distance of G0 from it."""
    quotient = Fraction(target * frames << 22, total)
    return quotient, Fraction(target * frames, total) + Fraction(1, 2)


def ceil_fraction(value: Fraction) -> int:
    return -((-value.numerator) // value.denominator)


def floor_fraction(value: Fraction) -> int:
    return value.numerator // value.denominator


class CaptureModel:
    """Dark and flat capture of one block: arm rules, frame accept or discard, the pass.

    ``observe`` takes every view that left the block, in order, with the tables it used.
    ``count`` receives the capture events as (name, amount).
    """

    def __init__(self, num_sets: int, num_conv: int, count=None):
        self.num_sets = num_sets
        self.num_conv = num_conv
        self.num_chan = vm.CHAN_PER_CONV * num_conv
        self.count = count or (lambda name, amount=1: None)
        self.channels = np.arange(self.num_chan)
        local = self.channels % vm.CHAN_PER_CONV
        self.shielded = np.isin(local, SHIELDED)
        self.state = vm.CAP_IDLE
        self.result = vm.RESULT_NONE
        self.accepted = 0
        self.discarded = 0
        self.config = None
        self.first_view = None
        self.frames = []
        self.result_table = None
        self.shadow_bank = None
        self._clear_sums()

    def _clear_sums(self) -> None:
        count = self.num_chan
        self.total = np.zeros(count, np.int64)
        self.rejects = np.zeros(count, np.int64)
        self.minimum = np.full(count, np.iinfo(np.int64).max, np.int64)
        self.sticky = np.zeros(count, bool)
        self.prior = None

    def reset(self) -> None:
        self.__init__(self.num_sets, self.num_conv, self.count)

    # Register side

    @property
    def armed(self) -> bool:
        return self.state in (vm.CAP_ARMED, vm.CAP_PASS)

    def arm_refusal(self, regs: dict, dark_valid, pending) -> int | None:
        """Reason an arm is refused, tested in the specification's order, or None."""
        config = regs[vm.REG_CAP_CFG]
        mode = config & 3
        set_index = config >> 4 & 1
        frames = regs[vm.REG_CAP_FRAMES]
        if self.armed:
            return vm.RESULT_BUSY
        if mode == 3 or set_index >= self.num_sets or not FRAMES_MIN <= frames <= FRAMES_MAX:
            return vm.RESULT_BAD_CONFIG
        captured = vm.flat_table(set_index) if mode == vm.CAP_MODE_FLAT else vm.dark_table(set_index)
        if pending[captured] or pending[vm.dark_table(set_index)]:
            return vm.RESULT_BUSY
        if mode != vm.CAP_MODE_DARK_MIN and not dark_valid[set_index]:
            return vm.RESULT_NO_PRIOR
        return None

    def arm(
        self,
        regs: dict,
        dark_valid,
        pending,
        first_view: int,
        shadow_bank: int,
        prior=None,
        count_refusal: bool = True,
    ) -> int:
        """Arm from the registers; views with input index first_view on are used.

        ``prior`` is the active dark table of the set, which a mean dark capture needs.
        """
        reason = self.arm_refusal(regs, dark_valid, pending)
        if reason is not None:
            self.result = reason
            if count_refusal:
                self.count("ARM_REFUSED", 1)
            return reason
        self.config = CaptureConfig.sample(regs)
        self.state = vm.CAP_ARMED
        self.result = vm.RESULT_NONE
        self.accepted = 0
        self.discarded = 0
        self.first_view = first_view
        self.shadow_bank = shadow_bank
        self.frames = []
        self.result_table = None
        self._clear_sums()
        if prior is not None:
            self.prior = np.asarray(prior, dtype=np.int64).copy()
        return vm.RESULT_NONE

    def abort(self) -> None:
        if self.state == vm.CAP_ARMED:
            self.state = vm.CAP_IDLE
            self.result = vm.RESULT_ABORTED

    def owned_bits(self) -> int:
        if not self.armed:
            return 0
        return 1 << self.config.table

    def locked_bits(self) -> int:
        if not self.armed:
            return 0
        return 1 << vm.dark_table(self.config.set)

    def status_word(self) -> int:
        return self.state | self.result << 4 | self.accepted << 16

    # Stream side

    def observe(self, view: vm.InputView, tables: vm.ViewTables) -> FrameRecord | None:
        """Take one output view with the tables it used."""
        if self.state != vm.CAP_ARMED or view.index < self.first_view or view.dropped:
            return None
        if view.set != self.config.set:
            return None
        if self.config.mode == vm.CAP_MODE_FLAT:
            record = self._flat_frame(view, tables)
        else:
            record = self._dark_frame(view, tables)
        self.frames.append(record)
        return record

    def _arrays(self, view: vm.InputView, tables: vm.ViewTables):
        count = view.samples
        channels = self.channels[:count]
        code = view.codes
        entry = (channels // vm.CHAN_PER_CONV) * vm.NUM_SLICES + ((channels + view.view) & 7)
        if tables.slice_offset is not None:
            slice_offset = vm.to_signed(tables.slice_offset[entry], 16)
            slice_gain = tables.slice_gain[entry].astype(np.int64)
        else:
            slice_offset = np.zeros(count, np.int64)
            slice_gain = np.full(count, vm.IDENTITY_SLICE_GAIN, np.int64)
        offset = tables.offset[:count].astype(np.int64) if tables.offset is not None else np.zeros(count, np.int64)
        flagged = view.sat_in | view.stuck | view.tag_err
        return count, code, offset, slice_offset, slice_gain, flagged

    def _usable(self, view: vm.InputView) -> bool:
        return view.closed and not view.status & vm.TRL_UNUSABLE

    def _dark_frame(self, view, tables) -> FrameRecord:
        config = self.config
        count, code, offset, slice_offset, _, flagged = self._arrays(view, tables)
        if config.mode == vm.CAP_MODE_DARK_MIN:
            value = 16 * code - slice_offset
            outliers = int(flagged.sum())
            self.count("DARK_OUTLIER", outliers)
            accept = self._usable(view)
            if accept:
                candidate = np.where(flagged, np.iinfo(np.int64).max, value)
                self.minimum[:count] = np.minimum(self.minimum[:count], candidate)
            return self._close_frame(view, accept, False, outliers)

        if tables.offset is None:
            raise vm.ModelError(f"view {view.index}: mean dark capture on a view without a valid dark table")
        if self.prior is None:
            raise vm.ModelError("mean dark capture armed without its prior")
        error = 16 * code - slice_offset - offset
        left_out = flagged | (np.abs(error) > config.distance)
        outliers = int(left_out.sum())
        self.count("DARK_OUTLIER", outliers)
        hot = self.shielded[:count] & (error > config.leak_threshold)
        leakage = int(hot.sum()) > config.leak_count
        if leakage:
            self.count("LEAK_FRAME", 1)
        accept = self._usable(view) and not leakage
        if accept:
            self.total[:count] += np.where(left_out, 0, error)
            self.rejects[:count] = np.minimum(self.rejects[:count] + left_out, REJECT_COUNT_MAX)
        return self._close_frame(view, accept, leakage, outliers)

    def _flat_frame(self, view, tables) -> FrameRecord:
        count, code, offset, slice_offset, slice_gain, flagged = self._arrays(view, tables)
        diff = 16 * code - offset - slice_offset
        scaled = (diff * slice_gain + (1 << 20)) >> 21
        value = (scaled + 32) >> 6
        accept = self._usable(view)
        if accept:
            self.total[:count] = np.clip(self.total[:count] + value, SUM_MIN, SUM_MAX)
            self.sticky[:count] |= flagged
        return self._close_frame(view, accept, False, 0)

    def _close_frame(self, view, accept: bool, leakage: bool, outliers: int) -> FrameRecord:
        record = FrameRecord(index=view.index, accepted=accept, leakage=leakage, outliers=outliers)
        if accept:
            self.accepted += 1
            if self.accepted == self.config.frames:
                self.state = vm.CAP_PASS
                self.result_table = self._pass()
        else:
            self.discarded += 1
            self.count("FRAME_DISCARD", 1)
            if self.discarded >= self.config.discard_limit:
                self.state = vm.CAP_FAILED
                self.result = vm.RESULT_DISCARD_LIMIT
                self.count("CAP_ERROR", 1)
        return record

    # Pass

    def _pass(self) -> PassResult:
        config = self.config
        if config.mode == vm.CAP_MODE_DARK_MIN:
            offset = np.where(
                self.minimum == np.iinfo(np.int64).max,
                OFFSET_MAX,
                np.clip(self.minimum, 0, OFFSET_MAX),
            )
            return PassResult(mode=config.mode, offset=offset)
        if config.mode == vm.CAP_MODE_DARK_MEAN:
            kept = self.rejects >= config.reject_limit
            remaining = np.maximum(config.frames - self.rejects, 1)
            step = (2 * self.total + remaining) // (2 * remaining)
            computed = np.clip(self.prior + step, 0, OFFSET_MAX)
            offset = np.where(kept, self.prior, computed)
            return PassResult(mode=config.mode, offset=offset, prior=self.prior, kept_prior=kept)

        # Flat pass: G0 range from the reciprocal tolerance
        low = self.total <= config.frames * config.flat_min
        g0_low = np.zeros(self.num_chan, np.int64)
        g0_high = np.zeros(self.num_chan, np.int64)
        quotients = [None] * self.num_chan
        for channel in np.flatnonzero(~low):
            quotient, tolerance = flat_tolerance(config.target, config.frames, int(self.total[channel]))
            quotients[channel] = quotient
            g0_low[channel] = max(0, ceil_fraction(quotient - tolerance))
            g0_high[channel] = floor_fraction(quotient + tolerance)
        # A sum that saturated at the top has lost signal and counts as sticky
        return PassResult(
            mode=config.mode,
            low=low,
            sticky=self.sticky | (self.total == SUM_MAX),
            quotient=quotients,
            g0_low=g0_low,
            g0_high=g0_high,
        )

    def check_readback(self, words) -> ReadbackCheck:
        """Compare the captured table as read over AXI with the pass result."""
        words = np.asarray([int(word) for word in words], dtype=np.int64)
        result = self.result_table
        config = self.config
        errors = []
        if result is None:
            return ReadbackCheck(errors=["no pass result to compare with"], words=words)
        if config.mode != vm.CAP_MODE_FLAT:
            got = words & vm.OFFSET_MASK
            wrong = np.flatnonzero((got != result.offset) | (words != got))
            for channel in wrong[:8]:
                errors.append(
                    f"channel {channel}: offset {int(words[channel]):#x}, expected {int(result.offset[channel]):#x}"
                )
            if wrong.size:
                errors.append(f"{wrong.size} of {words.size} offsets differ")
            events = {}
            if config.mode == vm.CAP_MODE_DARK_MEAN:
                events["REJECT_LIMIT"] = int(result.kept_prior.sum())
            return ReadbackCheck(errors=errors, words=got, events=events)

        gain = words & vm.GAIN_MASK
        bad = (words >> vm.FLAT_BAD_BIT & 1).astype(bool)
        stray = words & ~(vm.GAIN_MASK | 1 << vm.FLAT_BAD_BIT)
        low_count = sticky_count = clamp_count = 0
        ambiguous = 0
        checked = 0
        worst_relative = 0.0
        worst_relative_high = 0.0
        worst_excess = 0.0
        worst_reciprocal = 0.0
        gain_min, gain_max = config.gain_min, config.gain_max
        for channel in range(self.num_chan):
            g, b = int(gain[channel]), bool(bad[channel])
            problem = None
            if stray[channel]:
                problem = f"bits {int(stray[channel]):#x} outside the entry's fields"
            elif result.low[channel]:
                low_count += 1
                if (g, b) != (gain_max, True):
                    problem = f"low sum {int(self.total[channel])}: G {g:#x} B {int(b)}, expected {gain_max:#x} and bad"
            else:
                low, high = int(result.g0_low[channel]), int(result.g0_high[channel])
                if low < gain_min <= high or low <= gain_max < high:
                    ambiguous += 1
                if result.sticky[channel]:
                    sticky_count += 1
                    if not b or not min(max(low, gain_min), gain_max) <= g <= min(max(high, gain_min), gain_max):
                        problem = f"sticky: G {g:#x} B {int(b)}, expected bad with G0 in [{low:#x}, {high:#x}] clamped"
                elif b:
                    clamp_count += 1
                    above = g == gain_max and high > gain_max
                    below = g == gain_min and low < gain_min
                    if not (above or below):
                        problem = f"bad with G {g:#x}, but G0 in [{low:#x}, {high:#x}] cannot lie outside [{gain_min:#x}, {gain_max:#x}] there"
                elif not (low <= g <= high and gain_min <= g <= gain_max):
                    problem = f"G {g:#x} not bad, expected G0 in [{low:#x}, {high:#x}] inside [{gain_min:#x}, {gain_max:#x}]"
                else:
                    quotient = result.quotient[channel]
                    distance = abs(Fraction(g) - quotient)
                    checked += 1
                    worst_relative = max(worst_relative, float(distance / quotient))
                    # Gains of 2 and more keep the final rounding below 2^-24 relative
                    if g >= 1 << 23:
                        worst_relative_high = max(worst_relative_high, float(distance / quotient))
                    _, tolerance = flat_tolerance(config.target, config.frames, int(self.total[channel]))
                    worst_excess = max(worst_excess, float(distance / tolerance))
                    # The final rounding takes up to 1/2 LSB, the rest is the reciprocal's
                    worst_reciprocal = max(worst_reciprocal, float(max(distance - Fraction(1, 2), 0) / quotient))
            if problem:
                errors.append(f"channel {channel} (sum {int(self.total[channel])}): {problem}")
        if len(errors) > 8:
            errors = errors[:8] + [f"{len(errors)} flat entries wrong"]
        events = {"FLAT_LOW": low_count, "FLAT_STICKY": sticky_count, "FLAT_CLAMP": clamp_count}
        return ReadbackCheck(
            errors=errors,
            words=words,
            gain=gain,
            bad=bad,
            events=events,
            worst_relative=worst_relative,
            worst_relative_high=worst_relative_high,
            worst_excess=worst_excess,
            worst_reciprocal=worst_reciprocal,
            ambiguous=ambiguous,
            checked_gains=checked,
        )

    def finish_pass(self, check: ReadbackCheck) -> None:
        """The design's pass ended: count its events and become done."""
        for name, amount in check.events.items():
            self.count(name, amount)
        self.count("CAP_DONE", 1)
        self.state = vm.CAP_DONE
        self.result = vm.RESULT_OK

    # Reference values for targets

    def accepted_indices(self) -> list[int]:
        return [record.index for record in self.frames if record.accepted]

