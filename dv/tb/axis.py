"""AXI4-Stream source with a link model, and a sink with random ready."""

from __future__ import annotations

import random

import numpy as np
from cocotb.triggers import RisingEdge

# Link burst limit: at most BURST_BEATS + RATE * W beats in any W cycles, kept in hundredths
LIMIT_BURST_100 = 18500
LIMIT_RATE_100 = 82


def window_excess(cycles) -> float:
    """Largest (beats in a window) - 0.82 * (window length) over every window of a delivery.

    A delivery keeps the specification's link limit when this is at most 185.
    """
    times = np.asarray(cycles, dtype=np.float64)
    if times.size == 0:
        return 0.0
    index = np.arange(times.size, dtype=np.float64)
    start_term = np.maximum.accumulate(0.82 * times - index)
    end_term = index + 1 - 0.82 * (times + 1)
    return float((end_term + start_term).max())


class LinkModel:
    """Release times of input beats for one link pattern.

    Modes: ``full`` (one beat per cycle), ``random`` (a beat with probability ``rate`` per
    cycle), ``burst`` (bursts of up to ``max_burst`` beats at full rate separated by idle
    stretches), ``greedy`` (every beat as early as the limit allows, which gives one
    full-length burst and then short bursts split by single idle cycles) and ``beyond``
    (bursts of ``max_burst`` beats with idle gaps too short for the limit). ``burst`` and
    ``greedy`` are held to the limit; the others are not.
    """

    def __init__(self, mode: str = "full", seed: str = "link", rate: float = 0.82, max_burst: int = 1000):
        assert mode in ("full", "random", "burst", "greedy", "beyond")
        self.mode = mode
        self.rng = random.Random(seed)
        self.rate = rate
        self.max_burst = max_burst
        self.next_cycle = 0
        self.delivered = 0
        self.min_level = None
        self.burst_left = 0
        self.idle_left = 0

    def schedule(self, count: int, start: int) -> np.ndarray:
        """Cycles from which each of the next count beats may be offered."""
        cycle = max(start, self.next_cycle)
        if self.mode == "full":
            times = np.arange(cycle, cycle + count, dtype=np.int64)
            self._advance(times)
            return times
        if self.mode == "random":
            times = []
            rng = self.rng
            while len(times) < count:
                if rng.random() < self.rate:
                    times.append(cycle)
                cycle += 1
            times = np.array(times, dtype=np.int64)
            self._advance(times)
            return times
        return self._limited(count, cycle)

    def _advance(self, times: np.ndarray) -> None:
        if times.size:
            self.next_cycle = int(times[-1]) + 1
        self.delivered += int(times.size)

    def _limited(self, count: int, cycle: int) -> np.ndarray:
        times = np.empty(count, dtype=np.int64)
        delivered = self.delivered
        level = self.min_level
        limited = self.mode != "beyond"
        rng = self.rng
        sent = 0
        burst_left = self.burst_left
        idle_left = self.idle_left
        while sent < count:
            # Track the lowest 100 * A(s) - 82 s over the past, including the previous cycle
            previous = 100 * delivered - LIMIT_RATE_100 * (cycle - 1)
            if level is None or previous < level:
                level = previous

            if self.mode == "greedy":
                want = True
            else:
                if burst_left == 0 and idle_left == 0:
                    burst_left = rng.randint(self.max_burst // 2, self.max_burst)
                if burst_left > 0:
                    want = True
                else:
                    want = False
                    idle_left -= 1

            allowed = 100 * (delivered + 1) - LIMIT_RATE_100 * cycle <= LIMIT_BURST_100 + level
            if want and (allowed or not limited):
                times[sent] = cycle
                sent += 1
                delivered += 1
                if self.mode != "greedy":
                    burst_left -= 1
                    if burst_left == 0:
                        idle_left = self._idle_after(self.max_burst)
            cycle += 1
        self.min_level = level
        self.burst_left = burst_left
        self.idle_left = idle_left
        self.next_cycle = cycle
        self.delivered = delivered
        return times

    def _idle_after(self, burst: int) -> int:
        if self.mode == "beyond":
            return self.rng.randint(1, 4)
        # Refill time of the whole allowance plus a little slack
        return int(burst * 18 / 82) + 1 + self.rng.randint(0, 24)


class AxisSource:
    """Drives s_axis_* from prepared beat arrays at the times a link model releases them."""

    def __init__(self, dut, link: LinkModel | None = None, prefix: str = "s_axis"):
        self.clk = dut.clk
        self.tvalid = getattr(dut, f"{prefix}_tvalid")
        self.tready = getattr(dut, f"{prefix}_tready")
        self.tdata = getattr(dut, f"{prefix}_tdata")
        self.tuser = getattr(dut, f"{prefix}_tuser")
        self.tlast = getattr(dut, f"{prefix}_tlast")
        self.link = link or LinkModel("full")
        self.monitor = False
        self.clear()
        self.tvalid.value = 0
        self.tdata.value = 0
        self.tuser.value = 0
        self.tlast.value = 0

    def clear(self) -> None:
        """Forget every queued beat and the records."""
        self.data = []
        self.user = []
        self.last = []
        self.release = []
        self.position = 0
        self.driven = -1
        self.valid = 0
        self.headers_accepted = 0
        self.accept_cycles = []
        self.stall_cycles = []
        self.ready_low_cycles = []

    def abandon(self) -> None:
        """Drop the beats not yet accepted (used across a reset)."""
        del self.data[self.position :]
        del self.user[self.position :]
        del self.last[self.position :]
        del self.release[self.position :]
        self.valid = 0
        self.tvalid.value = 0

    def send(self, beats, now: int) -> None:
        """Queue beats; the link releases them from cycle now on."""
        count = len(beats)
        if count == 0:
            return
        times = self.link.schedule(count, now + 1)
        self.data.extend(beats.data.tolist())
        self.user.extend(beats.user.astype(int).tolist())
        self.last.extend(beats.last.astype(int).tolist())
        self.release.extend(times.tolist())

    @property
    def pending(self) -> int:
        return len(self.data) - self.position

    def step(self, cycle: int) -> None:
        """Handle the rising edge that ends cycle - 1 and drive cycle."""
        ready = self.tready.value
        if self.valid:
            if ready:
                position = self.position
                if self.user[position]:
                    self.headers_accepted += 1
                self.accept_cycles.append(cycle - 1)
                self.position = position + 1
            else:
                self.stall_cycles.append(cycle - 1)
        if self.monitor and not ready:
            self.ready_low_cycles.append(cycle - 1)

        position = self.position
        if position < len(self.data) and self.release[position] <= cycle:
            if self.driven != position:
                self.tdata.value = self.data[position]
                self.tuser.value = self.user[position]
                self.tlast.value = self.last[position]
                self.driven = position
            if not self.valid:
                self.tvalid.value = 1
                self.valid = 1
        elif self.valid:
            self.tvalid.value = 0
            self.valid = 0

    async def run(self) -> None:
        """Drive on every clock edge when no shared stream loop is used."""
        edge = RisingEdge(self.clk)
        cycle = 0
        while True:
            await edge
            cycle += 1
            self.step(cycle)


class AxisSink:
    """Takes m_axis_* beats with tready low in a random share of cycles."""

    def __init__(self, dut, seed: str = "sink", low: float = 0.1, prefix: str = "m_axis"):
        self.clk = dut.clk
        self.tvalid = getattr(dut, f"{prefix}_tvalid")
        self.tready = getattr(dut, f"{prefix}_tready")
        self.tdata = getattr(dut, f"{prefix}_tdata")
        self.tuser = getattr(dut, f"{prefix}_tuser")
        self.tlast = getattr(dut, f"{prefix}_tlast")
        self.rng = np.random.default_rng(random.Random(seed).getrandbits(63))
        self.pattern = []
        self.pattern_at = 0
        self.hold_until = -1
        self.set_low(low)
        self.clear()
        self.ready = 0
        self.tready.value = 0

    def set_low(self, low: float) -> None:
        """Share of cycles with tready low from now on."""
        self.low = low
        self.pattern = []
        self.pattern_at = 0

    def hold(self, until_cycle: int) -> None:
        """Keep tready low up to the given cycle."""
        self.hold_until = until_cycle

    def clear(self) -> None:
        self.data = []
        self.user = []
        self.last = []
        self.headers = 0
        self.trailers = 0
        self.ready_cycles = 0
        self.valid_cycles = 0
        self.first_beat_cycle = None
        self.last_beat_cycle = None
        self.held = None
        self.protocol_check = True
        self.protocol_errors = []

    def arrays(self, start: int = 0):
        return (
            np.array(self.data[start:], dtype=np.uint32),
            np.array(self.user[start:], dtype=bool),
            np.array(self.last[start:], dtype=bool),
        )

    def _next_ready(self) -> int:
        if self.pattern_at >= len(self.pattern):
            self.pattern = (self.rng.random(65536) >= self.low).astype(int).tolist()
            self.pattern_at = 0
        value = self.pattern[self.pattern_at]
        self.pattern_at += 1
        return value

    def step(self, cycle: int) -> None:
        """Handle the rising edge that ends cycle - 1 and drive cycle."""
        valid = self.tvalid.value
        held = self.held
        if held is not None and self.protocol_check:
            # A beat offered and not taken must stay offered and unchanged
            now = (int(valid), int(self.tdata.value), int(self.tuser.value), int(self.tlast.value)) if valid else (0,)
            if now != held and len(self.protocol_errors) < 20:
                self.protocol_errors.append(f"cycle {cycle - 1}: stalled beat {held} became {now}")
            self.held = None
        if valid:
            self.valid_cycles += 1
            if not self.ready:
                self.held = (1, int(self.tdata.value), int(self.tuser.value), int(self.tlast.value))
            else:
                user = int(self.tuser.value)
                last = int(self.tlast.value)
                self.data.append(int(self.tdata.value))
                self.user.append(user)
                self.last.append(last)
                if user:
                    self.headers += 1
                elif last:
                    self.trailers += 1
                if self.first_beat_cycle is None:
                    self.first_beat_cycle = cycle - 1
                self.last_beat_cycle = cycle - 1

        ready = 0 if cycle <= self.hold_until else self._next_ready()
        self.ready_cycles += ready
        if ready != self.ready:
            self.tready.value = ready
            self.ready = ready

    async def run(self) -> None:
        edge = RisingEdge(self.clk)
        cycle = 0
        while True:
            await edge
            cycle += 1
            self.step(cycle)
