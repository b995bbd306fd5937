"""Photon-counting engine testbench environment."""

from __future__ import annotations

import bisect
import json
import os
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, ReadOnly, RisingEdge, Timer

from model import vhc_pcd_model as pm
from model.vhc_pcd_float import float_view
from tb.runner import seed_value

CLOCK_NS = 2
RESET_CYCLES = 5
RESET_SYNC_CYCLES = 2
QUIET_CYCLES = 64
MAX_MESSAGES = 40
PATTERN_CHUNK = 65536
MASK64 = (1 << 64) - 1

# Link envelope: at most 0.8 W + 256 beats in any W cycles, kept in fifths of a beat
ENVELOPE_BURST = 256
ENVELOPE_RATE = 0.8
RUN_MAX = 1280
LINK_MODES = ("full", "random", "greedy", "worst", "steady")

# Steady link: the allowance may fall at most four fifths of a beat below full
STEADY_SLACK = 4

# Shared builds: most tests run at the small size, the throughput target at the default
SMALL_PARAMETERS = {"MAX_ROW_LEN": 16, "MAX_PIXELS": 256, "COUNT_W": 8}
FULL_PARAMETERS = {"MAX_ROW_LEN": 512, "MAX_PIXELS": 16384, "COUNT_W": 32}

# APB completion: the second access cycle, or within the eighth for the table group
APB_WAITS = 1
APB_TABLE_WAITS_MAX = 7
APB_TIMEOUT_CYCLES = 64


def build_parameters() -> dict:
    """MAX_ROW_LEN, MAX_PIXELS and COUNT_W of the build under test."""
    params = json.loads(os.environ.get("VHC_PARAMS", "{}"))
    return {
        "MAX_ROW_LEN": int(params.get("MAX_ROW_LEN", 512)),
        "MAX_PIXELS": int(params.get("MAX_PIXELS", 16384)),
        "COUNT_W": int(params.get("COUNT_W", 32)),
    }


def envelope_excess(cycles) -> float:
    """Largest (beats in a window) - 0.8 x (window length) over every window of a delivery.

    Every beat counts one, so a delivery without headers that close an open view keeps to
    the link envelope when this is at most 256. The envelope counts such a header as two.
    """
    times = np.asarray(cycles, dtype=np.float64)
    if times.size == 0:
        return 0.0
    index = np.arange(times.size, dtype=np.float64)
    level = index - ENVELOPE_RATE * times
    start = np.minimum.accumulate(level)
    return float((level - start).max() + 1.0 - ENVELOPE_RATE)


def view_beats(view: int, counts, trailer="good", status_word: int = 0, trailer_upper: int = 0, header_last=False):
    """Input beats (data uint64, user, last) of one view.

    trailer is "good" (the right CRC), "bad" (a wrong one), None (no trailer, so the next
    header closes the view) or an int (the whole trailer word). header_last sets tlast on
    the header too, which must not change its meaning.
    """
    header = pm.header_word(view, status_word)
    words = pm.pixel_words(counts)
    count = len(words) + (1 if trailer is None else 2)
    data = np.empty(count, dtype=np.uint64)
    data[0] = header
    data[1 : 1 + len(words)] = words
    user = np.zeros(count, dtype=bool)
    user[0] = True
    last = np.zeros(count, dtype=bool)
    last[0] = header_last
    if trailer is not None:
        if isinstance(trailer, str):
            word = pm.trailer_word(header, words, upper=trailer_upper, corrupt=trailer == "bad")
        else:
            word = int(trailer) & MASK64
        data[-1] = word
        last[-1] = True
    return data, user, last


# Link and ready patterns


