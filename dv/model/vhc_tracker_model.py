"""Background tracker model."""

from __future__ import annotations

from dataclasses import dataclass, field

import numpy as np

from model import vhc_model as vm

SHIELDED_A = 0
SHIELDED_B = 1
INJECTION = 63
SLICE_OFFSET_MIN = -(1 << 15)
SLICE_OFFSET_MAX = (1 << 15) - 1
RECIP_SHIFT = 24
WALK_MARGIN = 64

# Decisions at the trailer of a considered view
FROZEN = "frozen"
SKIPPED = "skipped"
USED = "used"


@dataclass
class TrackerView:
    """Tracker inputs of one view that are not in its samples, taken when the view closed.

    The registers are those at the view's trailer and the mask is the one the walk reads,
    so the testbench changes neither while views are in flight.
    """

    considered: bool
    generation: int
    dark_armed: bool
    shift: int
    interval: int
    ofs_limit: int
    inj_limit: int
    ofs_step: int
    gain_step: int
    gain_min: int
    gain_max: int
    inj_target: int
    inj_recip: int
    mask: np.ndarray


@dataclass
class Walk:
    """One walk: the view it used, the bank it wrote and what it did to every converter.

    A walk cut short keeps the shadow's content from before it as old_offset and old_gain.
    """

    index: int
    view: int
    set: int
    bank: int
    skipped: np.ndarray
    e_a: np.ndarray
    e_b: np.ndarray
    d: np.ndarray
    offset_before: np.ndarray
    gain_before: np.ndarray
    offset_after: np.ndarray
    gain_after: np.ndarray
    record: vm.SwapRecord = field(repr=False, default=None)
    old_offset: np.ndarray | None = field(repr=False, default=None)
    old_gain: np.ndarray | None = field(repr=False, default=None)
    old_written: np.ndarray | None = field(repr=False, default=None)


class TrackerModel:
    """Staging, view decisions and walks of the slice tracker of one block model.

    ``observe`` takes every view that left the block, in order, with the tables it used
    and its correction. A walk writes the slice shadow of the block model and queues a
    swap record, so that the scoreboard accepts the new bank from the view after the used
    one and requires it from the view after that.
    """

    def __init__(self, model: vm.VhcModel):
        self.model = model
        self.num_conv = model.num_conv
        self.converters = np.arange(self.num_conv)
        self.reset()

    def reset(self) -> None:
        self.generation = 0
        self.seen_generation = 0
        self.skip_left = 0
        self.walks = []
        self.decisions = []
        self.own_records = set()
        self.cut_views = set()
        self.cut_walks = []

    # Register side

    def stopped(self) -> None:
        """TRACK_ENABLE was written as 0: the interval count starts again."""
        self.generation += 1

    def cut(self, index: int) -> None:
        """TRACK_ENABLE was cleared during the walk of the used view with this input index."""
        self.cut_views.add(index)

    def snapshot(self, view: vm.InputView) -> TrackerView:
        model = self.model
        regs = model.regs
        config = regs[vm.REG_TRK_CFG]
        mask_bits = np.array(
            [model.mask_words[conv // 64] >> (conv % 64) & 1 for conv in range(self.num_conv)], dtype=bool
        )
        return TrackerView(
            considered=view.track_open and model.track_enable,
            generation=self.generation,
            dark_armed=model._capture_armed() and model.capture.mode != vm.CAP_MODE_FLAT,
            shift=config & 0xF,
            interval=config >> 8 & 0xFF,
            ofs_limit=regs[vm.REG_TRK_OFS_LIMIT],
            inj_limit=regs[vm.REG_TRK_INJ_LIMIT],
            ofs_step=regs[vm.REG_TRK_OFS_STEP],
            gain_step=regs[vm.REG_TRK_GAIN_STEP],
            gain_min=regs[vm.REG_TRK_GAIN_MIN],
            gain_max=regs[vm.REG_TRK_GAIN_MAX],
            inj_target=regs[vm.REG_TRK_INJ_TARGET],
            inj_recip=regs[vm.REG_TRK_INJ_RECIP],
            mask=mask_bits,
        )

    # Stream side

    def observe(self, view: vm.InputView, tables: vm.ViewTables, result: vm.CorrectResult) -> str | None:
        """Decide on one output view and walk when it is used; returns the decision."""
        info = view.tracking
        if info is None or not info.considered:
            self.skip_left = 0
            return None
        if info.generation != self.seen_generation:
            self.seen_generation = info.generation
            self.skip_left = 0

        if view.status & vm.TRL_UNUSABLE or info.dark_armed:
            decision = FROZEN
        else:
            self._no_software_swap(view)
            if self.skip_left:
                self.skip_left -= 1
                decision = SKIPPED
            else:
                self.skip_left = info.interval - 1
                decision = USED
        self.decisions.append((view.index, decision))
        if decision == FROZEN:
            self.model.count("TRK_FROZEN")
        elif decision == USED and view.index in self.cut_views:
            self._cut_walk(view, tables, result, info)
        elif decision == USED:
            self._walk(view, tables, result, info)
        return decision

    def _no_software_swap(self, view: vm.InputView) -> None:
        # A slice swap requested before tracking was enabled and not yet seen taken could
        # still be pending at this trailer, which would freeze the view
        for record in self.model.swap_records[vm.TBL_SLICE]:
            if id(record) not in self.own_records:
                raise vm.ModelGap(f"view {view.index}: a requested slice swap may be pending at the tracker's decision")

    def active_entries(self):
        """Slice entries of every set as the walk reads them, identity where a set is not valid."""
        model = self.model
        active = model.active[vm.TBL_SLICE]
        entries = model.num_slice_entries
        offset = np.zeros((model.num_sets, entries), np.int64)
        gain = np.full((model.num_sets, entries), vm.IDENTITY_SLICE_GAIN, np.int64)
        for set_index in range(model.num_sets):
            if not model.slice_complete[set_index][active]:
                continue
            if not model.slice_written[set_index, active].all():
                raise vm.ModelGap(f"slice table of set {set_index} valid with entries never written")
            offset[set_index] = vm.to_signed(model.slice_offset[set_index, active], 16)
            gain[set_index] = model.slice_gain[set_index, active]
        return offset, gain

    def readings(self, view: vm.InputView, tables: vm.ViewTables, result: vm.CorrectResult):
        """Staged r_A, r_B, q and the flag of every converter."""
        base = vm.CHAN_PER_CONV * self.converters
        channel_a, channel_b, channel_q = base + SHIELDED_A, base + SHIELDED_B, base + INJECTION
        code = view.codes
        if tables.offset is not None:
            offset = tables.offset.astype(np.int64)
        else:
            offset = np.zeros(view.samples, np.int64)
        r_a = 16 * code[channel_a] - offset[channel_a]
        r_b = 16 * code[channel_b] - offset[channel_b]
        q = result.corrected[channel_q].astype(np.int64)
        flags = view.sat_in | view.stuck | view.tag_err
        flagged = flags[channel_a] | flags[channel_b] | flags[channel_q]
        return r_a, r_b, q, flagged

    def _update(self, view, tables, result, info: TrackerView) -> Walk:
        """Words a walk of this used view writes, from the entries active when it runs."""
        model = self.model

        # The previous walk's swap was taken before this trailer, or the view would be frozen
        if model.pending[vm.TBL_SLICE]:
            model.take_swaps(1 << vm.TBL_SLICE, must_from=view.index + 1)
        shadow = 1 - model.active[vm.TBL_SLICE]
        offset_before, gain_before = self.active_entries()

        # Errors and skip decision
        r_a, r_b, q, flagged = self.readings(view, tables, result)
        number, t, k = view.view, view.set, info.shift
        entry = vm.NUM_SLICES * self.converters
        entry_a = entry + number % 8
        entry_b = entry + (number + 1) % 8
        entry_q = entry + (number + 7) % 8
        e_a = r_a - offset_before[t, entry_a]
        e_b = r_b - offset_before[t, entry_b]
        d = info.inj_target - q
        skip = (
            flagged
            | ~info.mask
            | (np.abs(e_a) > info.ofs_limit)
            | (np.abs(e_b) > info.ofs_limit)
            | (np.abs(d) > info.inj_limit)
        )
        update = ~skip

        # Offset steps for the view's own set
        offset_after = offset_before.copy()
        for errors, entries in ((e_a, entry_a), (e_b, entry_b)):
            step = np.clip(errors >> k, -info.ofs_step, info.ofs_step)
            new = np.clip(offset_before[t, entries] + step, SLICE_OFFSET_MIN, SLICE_OFFSET_MAX)
            offset_after[t, entries[update]] = new[update]

        # Gain step for every set; with GAIN_MIN above GAIN_MAX the result is GAIN_MAX
        gain_after = gain_before.copy()
        product = d * info.inj_recip
        step = np.clip(product >> (RECIP_SHIFT + k), -info.gain_step, info.gain_step)
        for set_index in range(model.num_sets):
            new = np.minimum(np.maximum(gain_before[set_index, entry_q] + step, info.gain_min), info.gain_max)
            gain_after[set_index, entry_q[update]] = new[update]

        return Walk(
            index=view.index,
            view=number,
            set=t,
            bank=shadow,
            skipped=skip,
            e_a=e_a,
            e_b=e_b,
            d=d,
            offset_before=offset_before,
            gain_before=gain_before,
            offset_after=offset_after,
            gain_after=gain_after,
        )

    def _cut_walk(self, view, tables, result, info: TrackerView) -> None:
        """A walk stopped by clearing TRACK_ENABLE: no swap, and a shadow that is not complete.

        The words it wrote before it stopped are not known, so the shadow counts as never
        written. The walk the view would have made is kept with the shadow as it was before.
        """
        model = self.model
        walk = self._update(view, tables, result, info)
        shadow = walk.bank
        walk.old_offset = vm.to_signed(model.slice_offset[:, shadow], 16)
        walk.old_gain = model.slice_gain[:, shadow].copy()
        walk.old_written = model.slice_written[:, shadow].copy()
        model.slice_written[:, shadow] = False
        for set_index in range(model.num_sets):
            model.slice_complete[set_index][shadow] = False
        self.cut_walks.append(walk)

    def _walk(self, view, tables, result, info: TrackerView) -> None:
        model = self.model
        walk = self._update(view, tables, result, info)
        shadow = walk.bank
        offset_after, gain_after, skip = walk.offset_after, walk.gain_after, walk.skipped

        # Whole words into the shadow, which becomes complete for every set
        model.slice_offset[:, shadow] = offset_after & vm.SLICE_OFFSET_MASK
        model.slice_gain[:, shadow] = gain_after & vm.SLICE_GAIN_MASK
        model.slice_written[:, shadow] = True
        for set_index in range(model.num_sets):
            model.slice_half_written[set_index][shadow] = True
            model.slice_complete[set_index][shadow] = True
        model.count("TRK_SKIP_CONV", int(skip.sum()))

        # Swap request, taken at the next view boundary
        model.pending[vm.TBL_SLICE] = True
        record = vm.SwapRecord(
            table=vm.TBL_SLICE,
            bank=shadow,
            valid=(True,) * model.num_sets,
            image=model._image(vm.TBL_SLICE, shadow),
            may_from=view.index + 1,
            must_from=self._swap_deadline(view),
        )
        model.swap_records[vm.TBL_SLICE].append(record)
        self.own_records.add(id(record))
        model.count("TRK_SWAP")
        walk.record = record
        self.walks.append(walk)

    def _swap_deadline(self, view: vm.InputView) -> int | None:
        """First view that must use the walk's bank, or None while that is not known yet.

        The walk runs after the used view's trailer, so its swap is taken at the boundary
        that ends the first later view lasting longer than the walk. A view whose samples
        outnumber the converters by WALK_MARGIN does. When no later view has arrived and
        the input is idle, the swap was taken at once.
        """
        model = self.model
        later = [closed for closed in model.views if closed.index > view.index]
        if not later and not model.in_view:
            return view.index + 1
        for closed in later:
            if closed.samples >= self.num_conv + WALK_MARGIN:
                return closed.index + 1
        return None

    # Summaries

    def count_of(self, decision: str) -> int:
        return sum(1 for _, made in self.decisions if made == decision)