class LinkModel:
    """Release cycles of input beats.

    Modes: ``full`` (a beat every cycle, beyond the envelope past 1,280 beats), ``random``
    (a beat with probability ``rate`` a cycle, held to the envelope), ``greedy`` (every beat
    as early as the envelope allows) and ``worst`` (full-rate runs of ``run`` beats, each
    started as soon as the envelope allows the whole run, the worst case of the
    specification's envelope) and ``steady`` (a beat in every cycle that leaves the allowance
    less than one beat short of full, so four beats in every five cycles and never a longer
    run). The envelope holds for the accepted beats as long as s_axis_tready stays high; a
    stalled beat moves the later ones back. Between two schedules, pause_until_full() holds
    the next beat back until the whole allowance of 256 beats has returned, so a test can
    start a full-rate stretch in the middle of a view, and switch() changes the mode while
    keeping the envelope's account. Every beat costs one beat of the allowance, so the
    schedule keeps to the envelope only while no header closes an open view.
    """

    def __init__(self, mode: str = "full", seed: str = "link", rate: float = 0.8, run: int = RUN_MAX):
        assert mode in LINK_MODES, mode
        assert run <= RUN_MAX
        self.mode = mode
        self.rng = np.random.default_rng(seed_value(seed))
        self.rate = rate
        self.run = run
        self.next_cycle = 0
        self.delivered = 0
        self.level = None
        self.run_left = 0

    def switch(self, mode: str) -> None:
        """Schedule the next beats in another mode, from the allowance left by the earlier ones."""
        assert mode in LINK_MODES, mode
        assert "full" not in (mode, self.mode), "the full mode keeps no envelope"
        self.mode = mode
        self.run_left = 0

    def pause_until_full(self) -> None:
        """Release no further beat before the first cycle at which the allowance is full again."""
        assert self.mode != "full", "the full mode keeps no envelope"
        if self.level is None:
            return

        # The allowance is full once 5 A - 4 s is back down to its lowest earlier value
        full = -(-(5 * self.delivered - self.level) // 4)
        self.next_cycle = max(self.next_cycle, full)

    def delay(self, cycles: int) -> None:
        """Move the schedule's history cycles later, as if every earlier beat had been sent that
        much later, so that the envelope still holds for beats sent that late."""
        self.next_cycle += cycles
        if self.level is not None:
            self.level -= 4 * cycles

    def schedule(self, count: int, start: int) -> np.ndarray:
        """Cycles from which each of the next count beats may be offered."""
        cycle = max(start, self.next_cycle)
        if self.mode == "full":
            times = np.arange(cycle, cycle + count, dtype=np.int64)
            self.next_cycle = cycle + count
            self.delivered += count
            return times
        times = np.empty(count, dtype=np.int64)
        delivered = self.delivered
        level = self.level
        run_left = self.run_left
        burst = 5 * ENVELOPE_BURST
        draws = self.rng.random(4 * count + 64).tolist()
        draw = 0
        sent = 0
        while sent < count:
            # Track the lowest 5 A(s) - 4 s over every s up to this cycle
            here = 5 * delivered - 4 * cycle
            if level is None or here < level:
                level = here
            if self.mode == "worst":
                if run_left == 0 and here + self.run <= burst + level:
                    run_left = self.run
                want = run_left > 0
            elif self.mode == "greedy":
                want = here + 1 <= burst + level
            elif self.mode == "steady":
                want = here + 1 <= STEADY_SLACK + level
            else:
                if draw >= len(draws):
                    draws = self.rng.random(4 * count + 64).tolist()
                    draw = 0
                want = draws[draw] < self.rate and here + 1 <= burst + level
                draw += 1
            if want:
                times[sent] = cycle
                sent += 1
                delivered += 1
                if run_left:
                    run_left -= 1
            cycle += 1
        self.level = level
        self.run_left = run_left
        self.delivered = delivered
        self.next_cycle = cycle
        return times


class ReadyPattern:
    """m_axis_tready per cycle.

    Modes: ``always``; ``random`` (low with the given probability); ``stall`` (windows of
    ready_min to ready_max cycles high, then stall_min to stall_max cycles low); ``script``
    (the given 0/1 values, then always high).
    """

    def __init__(
        self,
        mode: str = "always",
        seed: str = "ready",
        probability: float = 0.1,
        ready_min: int = 100,
        ready_max: int = 2000,
        stall_min: int = 2000,
        stall_max: int = 6000,
        script=None,
    ):
        assert mode in ("always", "random", "stall", "script"), mode
        self.mode = mode
        self.rng = np.random.default_rng(seed_value(seed))
        self.probability = probability
        self.ready_min = ready_min
        self.ready_max = ready_max
        self.stall_min = stall_min
        self.stall_max = stall_max
        self.stalling = False
        self.script = [] if script is None else [int(value) for value in script]

    def chunk(self) -> list[int]:
        if self.mode == "always":
            return [1] * PATTERN_CHUNK
        if self.mode == "random":
            return (self.rng.random(PATTERN_CHUNK) >= self.probability).astype(int).tolist()
        if self.mode == "script":
            values, self.script = self.script, []
            return values or [1] * PATTERN_CHUNK
        values = []
        while len(values) < PATTERN_CHUNK:
            if self.stalling:
                values += [0] * int(self.rng.integers(self.stall_min, self.stall_max + 1))
            else:
                values += [1] * int(self.rng.integers(self.ready_min, self.ready_max + 1))
            self.stalling = not self.stalling
        return values


# Stream ends


class PcdSource:
    """Drives s_axis_* from queued beat arrays at the cycles a link model releases them."""

    def __init__(self, dut, link: LinkModel, seed: str):
        self.tvalid = dut.s_axis_tvalid
        self.tready = dut.s_axis_tready
        self.tdata = dut.s_axis_tdata
        self.tuser = dut.s_axis_tuser
        self.tlast = dut.s_axis_tlast
        self.link = link
        self.junk = random.Random(seed_value(seed))
        self.monitor = False
        self.clear()
        self.tvalid.value = 0
        self.tdata.value = 0
        self.tuser.value = 0
        self.tlast.value = 0

    def clear(self) -> None:
        """Forget every queued beat and record."""
        self.data = []
        self.user = []
        self.last = []
        self.release = []
        self.position = 0
        self.valid = 0
        self.accept_cycles = []
        self.stalls = 0
        self.stall_cycles = []
        self.shift = 0
        self.ready_low = 0
        self.ready_low_cycles = []
        self.ready_low_run = 0
        self.ready_low_longest = 0
        self.ready_low_longest_start = None
        self.ready_low_runs = []
        self.ready_low_cycle = None
        self.closing_cycles = set()
        self.closing_ready = []
        self.view_open = False

    def abandon(self) -> int:
        """Drop every beat not yet accepted (at a reset); returns how many."""
        dropped = len(self.data) - self.position
        for queue in (self.data, self.user, self.last, self.release):
            del queue[self.position :]
        self.valid = 0
        self.tvalid.value = 0
        return dropped

    def send(self, data, user, last, now: int) -> None:
        """Queue beats; the link releases them from cycle now + 1 on."""
        count = len(data)
        if count == 0:
            return
        self.release.extend(self.link.schedule(count, now + 1).tolist())
        self.data.extend(np.asarray(data, dtype=np.uint64).tolist())
        self.user.extend(np.asarray(user, dtype=bool).astype(int).tolist())
        self.last.extend(np.asarray(last, dtype=bool).astype(int).tolist())

    def watch_ready(self) -> None:
        """Sample s_axis_tready in every cycle from now on, counting low cycles and the longest run.

        The cycle after a closing header's handshake, which the specification lets go low, is
        left out and does not end a run.
        """
        self.monitor = True
        self.ready_low = 0
        self.ready_low_cycles = []
        self.ready_low_run = 0
        self.ready_low_longest = 0
        self.ready_low_longest_start = None
        self.ready_low_runs = []

    def carry_stalls(self) -> None:
        """With every queued beat accepted, move the link's history later by the stall cycles so
        far and stop delaying later beats by them."""
        assert not self.pending, "beats are still queued"
        self.link.delay(self.shift)
        self.shift = 0

    def ready_runs(self) -> list[tuple[int, int]]:
        """(first cycle, length) of every run of s_axis_tready low since watch_ready(), an
        unfinished one included."""
        runs = list(self.ready_low_runs)
        if self.ready_low_run:
            runs.append((self.ready_low_cycle - self.ready_low_run + 1, self.ready_low_run))
        return runs

    @property
    def pending(self) -> int:
        return len(self.data) - self.position

    @property
    def accepted(self) -> int:
        return self.position

    def step(self, cycle: int) -> None:
        """Take the handshake of cycle - 1 and drive cycle."""
        closing = cycle - 1 in self.closing_cycles
        if self.valid or self.monitor or closing:
            ready = self.tready.value
            if closing and ready:
                # The cycle after a header that closes a view must have tready low
                self.closing_ready.append(cycle - 1)
            if self.valid:
                if ready:
                    position = self.position
                    self.accept_cycles.append(cycle - 1)
                    if self.user[position]:
                        # A header that closes a view holds tready low in the next cycle
                        if self.view_open:
                            self.closing_cycles.add(cycle)
                        self.view_open = True
                    elif self.last[position]:
                        self.view_open = False
                    self.position = position + 1
                else:
                    # Move every later beat back by the stall, as a link that waits would
                    self.stalls += 1
                    self.stall_cycles.append(cycle - 1)
                    self.shift += 1
            if self.monitor and not closing:
                if ready:
                    if self.ready_low_run:
                        self.ready_low_runs.append((self.ready_low_cycle - self.ready_low_run + 1, self.ready_low_run))
                    self.ready_low_run = 0
                else:
                    self.ready_low += 1
                    self.ready_low_cycle = cycle - 1
                    if len(self.ready_low_cycles) < 1000:
                        self.ready_low_cycles.append(cycle - 1)
                    self.ready_low_run += 1
                    if self.ready_low_run > self.ready_low_longest:
                        self.ready_low_longest = self.ready_low_run
                        self.ready_low_longest_start = cycle - self.ready_low_run

        # Offer the next beat, or leave junk on the bus while idle
        position = self.position
        if position < len(self.data) and self.release[position] + self.shift <= cycle:
            self.tdata.value = self.data[position]
            self.tuser.value = self.user[position]
            self.tlast.value = self.last[position]
            if not self.valid:
                self.tvalid.value = 1
                self.valid = 1
        elif self.valid:
            self.tvalid.value = 0
            self.valid = 0
            self.tdata.value = self.junk.getrandbits(64)
            self.tuser.value = self.junk.getrandbits(1)
            self.tlast.value = self.junk.getrandbits(1)


class PcdSink:
    """Takes m_axis_* beats with a ready pattern and checks that a stalled beat holds."""

    def __init__(self, dut, ready: ReadyPattern):
        self.tvalid = dut.m_axis_tvalid
        self.tready = dut.m_axis_tready
        self.tdata = dut.m_axis_tdata
        self.tuser = dut.m_axis_tuser
        self.tlast = dut.m_axis_tlast
        self.errors = []
        self.set_pattern(ready)
        self.hold_until = -1
        self.ready = 0
        self.tready.value = 0
        self.clear()

    def set_pattern(self, ready: ReadyPattern) -> None:
        """Use a new ready pattern from the next cycle."""
        self.pattern_source = ready
        self.pattern = []
        self.pattern_at = 0

    def hold(self, until_cycle: int) -> None:
        """Keep tready low up to the given cycle."""
        self.hold_until = until_cycle

    def clear(self) -> None:
        self.data = []
        self.user = []
        self.last = []
        self.cycles = []
        self.trailer_cycles = []
        self.low_cycles = []
        self.held = None
        self.check = True
        self.ready_cycles = 0
        self.cycles_seen = 0

    def error(self, message: str) -> None:
        if len(self.errors) < MAX_MESSAGES:
            self.errors.append(message)

    @property
    def beats(self) -> int:
        return len(self.data)

    def step(self, cycle: int) -> None:
        """Take the handshake of cycle - 1 and drive cycle."""
        valid = self.tvalid.value
        held = self.held
        if held is not None:
            now = (int(self.tdata.value), int(self.tuser.value), int(self.tlast.value)) if valid else None
            if self.check and now != held:
                self.error(f"cycle {cycle - 1}: stalled beat {held} became {now}")
            self.held = None
        if valid:
            if not self.ready:
                self.held = (int(self.tdata.value), int(self.tuser.value), int(self.tlast.value))
            else:
                last = int(self.tlast.value)
                self.data.append(int(self.tdata.value))
                self.user.append(int(self.tuser.value))
                self.last.append(last)
                self.cycles.append(cycle - 1)
                if last:
                    self.trailer_cycles.append(cycle - 1)

        if cycle <= self.hold_until:
            ready = 0
        else:
            if self.pattern_at >= len(self.pattern):
                self.pattern = self.pattern_source.chunk()
                self.pattern_at = 0
            ready = self.pattern[self.pattern_at]
            self.pattern_at += 1
        self.cycles_seen += 1
        self.ready_cycles += ready
        if not ready:
            self.low_cycles.append(cycle)
        if ready != self.ready:
            self.tready.value = ready
            self.ready = ready

    def low_between(self, first: int, last: int) -> bool:
        """Whether tready was low in any cycle from first to last."""
        index = bisect.bisect_left(self.low_cycles, first)
        return index < len(self.low_cycles) and self.low_cycles[index] <= last


# Scoreboard


class PcdScoreboard:
    """Compares every output beat with the model's views, in order, and keeps the figures."""

    def __init__(self, log, float_check: bool = True):
        self.log = log
        self.errors = []
        self.float_check = float_check
        self.clear()

    def clear(self) -> None:
        """Start over on a new model (after a reset); figures are kept."""
        self.position = 0
        self.view_index = 0
        self.beat_index = 0
        self.views_checked = getattr(self, "views_checked", 0)
        self.pixels_checked = getattr(self, "pixels_checked", 0)
        self.worst_float = getattr(self, "worst_float", 0.0)
        self.worst_float_view = getattr(self, "worst_float_view", None)
        self.flag_totals = getattr(self, "flag_totals", np.zeros(len(pm.FLAG_NAMES), dtype=np.int64))
        self.status_totals = getattr(self, "status_totals", np.zeros(len(pm.STATUS_NAMES), dtype=np.int64))
        self.latencies = getattr(self, "latencies", [])
        self.latency_views = getattr(self, "latency_views", [])
        self.mismatched_views = getattr(self, "mismatched_views", 0)
        self.view_received = []

    def error(self, message: str) -> None:
        if len(self.errors) < MAX_MESSAGES:
            self.log(f"scoreboard: {message}")
        self.errors.append(message)

    def check(self, sink: PcdSink, model: pm.PcdModel, env=None) -> None:
        """Check every received beat whose view the model has closed."""
        views = model.views
        closed = len(model.closed_views())
        while self.position < sink.beats and self.view_index < closed:
            view = views[self.view_index]
            need = view.beat_count - self.beat_index
            take = min(need, sink.beats - self.position)
            self._compare(view, sink, self.position, self.beat_index, take)
            self.position += take
            self.beat_index += take
            if self.beat_index == view.beat_count:
                self._finish_view(view, sink, env)
                self.view_index += 1
                self.beat_index = 0
        if self.position < sink.beats and self.view_index >= len(views):
            extra = sink.beats - self.position
            self.error(f"{extra} output beats after the last accepted view (first {sink.data[self.position]:#034x})")
            self.position = sink.beats

    def check_open(self, sink: PcdSink, model: pm.PcdModel) -> None:
        """Check the beats of the open view received so far (before a reset cuts it)."""
        view = model.peek_open()
        if view is None or self.view_index != len(model.views) - 1:
            return
        take = min(sink.beats - self.position, view.beat_count - 1 - self.beat_index)
        if take > 0:
            self._compare(view, sink, self.position, self.beat_index, take)
            self.position += take
            self.beat_index += take

    def _compare(self, view: pm.ViewOut, sink: PcdSink, start: int, first: int, count: int) -> None:
        received = sink.data[start : start + count]
        lo = np.fromiter((value & MASK64 for value in received), dtype=np.uint64, count=count)
        hi = np.fromiter((value >> 64 for value in received), dtype=np.uint64, count=count)
        user = np.array(sink.user[start : start + count], dtype=bool)
        last = np.array(sink.last[start : start + count], dtype=bool)
        want_user = np.zeros(count, dtype=bool)
        want_last = np.zeros(count, dtype=bool)
        if first == 0:
            want_user[0] = True
        if first + count == view.beat_count:
            want_last[-1] = True
        wrong = (lo != view.lo[first : first + count]) | (hi != view.hi[first : first + count])
        wrong |= (user != want_user) | (last != want_last)
        if not wrong.any():
            return
        self.mismatched_views += 1
        where = np.flatnonzero(wrong)
        self.error(
            f"view {view.number} (VIEW {view.view:#x}, {view.row_len} x {view.num_rows}, {view.pixels} pixels, "
            f"status {pm.status_names(view.status)}): {where.size} of {count} beats differ"
        )
        for offset in where[:4].tolist():
            position = first + offset
            self.error(
                f"  {view.position_name(position)} at cycle {sink.cycles[start + offset]}: "
                f"{describe_beat(view, position, int(lo[offset]), int(hi[offset]), int(user[offset]), int(last[offset]))}"
            )

    def _finish_view(self, view: pm.ViewOut, sink: PcdSink, env) -> None:
        self.views_checked += 1
        self.pixels_checked += view.pixels
        result = view.result
        for bit in range(len(pm.FLAG_NAMES)):
            self.flag_totals[bit] += int(np.count_nonzero(result.flags & (1 << bit)))
        for bit in range(len(pm.STATUS_NAMES)):
            self.status_totals[bit] += (view.status >> bit) & 1
        out_cycle = sink.cycles[self.position - 1]
        self.view_received.append(out_cycle)
        if env is not None:
            env.view_out(view, out_cycle)

        # Compare the received y with a float64 evaluation
        if self.float_check and view.pixels:
            start = self.position - view.beat_count + 1
            received = sink.data[start : start + view.pixels]
            lo = np.fromiter((value & MASK64 for value in received), dtype=np.uint64, count=view.pixels)
            hi = np.fromiter((value >> 64 for value in received), dtype=np.uint64, count=view.pixels)
            y, _, _ = pm.split_pixel_beats(lo, hi)
            y_float = float_view(result.counts, view.row_len, view.num_rows, view.rate_scale, view.tables)
            error = float(np.abs(y - y_float).max())
            if error > self.worst_float:
                self.worst_float = error
                self.worst_float_view = view.number

    def report(self) -> str:
        flags = ", ".join(f"{name} {int(count)}" for name, count in zip(pm.FLAG_NAMES, self.flag_totals) if count)
        statuses = ", ".join(
            f"{name} {int(count)}" for name, count in zip(pm.STATUS_NAMES, self.status_totals) if count
        )
        return (
            f"{self.views_checked} views and {self.pixels_checked} pixels checked, "
            f"worst float64 error {self.worst_float:.4f} LSB; flags: {flags or 'none'}; statuses: {statuses or 'none'}"
        )


def describe_beat(view: pm.ViewOut, position: int, lo: int, hi: int, user: int, last: int) -> str:
    """A received beat next to the expected one, field by field."""
    want_lo, want_hi = int(view.lo[position]), int(view.hi[position])
    flags = f"tuser {user} tlast {last}"
    if position == 0:
        return (
            f"header {hi:#018x}_{lo:#018x}, expected {want_hi:#018x}_{want_lo:#018x} "
            f"(ROW_LEN {want_hi & 0xFFFF}, NUM_ROWS {(want_hi >> 16) & 0xFFFF}, TABLE_ID {want_hi >> 32:#x}); {flags}"
        )
    if position == view.beat_count - 1:
        return (
            f"trailer status {pm.status_names(lo & 0xFF)} PIXELS {lo >> 32} DROPPED {hi & 0xFFFFFFFF} "
            f"VIEW {hi >> 32:#x}, expected status {pm.status_names(want_lo & 0xFF)} PIXELS {want_lo >> 32} "
            f"DROPPED {want_hi & 0xFFFFFFFF} VIEW {want_hi >> 32:#x}; {flags}"
        )
    y, c0, got_flags = pm.split_pixel_beats([lo], [hi])
    want_y, want_c0, want_flags = pm.split_pixel_beats([want_lo], [want_hi])
    pixel = position - 1
    counts = view.result.counts[pixel].tolist()
    return (
        f"y {y[0].tolist()} C0 {int(c0[0])} flags {pm.flag_names(int(got_flags[0]))}, expected y "
        f"{want_y[0].tolist()} C0 {int(want_c0[0])} flags {pm.flag_names(int(want_flags[0]))} "
        f"(C {counts}, C' {view.result.cp[pixel].tolist()}, S {view.result.sum[pixel].tolist()}); {flags}"
    )


# Register port


class ApbRequest:
    """One APB access queued for the stream loop's driver."""

    def __init__(self, write: bool, addr: int, data: int, strb: int, start_cycle: int | None):
        self.write = write
        self.addr = addr & 0xFFF
        self.data = data & 0xFFFFFFFF
        self.strb = strb & 0xF
        self.start_cycle = start_cycle
        self.setup = None
        self.waits = 0
        self.done = Event()
        self.error = None
        self.rdata = None
        self.result = None
        self.window = None
        self.dropped = False


class ApbDriver:
    """APB4 requester stepped by the stream loop, one access after the other.

    Signals change just after a rising edge and are read at the next one (the values of the
    cycle that just ended), so an access completes in the same loop step that sees the
    cycle's input beat, and the model gets both in cycle order. pprot and the pwdata of a
    read are random, because the block ignores them.
    """

    def __init__(self, dut, seed: str, on_complete):
        self.dut = dut
        self.rng = random.Random(seed_value(seed))
        self.on_complete = on_complete
        self.queue = []
        self.current = None
        self.transfers = 0
        self.errors = []
        self.idle()

    def idle(self) -> None:
        dut = self.dut
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = 0
        dut.pwdata.value = 0
        dut.pstrb.value = 0
        dut.pprot.value = 0

    def drop(self) -> None:
        """Abandon the access in flight and the queue (at a reset); their callers get errors."""
        for request in ([self.current] if self.current else []) + self.queue:
            request.dropped = True
            request.done.set()
        self.current = None
        self.queue = []
        self.idle()

    def _setup(self, request: ApbRequest, cycle: int) -> None:
        dut = self.dut
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(request.write)
        dut.paddr.value = request.addr
        dut.pwdata.value = request.data if request.write else self.rng.getrandbits(32)
        dut.pstrb.value = request.strb if request.write else 0
        dut.pprot.value = self.rng.getrandbits(3)
        request.setup = cycle
        self.current = request

    def step(self, cycle: int) -> None:
        """Take the APB state of cycle - 1 and drive cycle."""
        request = self.current
        if request is not None:
            if request.setup == cycle - 1:
                self.dut.penable.value = 1
                return
            ready = self.dut.pready.value
            if not ready.is_resolvable:
                self.errors.append(f"cycle {cycle - 1}: pready is {ready} in an access phase")
            elif int(ready):
                request.error = bool(self.dut.pslverr.value)
                value = self.dut.prdata.value
                request.rdata = int(value) if value.is_resolvable else None
                self.transfers += 1
                self.current = None
                self.on_complete(request, cycle - 1)
                request.done.set()
            else:
                request.waits += 1
                if request.waits > APB_TIMEOUT_CYCLES:
                    self.errors.append(f"cycle {cycle - 1}: no pready for {request.addr:#05x}")
                    self.current = None
                    request.done.set()
            if self.current is not None:
                return

        # Start the next access, back to back when one is queued
        if self.queue and (self.queue[0].start_cycle is None or self.queue[0].start_cycle <= cycle):
            self._setup(self.queue.pop(0), cycle)
        elif request is not None:
            self.idle()


# Environment


class PcdEnv:
    """Clock, reset, APB, stream ends, model and scoreboard of one vhc_pcd_top run.

    Every register access goes through write() and read(), which check the answer against
    the model; every accepted input beat and every register access reach the model in the
    order of their cycles. Views are queued with send_view() and checked as they leave.
    """

    def __init__(
        self,
        dut,
        seed: str | None = None,
        link: LinkModel | None = None,
        ready: ReadyPattern | None = None,
        hang_cycles: int = 20_000,
        float_check: bool = True,
    ):
        self.dut = dut
        self.seed = seed or os.environ.get("VHC_SEED_NAME", "default")
        self.log = dut._log
        self.params = build_parameters()
        self.max_row_len = self.params["MAX_ROW_LEN"]
        self.max_pixels = self.params["MAX_PIXELS"]
        self.count_w = self.params["COUNT_W"]
        self.rng = np.random.default_rng(seed_value(f"{self.seed}/data"))
        self.apb = ApbDriver(dut, f"{self.seed}/apb", self._apply_access)
        self.source = PcdSource(dut, link or LinkModel("full", seed=f"{self.seed}/link"), f"{self.seed}/junk")
        self.sink = PcdSink(dut, ready or ReadyPattern("always"))
        self.scoreboard = PcdScoreboard(self.log.info, float_check)
        self.model = pm.PcdModel(self.max_row_len, self.max_pixels, self.count_w)
        self.hang_cycles = hang_cycles
        self.cycle = 0
        self.in_reset = True
        self.resets = 0
        self.fed = 0
        self.trailers_reported = 0
        self.access_log = []
        self.next_view_number = 1
        self.known_words = [
            {
                pm.TABLE_PIXEL: np.zeros(self.max_pixels, dtype=bool),
                pm.TABLE_CURVE: np.zeros(pm.CURVE_WORDS, dtype=bool),
                pm.TABLE_COEF: np.zeros(pm.COEF_WORDS, dtype=bool),
            }
            for _ in range(2)
        ]

    # Clock and reset

    async def start(self) -> None:
        """Start the clock and leave reset."""
        # Give rst_n a falling edge before the first clock edge, because an asynchronous
        # reset that starts low never fires in the model
        self.dut.rst_n.value = 1
        self.dut.clk.value = 0
        await Timer(1, unit="ns")
        self.dut.rst_n.value = 0
        await Timer(1, unit="ns")
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        cocotb.start_soon(self._stream_loop())
        await self._reset_pulse(RESET_CYCLES)
        cocotb.start_soon(self._watchdog())
        self.log.info(
            f"env: out of reset, MAX_ROW_LEN {self.max_row_len}, MAX_PIXELS {self.max_pixels}, "
            f"COUNT_W {self.count_w}, seed {self.seed}"
        )

    async def reset(self, cycles: int = RESET_CYCLES) -> None:
        """Reset in mid-traffic: beats not yet accepted are dropped, views not out are cut."""
        self.log.info(f"env: reset at cycle {self.cycle}")
        self.feed()
        self.scoreboard.check(self.sink, self.model, self)
        self.scoreboard.check_open(self.sink, self.model)
        cut = len(self.model.views) - self.scoreboard.view_index
        dropped = self.source.abandon()
        self.apb.drop()
        self.sink.check = False
        await self._reset_pulse(cycles)
        self.log.info(f"env: reset cut {cut} views and dropped {dropped} queued beats")
        self.model.reset()
        self.source.view_open = False
        self.fed = self.source.position
        self.sink.clear()
        self.scoreboard.clear()
        self.trailers_reported = 0
        self.resets += 1

    async def _reset_pulse(self, cycles: int) -> None:
        """Hold rst_n low, check the quiet outputs from the second edge in reset, then release it."""
        dut = self.dut
        dut.rst_n.value = 0
        self.in_reset = True
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await self._check_quiet("in reset")
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        for number in range(RESET_SYNC_CYCLES):
            await FallingEdge(dut.clk)
            await ReadOnly()
            self._check_outputs_low(f"cycle {number} after reset")
            if number == RESET_SYNC_CYCLES - 1:
                # Let the stream loop drive from the next edge, the first cycle that may be ready
                self.sink.held = None
                self.sink.check = True
                self.in_reset = False
            await RisingEdge(dut.clk)

    async def _check_quiet(self, when: str) -> None:
        await FallingEdge(self.dut.clk)
        await ReadOnly()
        self._check_outputs_low(when)

    def _check_outputs_low(self, when: str) -> None:
        dut = self.dut
        for name in ("s_axis_tready", "pready", "m_axis_tvalid", "irq", "m_axis_tuser", "m_axis_tlast", "pslverr"):
            value = getattr(dut, name).value
            if not value.is_resolvable or int(value) != 0:
                self.scoreboard.error(f"{when}: {name} is {value}, expected 0")
        value = dut.prdata.value
        if not value.is_resolvable or int(value) != 0:
            self.scoreboard.error(f"{when}: prdata is {value}, expected 0")

    async def _stream_loop(self) -> None:
        edge = RisingEdge(self.dut.clk)
        source_step = self.source.step
        sink_step = self.sink.step
        apb = self.apb
        apb_step = apb.step
        while True:
            await edge
            self.cycle += 1
            if self.in_reset:
                continue
            cycle = self.cycle
            source_step(cycle)
            sink_step(cycle)
            if apb.current is not None or apb.queue:
                apb_step(cycle)

    def _apply_access(self, request: ApbRequest, cycle: int) -> None:
        """Apply a completed access to the model after every beat and view out by its cycle."""
        self.feed()
        self.report_trailers()
        request.window = (request.setup, cycle)
        if request.write:
            request.result = self.model.write(
                request.addr, request.data, request.strb, request.window, dut_error=request.error
            )
        else:
            request.result = self.model.read(request.addr, request.window, dut_error=request.error)

    async def _watchdog(self) -> None:
        """Fail a run in which nothing moves for hang_cycles while work is waiting."""
        last_progress = None
        quiet_since = self.cycle
        while True:
            await ClockCycles(self.dut.clk, 1000)
            progress = (self.source.position, self.sink.beats, self.apb.transfers, self.resets)
            busy = self.source.pending or self.views_waiting()
            if progress != last_progress or not busy:
                last_progress = progress
                quiet_since = self.cycle
            elif self.cycle - quiet_since > self.hang_cycles:
                message = (
                    f"watchdog: no progress for {self.cycle - quiet_since} cycles at cycle {self.cycle}: "
                    f"{self.source.pending} input beats waiting, {self.views_waiting()} views not out"
                )
                self.scoreboard.error(message)
                raise AssertionError(message)

    # Model feeding

    def feed(self) -> None:
        """Give the model every input beat accepted so far."""
        source = self.source
        end = source.position
        if end <= self.fed:
            return
        start = self.fed
        self.model.push(
            np.array(source.data[start:end], dtype=np.uint64),
            np.array(source.user[start:end], dtype=bool),
            np.array(source.last[start:end], dtype=bool),
            np.array(source.accept_cycles[start:end], dtype=np.int64),
        )
        self.fed = end

    def report_trailers(self) -> None:
        """Tell the model which views have left, for the shadow's busy state."""
        trailers = self.sink.trailer_cycles
        views = self.model.views
        while self.trailers_reported < len(trailers) and self.trailers_reported < len(views):
            self.model.view_left(self.trailers_reported, trailers[self.trailers_reported])
            self.trailers_reported += 1

    def view_out(self, view: pm.ViewOut, out_cycle: int) -> None:
        """Record the latency of a checked view."""
        if view.close_cycle is None or view.header_cycle is None:
            return
        ready_all_along = not self.sink.low_between(view.header_cycle, out_cycle)
        self.scoreboard.latencies.append((out_cycle - view.close_cycle, view.unterminated, ready_all_along, view.row_len))
        self.scoreboard.latency_views.append(view)

    def views_waiting(self) -> int:
        self.feed()
        return len(self.model.closed_views()) - self.scoreboard.view_index

    # Registers

    async def _access(self, write: bool, addr: int, data: int = 0, strb: int = 0xF, start_cycle: int | None = None):
        request = ApbRequest(write, addr, data, strb, start_cycle)
        self.apb.queue.append(request)
        await request.done.wait()
        for problem in self.apb.errors:
            self.scoreboard.error(f"APB: {problem}")
        self.apb.errors.clear()
        if request.dropped:
            self.log.info(f"env: APB access to {addr:#05x} abandoned at a reset")
            return None, None, pm.Access(None, None, 0)
        if request.result is None:
            self.scoreboard.error(f"APB {addr:#05x}: the access did not complete")
            return request.rdata, request.error, pm.Access(None, None, 0)
        result, error, value, window = request.result, request.error, request.rdata, request.window
        self.access_log.append((write, addr, data, error, window))

        # Check the completion time and the answer
        waits = request.waits
        in_table_group = (addr & 0xFFC) in pm.TABLE_GROUP
        if (in_table_group and waits > APB_TABLE_WAITS_MAX) or (not in_table_group and waits != APB_WAITS):
            self.scoreboard.error(f"APB {addr:#05x}: {waits} wait states")
        kind = "write" if write else "read"
        if result.error is not None and result.error != error:
            self.scoreboard.error(
                f"APB {kind} {addr:#05x}{f' = {data:#x}' if write else ''} in cycles {window}: pslverr {int(error)}, "
                f"model {int(result.error)}"
            )
        if not write and value is None:
            self.scoreboard.error(f"APB read {addr:#05x}: prdata is not known")
        elif not write and result.data is not None and (value ^ result.data) & result.mask:
            self.scoreboard.error(f"APB read {addr:#05x}: {value:#x}, model {result.data:#x} (mask {result.mask:#x})")
        return value, error, result

    async def write(self, addr: int, data: int, strb: int = 0xF, start_cycle: int | None = None) -> bool:
        """Write a register; returns pslverr (checked against the model).

        start_cycle, if given, is the earliest cycle of the access's setup phase.
        """
        _, error, _ = await self._access(True, addr, data, strb, start_cycle)
        return error

    async def read(self, addr: int, start_cycle: int | None = None) -> int:
        """Read a register; returns prdata (checked against the model where it knows it)."""
        value, _, _ = await self._access(False, addr, start_cycle=start_cycle)
        return value

    async def read_full(self, addr: int, start_cycle: int | None = None):
        """Read a register; returns (prdata, pslverr, the model's Access)."""
        return await self._access(False, addr, start_cycle=start_cycle)

    async def write_many(self, addr: int, words) -> int:
        """Write words to one address back to back (a table upload); returns the refusals.

        Every access is still checked against the model.
        """
        requests = [ApbRequest(True, addr, int(word), 0xF, None) for word in np.asarray(words, dtype=np.int64).tolist()]
        if not requests:
            return 0
        self.apb.queue.extend(requests)
        await requests[-1].done.wait()
        refused = 0
        for request in requests:
            if request.dropped:
                continue
            if request.result is None:
                self.scoreboard.error(f"APB {addr:#05x}: an access did not complete")
                continue
            self.access_log.append((True, addr, request.data, request.error, request.window))
            if request.waits > APB_TABLE_WAITS_MAX:
                self.scoreboard.error(f"APB {addr:#05x}: {request.waits} wait states")
            if request.result.error is not None and request.result.error != request.error:
                self.scoreboard.error(
                    f"APB write {addr:#05x} = {request.data:#x} in cycles {request.window}: pslverr "
                    f"{int(request.error)}, model {int(request.result.error)}"
                )
            refused += int(bool(request.error))
        return refused

    async def configure(
        self,
        enable: bool | None = None,
        row_len: int | None = None,
        num_rows: int | None = None,
        rate_scale: int | None = None,
    ) -> None:
        """Write the view settings that are given, geometry in an order that the checks allow."""
        if row_len is not None or num_rows is not None:
            row_len = self.model.row_len if row_len is None else row_len
            num_rows = self.model.num_rows if num_rows is None else num_rows
            if row_len * self.model.num_rows <= self.max_pixels:
                await self.write(pm.REG_ROW_LEN, row_len)
                await self.write(pm.REG_NUM_ROWS, num_rows)
            else:
                await self.write(pm.REG_NUM_ROWS, num_rows)
                await self.write(pm.REG_ROW_LEN, row_len)
        if rate_scale is not None:
            await self.write(pm.REG_RATE_SCALE, rate_scale)
        if enable is not None:
            await self.write(pm.REG_CTRL, int(enable))

    # Table sets

    async def wait_shadow_free(self, timeout: int = 200_000) -> None:
        """Poll STATUS until no swap is pending and the shadow is not busy."""
        start = self.cycle
        while True:
            status = await self.read(pm.REG_STATUS)
            if not status & (pm.STATUS_SWAP_PENDING | pm.STATUS_SHADOW_BUSY):
                return
            if self.cycle - start > timeout:
                self.scoreboard.error(f"shadow still busy or swap pending after {timeout} cycles (STATUS {status:#x})")
                return
            await ClockCycles(self.dut.clk, 50)

    async def write_table(self, table: int, words, start: int = 0) -> int:
        """Write words into one table of the shadow from address start; returns the refusals."""
        refused = 0
        refused += await self.write(pm.REG_TABLE_SEL, table)
        refused += await self.write(pm.REG_TABLE_ADDR, start)
        refused += await self.write_many(pm.REG_TABLE_DATA, words)
        return refused

    async def upload(
        self, tables: pm.TableSet, valid: bool = True, pixels: int | None = None, changes_only: bool = True
    ) -> None:
        """Upload a table set into the shadow through the table port.

        pixels limits the pixel table to its first words (the rest keep their contents).
        Curve segments are written as eight words in order. With changes_only, words that this
        run has already written into the shadow with the same value are skipped (a whole
        curve segment is written when any of its words changes). TABLE_ID and then
        TABLE_VALID finish the upload.
        """
        await self.wait_shadow_free()
        shadow = self.model.shadow
        stored = self.model.sets[shadow]
        known = self.known_words[shadow]
        refused = 0
        written = 0
        for table in (pm.TABLE_PIXEL, pm.TABLE_CURVE, pm.TABLE_COEF):
            words = tables.port_words(table)
            if table == pm.TABLE_PIXEL and pixels is not None:
                words = words[:pixels]
            change = np.ones(len(words), dtype=bool)
            if changes_only:
                change = ~known[table][: len(words)] | (stored.port_words(table)[: len(words)] != words)
            if table == pm.TABLE_CURVE:
                change = np.repeat(change.reshape(-1, 8).any(axis=1), 8)

            # Write each run of changed words from its first address
            edges = np.flatnonzero(np.diff(np.concatenate([[0], change.astype(np.int8), [0]])))
            for start, stop in zip(edges[0::2].tolist(), edges[1::2].tolist()):
                refused += await self.write_table(table, words[start:stop], start)
                written += stop - start
            known[table][: len(words)] = True
        refused += await self.write(pm.REG_TABLE_ID, tables.table_id)
        if valid:
            refused += await self.write(pm.REG_TABLE_VALID, 1)
        if refused:
            self.scoreboard.error(f"upload of TABLE_ID {tables.table_id:#x}: {refused} accesses refused")
        self.log.info(f"env: uploaded TABLE_ID {tables.table_id:#x} ({written} words) at cycle {self.cycle}")

    async def swap(self) -> bool:
        """Request a swap; returns pslverr."""
        return await self.write(pm.REG_SWAP, 1)

    async def load(self, tables: pm.TableSet, pixels: int | None = None) -> None:
        """Upload a set, mark it valid and swap it in at the next header."""
        await self.upload(tables, True, pixels)
        if await self.swap():
            self.scoreboard.error("swap refused after an upload")

    # Stream

    def send(self, data, user, last) -> None:
        """Queue raw input beats."""
        self.source.send(data, user, last, self.cycle)

    def send_view(
        self,
        counts,
        view: int | None = None,
        trailer="good",
        status_word: int | None = None,
        trailer_upper: int = 0,
        header_last: bool = False,
    ) -> int:
        """Queue one view of pixels (counts is (pixels, 4)); returns its VIEW number.

        view None numbers the views in order; trailer is "good", "bad", None or a word.
        """
        view, beats = self.numbered_view(counts, view, trailer, status_word, trailer_upper, header_last)
        self.send(*beats)
        return view

    def numbered_view(
        self,
        counts,
        view: int | None = None,
        trailer="good",
        status_word: int | None = None,
        trailer_upper: int = 0,
        header_last: bool = False,
    ) -> tuple:
        """(VIEW number, input beats) of the next view, numbered as send_view numbers it, for a
        test that sends the beats in parts."""
        if view is None:
            view = self.next_view_number
        self.next_view_number = (view + 1) & 0xFFFFFFFF
        if status_word is None:
            status_word = int(self.rng.integers(0, 1 << 32))
        return view, view_beats(view, counts, trailer, status_word, trailer_upper, header_last)

    def send_orphans(self, count: int, trailer: bool = False) -> None:
        """Queue pixel beats (and a trailer) that no header opens."""
        data = self.rng.integers(0, 1 << 63, count + int(trailer), dtype=np.int64).astype(np.uint64)
        user = np.zeros(len(data), dtype=bool)
        last = np.zeros(len(data), dtype=bool)
        if trailer:
            last[-1] = True
        self.send(data, user, last)

    def set_ready(self, ready: ReadyPattern) -> None:
        self.sink.set_pattern(ready)

    def set_link(self, link: LinkModel) -> None:
        """Use a new link model for beats queued from now on."""
        self.source.link = link

    async def wait_accepted(self, count: int, timeout: int = 100_000) -> None:
        """Wait until the source has handed over count beats in all."""
        start = self.cycle
        while self.source.position < count:
            await RisingEdge(self.dut.clk)
            if self.cycle - start > timeout:
                self.scoreboard.error(f"only {self.source.position} of {count} beats accepted after {timeout} cycles")
                return

    def check(self) -> None:
        """Check every beat received so far."""
        self.feed()
        self.report_trailers()
        self.scoreboard.check(self.sink, self.model, self)

    async def wait_idle(self, timeout: int | None = None) -> None:
        """Wait until every queued beat is in and every closed view is out, then check."""
        limit = timeout or (40 * self.source.pending + 20 * self.max_pixels + 20_000)
        start = self.cycle
        while self.source.pending or self.views_waiting() > 0:
            await ClockCycles(self.dut.clk, 64)
            self.check()
            if self.cycle - start > limit:
                self.scoreboard.error(
                    f"not idle after {limit} cycles: {self.source.pending} input beats waiting, "
                    f"{self.views_waiting()} views not out"
                )
                break
        seen = -1
        while seen != self.sink.beats:
            seen = self.sink.beats
            await ClockCycles(self.dut.clk, QUIET_CYCLES)
        self.check()

    async def check_counters(self) -> list[int]:
        """Every counter and IRQ_STATUS against the model (at idle)."""
        values = []
        for index in range(pm.NUM_EVENTS):
            values.append(await self.read(pm.REG_COUNT_BASE + 4 * index))
        await self.read(pm.REG_IRQ_STATUS)
        if int(self.dut.irq.value) != int(self.model.irq):
            self.scoreboard.error(f"irq is {int(self.dut.irq.value)}, model {int(self.model.irq)}")
        self.log.info("env: counters " + ", ".join(f"{name}={values[i]}" for i, name in enumerate(pm.EVENT_NAMES)))
        return values

    async def check_status(self) -> None:
        """STATUS at idle, IDLE included, and VIEW_IN = VIEW_OUT."""
        value = await self.read(pm.REG_STATUS)
        idle = self.model.open is None
        if idle and not value & pm.STATUS_IDLE:
            self.scoreboard.error(f"STATUS {value:#x} at idle has IDLE clear")
        if not idle and value & pm.STATUS_IDLE:
            self.scoreboard.error(f"STATUS {value:#x} has IDLE set with a view open")

    async def finish(self, counters: bool = True) -> None:
        """Drain, check every view, the status and the counters, and fail on any error."""
        await self.wait_idle()
        self.check()
        sink = self.sink
        waiting = self.views_waiting()
        if waiting:
            self.scoreboard.error(f"{waiting} closed views never left")
        if sink.beats != self.scoreboard.position:
            self.scoreboard.error(f"{sink.beats - self.scoreboard.position} output beats not matched to a view")
        await self.check_status()
        if counters:
            await self.check_counters()
        for problem in sink.errors:
            self.scoreboard.error(f"output stream: {problem}")
        closing = set(self.model.closing_headers)
        wrong = [cycle for cycle in self.source.closing_ready if cycle - 1 in closing]
        if wrong:
            self.scoreboard.error(
                f"s_axis_tready high in the cycle after a closing header's handshake, in cycles {wrong[:5]}"
            )
        self.log.info(f"env: {self.scoreboard.report()}")
        errors = self.scoreboard.errors
        assert not errors, f"{len(errors)} errors, first: {errors[0]}"

    # Measurements

    def latency(self, terminated_only: bool = True) -> tuple[int, int]:
        """(worst latency, views measured) over views with tready high since their header."""
        figures = [
            latency
            for latency, unterminated, ready, _ in self.scoreboard.latencies
            if ready and not (terminated_only and unterminated)
        ]
        return (max(figures) if figures else -1), len(figures)

    def worst_latencies(self, count: int = 3) -> list[str]:
        """The slowest measured views, described."""
        board = self.scoreboard
        order = sorted(range(len(board.latencies)), key=lambda index: -board.latencies[index][0])
        lines = []
        for index in order[:count]:
            latency, _, ready, _ = board.latencies[index]
            view = board.latency_views[index]
            lines.append(
                f"view {view.number} (VIEW {view.view:#x}, {view.pixels} pixels, {view.row_len} x {view.num_rows}, "
                f"status {pm.status_names(view.status)}): trailer in at cycle {view.close_cycle}, out after "
                f"{latency} cycles{'' if ready else ' (tready was low)'}"
            )
        return lines

    def results(self) -> dict:
        """Figures of the run so far."""
        worst, measured = self.latency()
        return {
            "views": self.scoreboard.views_checked,
            "pixels": self.scoreboard.pixels_checked,
            "worst_float_error_lsb": round(self.scoreboard.worst_float, 6),
            "worst_latency_cycles": worst,
            "latency_views": measured,
            "input_stall_cycles": self.source.stalls,
            "output_ready_low_share": round(1 - self.sink.ready_cycles / max(self.sink.cycles_seen, 1), 4),
        }
