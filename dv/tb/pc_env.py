"""Projection compressor testbench environment."""

from __future__ import annotations

import json
import os
import random
from collections import Counter
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from model import vhc_pc_decoder as dec
from model.vhc_pc_model import (
    CTRL_ENABLE,
    CTRL_FORCE_RAW,
    EVENT_NAMES,
    ID_VALUE,
    MAX_SAMPLES as MAX_VIEW_SAMPLES,
    NUM_EVENTS,
    REG_BUILD,
    REG_COUNT_BASE,
    REG_CTRL,
    REG_ID,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_ROW_LEN,
    REG_STATUS,
    ROW_LEN_RESET,
    STATUS_DROPPING,
    STATUS_IDLE,
    STATUS_OUTPUT_EMPTY,
    STATUS_VIEW_OPEN,
    VALUE_MASK,
    PcStreamModel,
)
from tb.apb import ApbMaster
from tb.runner import seed_value

CLOCK_NS = 2
RESET_CYCLES = 5
RESET_SYNC_CYCLES = 2
QUIET_CYCLES = 64
MAX_MESSAGES = 40
PATTERN_CHUNK = 65536

# Event numbers and the register addresses of the map
EV = {name: index for index, name in enumerate(EVENT_NAMES)}
REGISTER_ADDRESSES = frozenset(
    [REG_ID, REG_BUILD, REG_CTRL, REG_ROW_LEN, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE]
    + [REG_COUNT_BASE + 4 * index for index in range(NUM_EVENTS)]
)


def build_parameters() -> dict:
    params = json.loads(os.environ.get("VHC_PARAMS", "{}"))
    return {
        "MAX_ROW_LEN": int(params.get("MAX_ROW_LEN", 256)),
        "COUNT_W": int(params.get("COUNT_W", 32)),
    }


def view_beats(header: int, samples, trailer: int | None = 0):
    """Beat arrays (data, user, last) of one view; trailer None leaves the view open."""
    samples = np.asarray(samples, dtype=np.int64) & 0xFFFFFFFF
    count = samples.size + (1 if trailer is None else 2)
    data = np.empty(count, dtype=np.uint32)
    data[0] = header & 0xFFFFFFFF
    data[1 : 1 + samples.size] = samples
    user = np.zeros(count, dtype=bool)
    user[0] = True
    last = np.zeros(count, dtype=bool)
    if trailer is not None:
        data[-1] = trailer & 0xFFFFFFFF
        last[-1] = True
    return data, user, last


def sample_words(values, sides=0):
    """Sample words from signed 24-bit values and side fields."""
    values = np.asarray(values, dtype=np.int64) & VALUE_MASK
    sides = np.broadcast_to(np.asarray(sides, dtype=np.int64) & 0xFF, values.shape)
    return (sides << 24) | values


# Input gaps and output ready patterns


class GapPattern:
    """Idle cycles the source leaves after each accepted beat.

    Modes: ``none`` (a beat offered every cycle), ``random`` (each cycle idle with the given
    probability) and ``burst`` (bursts of burst_min to burst_max beats separated by
    gap_min to gap_max idle cycles).
    """

    def __init__(
        self,
        mode: str = "none",
        seed: str = "gaps",
        probability: float = 0.0,
        burst_min: int = 8,
        burst_max: int = 64,
        gap_min: int = 1,
        gap_max: int = 40,
    ):
        assert mode in ("none", "random", "burst"), mode
        self.mode = mode
        self.rng = np.random.default_rng(seed_value(seed))
        self.probability = probability
        self.burst_min = burst_min
        self.burst_max = burst_max
        self.gap_min = gap_min
        self.gap_max = gap_max
        self.burst_left = 0

    def gaps(self, count: int) -> list[int]:
        if self.mode == "none" or count == 0:
            return [0] * count
        if self.mode == "random":
            if self.probability <= 0:
                return [0] * count
            return (self.rng.geometric(1.0 - self.probability, count) - 1).tolist()
        result = [0] * count
        rng = self.rng
        position = 0
        while position < count:
            if self.burst_left == 0:
                self.burst_left = int(rng.integers(self.burst_min, self.burst_max + 1))
            step = min(self.burst_left, count - position)
            position += step
            self.burst_left -= step
            if self.burst_left == 0:
                result[position - 1] = int(rng.integers(self.gap_min, self.gap_max + 1))
        return result


class ReadyPattern:
    """Output tready per cycle.

    Modes: ``always``, ``random`` (low with the given probability) and ``stall`` (windows of
    ready_min to ready_max cycles with tready high, and low otherwise for stall_min to
    stall_max cycles).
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
    ):
        assert mode in ("always", "random", "stall"), mode
        self.mode = mode
        self.rng = np.random.default_rng(seed_value(seed))
        self.probability = probability
        self.ready_min = ready_min
        self.ready_max = ready_max
        self.stall_min = stall_min
        self.stall_max = stall_max
        self.stalling = False

    def chunk(self) -> list[int]:
        if self.mode == "always":
            return [1] * PATTERN_CHUNK
        if self.mode == "random":
            return (self.rng.random(PATTERN_CHUNK) >= self.probability).astype(int).tolist()
        values = []
        while len(values) < PATTERN_CHUNK:
            if self.stalling:
                values += [0] * int(self.rng.integers(self.stall_min, self.stall_max + 1))
            else:
                values += [1] * int(self.rng.integers(self.ready_min, self.ready_max + 1))
            self.stalling = not self.stalling
        return values


# Stream ends


class PcSource:
    """Drives s_axis_* from queued beat arrays, with idle cycles from a gap pattern."""

    def __init__(self, dut, gaps: GapPattern, seed: str, on_accept):
        self.tvalid = dut.s_axis_tvalid
        self.tready = dut.s_axis_tready
        self.tdata = dut.s_axis_tdata
        self.tuser = dut.s_axis_tuser
        self.tlast = dut.s_axis_tlast
        self.gap_pattern = gaps
        self.junk = random.Random(seed_value(seed))
        self.on_accept = on_accept
        self.clear()
        self.tvalid.value = 0
        self.tdata.value = 0
        self.tuser.value = 0
        self.tlast.value = 0

    def clear(self) -> None:
        self.data = []
        self.user = []
        self.last = []
        self.gaps = []
        self.position = 0
        self.valid = 0
        self.next_offer = 0
        self.accepted = 0
        self.stalls = 0
        self.stall_cycles = []
        self.offered_cycles = 0
        self.record_stalls = False

    def abandon(self) -> None:
        """Drop every beat not yet accepted."""
        for queue in (self.data, self.user, self.last, self.gaps):
            del queue[self.position :]
        self.valid = 0
        self.tvalid.value = 0

    def send(self, data, user, last, gaps=None) -> None:
        """Queue beats; gaps, if given, are the idle cycles after each one."""
        self.data.extend(np.asarray(data, dtype=np.int64).tolist())
        self.user.extend(np.asarray(user, dtype=int).tolist())
        self.last.extend(np.asarray(last, dtype=int).tolist())
        if gaps is None:
            gaps = self.gap_pattern.gaps(len(data))
        self.gaps.extend(int(gap) for gap in gaps)

    @property
    def pending(self) -> int:
        return len(self.data) - self.position

    def step(self, cycle: int) -> None:
        """Take the handshake of cycle - 1 and drive cycle."""
        if self.valid:
            self.offered_cycles += 1
            if self.tready.value:
                position = self.position
                self.on_accept(self.data[position], self.user[position], self.last[position], cycle - 1)
                self.position = position + 1
                self.accepted += 1
                self.next_offer = cycle + self.gaps[position]
            else:
                self.stalls += 1
                if self.record_stalls:
                    self.stall_cycles.append(cycle - 1)
                return

        # Offer the next beat, or leave junk on the bus while idle
        position = self.position
        if position < len(self.data) and cycle >= self.next_offer:
            self.tdata.value = self.data[position]
            self.tuser.value = self.user[position]
            self.tlast.value = self.last[position]
            if not self.valid:
                self.tvalid.value = 1
                self.valid = 1
        elif self.valid:
            self.tvalid.value = 0
            self.valid = 0
            self.tdata.value = self.junk.getrandbits(32)
            self.tuser.value = self.junk.getrandbits(1)
            self.tlast.value = self.junk.getrandbits(1)


@dataclass
class ReceivedPacket:
    words: list
    first_cycle: int
    last_cycle: int


class PcSink:
    """Takes m_axis_* words, checks AXIS stability and splits the words into packets."""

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
        self.pattern_source = ready
        self.pattern = []
        self.pattern_at = 0

    def hold(self, until_cycle: int) -> None:
        """Keep tready low up to the given cycle."""
        self.hold_until = until_cycle

    def clear(self) -> None:
        self.packets = []
        self.open_words = None
        self.open_first = None
        self.words = 0
        self.held = None
        self.check = True
        self.ready_cycles = 0
        self.valid_cycles = 0
        self.last_word_cycle = None

    def cut(self) -> int:
        """Forget a partly received packet (at a reset) and return its length."""
        length = len(self.open_words) if self.open_words is not None else 0
        self.open_words = None
        self.held = None
        return length

    def error(self, message: str) -> None:
        if len(self.errors) < MAX_MESSAGES:
            self.errors.append(message)

    def step(self, cycle: int) -> None:
        """Take the handshake of cycle - 1 and drive cycle."""
        valid = self.tvalid.value
        held = self.held
        if held is not None:
            # A word offered and not taken must stay offered and unchanged
            now = (int(self.tdata.value), int(self.tuser.value), int(self.tlast.value)) if valid else None
            if self.check and now != held:
                self.error(f"cycle {cycle - 1}: stalled word {held} became {now}")
            self.held = None
        if valid:
            self.valid_cycles += 1
            if not self.ready:
                self.held = (int(self.tdata.value), int(self.tuser.value), int(self.tlast.value))
            else:
                self._take(int(self.tdata.value), int(self.tuser.value), int(self.tlast.value), cycle - 1)

        if cycle <= self.hold_until:
            ready = 0
        else:
            if self.pattern_at >= len(self.pattern):
                self.pattern = self.pattern_source.chunk()
                self.pattern_at = 0
            ready = self.pattern[self.pattern_at]
            self.pattern_at += 1
        self.ready_cycles += ready
        if ready != self.ready:
            self.tready.value = ready
            self.ready = ready

    def _take(self, data: int, user: int, last: int, cycle: int) -> None:
        self.words += 1
        self.last_word_cycle = cycle
        if user:
            if self.open_words is not None:
                self.error(f"cycle {cycle}: packet of {len(self.open_words)} words has no tlast word")
            self.open_words = []
            self.open_first = cycle
        elif self.open_words is None:
            self.error(f"cycle {cycle}: word {data:#018x} outside a packet (no tuser first word)")
            self.open_words = []
            self.open_first = cycle
        self.open_words.append(data)
        if last:
            self.packets.append(ReceivedPacket(self.open_words, self.open_first, cycle))
            self.open_words = None


# Independent framing of the input, for the decode-back check


@dataclass
class InputView:
    header: int
    row_len: int
    force_raw: bool
    dropped: bool
    open_cycle: int
    samples: list = field(default_factory=list)
    trailer: int = 0
    unterminated: bool = False
    overlong: bool = False
    close_cycle: int | None = None


class InputFraming:
    """The specification's framing rules, applied to accepted beats."""

    def __init__(self):
        self.open = None
        self.closed = []
        self.events = Counter()

    def beat(self, data: int, user: int, last: int, cycle: int, config: dict) -> None:
        view = self.open
        if user:
            if view is not None:
                self._close(view, 0, cycle, unterminated=True)
                self.events["NO_TRAILER"] += 1
            dropped = not config["enable"]
            self.open = InputView(data, config["row_len"], bool(config["force_raw"]), dropped, cycle)
            self.events["VIEW_IN"] += 1
            if dropped:
                self.events["VIEW_DROPPED"] += 1
        elif view is None:
            self.events["ORPHAN"] += 1
        elif last:
            self._close(view, data, cycle)
        elif len(view.samples) == MAX_VIEW_SAMPLES:
            self._close(view, 0, cycle, unterminated=True, overlong=True)
            self.events["LONG"] += 1
            self.events["ORPHAN"] += 1
        else:
            view.samples.append(data)
            if not view.dropped:
                self.events["SAMPLE_IN"] += 1

    def _close(self, view, trailer, cycle, unterminated=False, overlong=False) -> None:
        view.trailer = trailer
        view.unterminated = unterminated
        view.overlong = overlong
        view.close_cycle = cycle
        self.open = None
        if not view.dropped:
            self.closed.append(view)


# Scoreboard


class PcScoreboard:
    """Checks each received packet against the model's words and decodes it back to its view."""

    def __init__(self, log):
        self.log = log
        self.errors = []
        self.checked = 0
        self.options = Counter()
        self.short_blocks = 0
        self.escape_positions = Counter()
        self.escapes = 0
        self.samples = 0
        self.payload_bits = 0
        self.packet_words = 0
        self.input_beats = 0
        self.latencies = []
        self.latency_closings = []
        self.decoded = []
        self.keep_decoded = True

    def error(self, message: str) -> None:
        if len(self.errors) < MAX_MESSAGES:
            self.log(f"scoreboard: {message}")
        self.errors.append(message)

    def check(self, number: int, received: ReceivedPacket, expected_words, view: InputView | None) -> None:
        words = received.words
        name = f"packet {number}"
        if view is not None:
            name += f" (header {view.header:#010x}, {len(view.samples)} samples)"

        # Compare with the model word for word
        if expected_words is None:
            self.error(f"{name}: the model has no packet for it ({len(words)} words received)")
        else:
            expected_words = [int(word) for word in expected_words]
            if words != expected_words:
                where = next(
                    (index for index, (got, want) in enumerate(zip(words, expected_words)) if got != want),
                    min(len(words), len(expected_words)),
                )
                got = f"{words[where]:#018x}" if where < len(words) else "nothing"
                want = f"{expected_words[where]:#018x}" if where < len(expected_words) else "nothing"
                self.error(
                    f"{name}: {len(words)} words, model {len(expected_words)}; first difference at word "
                    f"{where}: {got}, model {want}"
                )

        # Decode it back to the input view
        try:
            packet = dec.decode_packet(words)
        except dec.DecodeError as problem:
            self.error(f"{name}: does not decode: {problem}")
            return
        self.checked += 1
        if self.keep_decoded:
            self.decoded.append(packet)
        self.options.update(packet.options)
        self.short_blocks += int(packet.short_count > 0)
        self.escapes += len(packet.escapes)
        self.escape_positions.update(index % dec.BLOCK_LEN for index in packet.escapes)
        self.samples += packet.count
        self.payload_bits += packet.payload_bits
        self.packet_words += len(words)
        if view is None:
            self.error(f"{name}: no input view for it")
            return
        self.input_beats += len(view.samples) + 1 + int(not view.unterminated)
        if not view.unterminated:
            self.latencies.append(received.last_cycle - view.close_cycle)
            self.latency_closings.append(view.close_cycle)
        fields = (
            ("header", packet.header, view.header),
            ("ROW_LEN", packet.row_len, view.row_len),
            ("trailer", packet.trailer, view.trailer),
            ("UNTERMINATED", packet.unterminated, view.unterminated),
            ("OVERLONG", packet.overlong, view.overlong),
            ("SAMPLES", packet.count, len(view.samples)),
        )
        for label, got, want in fields:
            if got != want:
                self.error(f"{name}: decoded {label} {got:#x}, input {want:#x}")
        if packet.count == len(view.samples):
            sent = np.array(view.samples, dtype=np.uint32)
            wrong = np.flatnonzero(packet.samples != sent)
            if wrong.size:
                shown = ", ".join(
                    f"{index}: {int(packet.samples[index]):#010x} for {int(sent[index]):#010x}" for index in wrong[:6]
                )
                self.error(f"{name}: {wrong.size} samples decode wrong ({shown})")
        for problem in dec.choice_problems(packet, view.force_raw)[:4]:
            self.error(f"{name}: {problem}")

    def block_counts(self) -> dict:
        rice = sum(count for option, count in self.options.items() if option < dec.NUM_RICE)
        return {
            "BLOCK_ZERO": self.options[dec.OPT_ZERO],
            "BLOCK_RAW": self.options[dec.OPT_RAW],
            "BLOCK_RICE": rice,
            "ESCAPE": self.escapes,
        }


# Environment


class PcEnv:
    """Clock, reset, APB, stream ends, model, framing and scoreboard of one compressor run."""

    def __init__(
        self,
        dut,
        seed: str | None = None,
        gaps: GapPattern | None = None,
        ready: ReadyPattern | None = None,
        hang_cycles: int = 50_000,
    ):
        self.dut = dut
        self.seed = seed or os.environ.get("VHC_SEED_NAME", "default")
        self.log = dut._log
        self.params = build_parameters()
        self.max_row_len = self.params["MAX_ROW_LEN"]
        self.count_mask = (1 << self.params["COUNT_W"]) - 1
        self.rng = np.random.default_rng(seed_value(f"{self.seed}/data"))
        self.apb = ApbMaster(dut, seed=f"{self.seed}/apb")
        self.source = PcSource(dut, gaps or GapPattern("none"), f"{self.seed}/junk", self._accept)
        self.sink = PcSink(dut, ready or ReadyPattern("always"))
        self.scoreboard = PcScoreboard(self.log.info)
        self.hang_cycles = hang_cycles
        self.cycle = 0
        self.in_reset = True
        self.resets = 0
        self.headers_sent = 0
        self.apb_write = None
        self.write_cycles = []
        self._fresh_state()

    def _fresh_state(self) -> None:
        self.config = {"enable": 0, "force_raw": 0, "row_len": ROW_LEN_RESET}
        self.model = PcStreamModel(count_width=self.params["COUNT_W"], max_row_len=self.max_row_len)
        self.framing = InputFraming()
        self.packets_checked = 0
        self.sink.packets = []
        self.sink.words = 0
        self.counts_written = False

    def set_gaps(self, gaps: GapPattern) -> None:
        self.source.gap_pattern = gaps

    def set_ready(self, ready: ReadyPattern) -> None:
        self.sink.set_pattern(ready)

    # Clock and reset

    async def start(self) -> None:
        """Start the clock from random state and leave reset."""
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
        self.log.info(f"env: out of reset, MAX_ROW_LEN {self.max_row_len}, seed {self.seed}")

    async def reset(self, cycles: int = RESET_CYCLES) -> None:
        """Reset in mid-traffic: open views and packets in flight are lost."""
        self.log.info(f"env: reset at cycle {self.cycle}")
        self.check_packets()
        cut = self.sink.cut()
        lost = len(self.framing.closed) - self.packets_checked
        self.log.info(f"env: reset cuts a packet after {cut} words and loses {lost} closed views")
        self.source.abandon()
        self.sink.check = False
        await self._reset_pulse(cycles)
        self._fresh_state()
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
        for signal in ("s_axis_tready", "pready", "m_axis_tvalid", "irq", "m_axis_tuser", "m_axis_tlast", "pslverr"):
            value = getattr(dut, signal).value
            if not value.is_resolvable or int(value) != 0:
                self.scoreboard.error(f"{when}: {signal} is {value}, expected 0")
        value = dut.prdata.value
        if not value.is_resolvable or int(value) != 0:
            self.scoreboard.error(f"{when}: prdata is {value}, expected 0")

    async def _stream_loop(self) -> None:
        edge = RisingEdge(self.dut.clk)
        source_step = self.source.step
        sink_step = self.sink.step
        dut = self.dut
        while True:
            await edge
            self.cycle += 1
            cycle = self.cycle
            if self.in_reset:
                continue
            source_step(cycle)
            sink_step(cycle)

            # Apply a register write in the cycle it completes, after that cycle's input beat
            write = self.apb_write
            if write is not None and dut.psel.value and dut.penable.value and dut.pready.value:
                if dut.pwrite.value and int(dut.paddr.value) == write[0] & 0xFFF:
                    self._apply_write(*write, cycle - 1)
                    self.apb_write = None

    async def _watchdog(self) -> None:
        """Fail a run in which nothing moves for hang_cycles while work is waiting."""
        last_progress = None
        quiet_since = self.cycle
        while True:
            await ClockCycles(self.dut.clk, 1000)
            progress = (self.source.accepted, self.sink.words, self.apb.transfers, self.resets)
            busy = self.source.pending or self.packets_expected() > len(self.sink.packets)
            if progress != last_progress or not busy:
                last_progress = progress
                quiet_since = self.cycle
            elif self.cycle - quiet_since > self.hang_cycles:
                message = (
                    f"watchdog: no progress for {self.cycle - quiet_since} cycles at cycle {self.cycle}: "
                    f"{self.source.pending} input beats waiting, {len(self.sink.packets)} of "
                    f"{self.packets_expected()} packets out"
                )
                self.scoreboard.error(message)
                raise AssertionError(message)

    # Registers

    def expected_write_error(self, addr: int, data: int, strb: int) -> bool:
        addr &= 0xFFC
        if addr not in REGISTER_ADDRESSES or strb != 0xF:
            return True
        return addr == REG_ROW_LEN and not 2 <= data <= self.max_row_len

    def _apply_write(self, addr: int, data: int, strb: int, cycle: int) -> None:
        self.write_cycles.append(cycle)
        if self.expected_write_error(addr, data, strb):
            return
        addr &= 0xFFC
        if addr == REG_CTRL:
            self.config["enable"] = data & CTRL_ENABLE
            self.config["force_raw"] = (data & CTRL_FORCE_RAW) >> 1
            self.model.set_config(enable=bool(self.config["enable"]), force_raw=bool(self.config["force_raw"]))
        elif addr == REG_ROW_LEN:
            self.config["row_len"] = data
            if not self.model.set_config(row_len=data):
                self.scoreboard.error(f"the model refuses ROW_LEN {data}")
        elif addr == REG_IRQ_STATUS:
            self.model.clear_irq_status(data & ((1 << NUM_EVENTS) - 1))
            self.counts_written = True
        elif addr >= REG_COUNT_BASE:
            self.model.clear_counter((addr - REG_COUNT_BASE) // 4)
            self.counts_written = True

    async def write(self, addr: int, data: int, strb: int = 0xF) -> bool:
        """Write a register and feed the model in the cycle the write completes."""
        data &= 0xFFFFFFFF
        self.apb_write = (addr, data, strb)
        error = await self.apb.write(addr, data, strb)
        if self.apb_write is not None:
            self.scoreboard.error(f"APB write {addr:#05x}: completion not seen by the stream loop")
            self.apb_write = None
        expected = self.expected_write_error(addr, data, strb)
        if error != expected:
            self.scoreboard.error(f"APB write {addr:#05x} = {data:#010x}: pslverr {int(error)}, expected {int(expected)}")
        return error

    async def read(self, addr: int) -> int:
        data, error = await self.apb.read(addr)
        expected = (addr & 0xFFC) not in REGISTER_ADDRESSES
        if error != expected:
            self.scoreboard.error(f"APB read {addr:#05x}: pslverr {int(error)}, expected {int(expected)}")
        return data

    async def configure(self, enable: bool | None = None, force_raw: bool | None = None, row_len: int | None = None):
        if row_len is not None:
            await self.write(REG_ROW_LEN, row_len)
        if enable is not None or force_raw is not None:
            value = (int(self.config["enable"] if enable is None else enable) * CTRL_ENABLE) | (
                int(self.config["force_raw"] if force_raw is None else force_raw) * CTRL_FORCE_RAW
            )
            await self.write(REG_CTRL, value)

    # Stream

    def _accept(self, data: int, user: int, last: int, cycle: int) -> None:
        self.framing.beat(data, user, last, cycle, self.config)
        self.model.beat(data, user, last)

    def send(self, data, user, last, gaps=None) -> None:
        self.source.send(data, user, last, gaps)

    def send_view(self, header: int, samples, trailer: int | None = 0, trailer_delay: int = 0) -> None:
        """Queue one view; trailer_delay idle cycles go before its trailer."""
        data, user, last = view_beats(header, samples, trailer)
        gaps = None
        if trailer_delay:
            gaps = self.source.gap_pattern.gaps(len(data))
            gaps[-2] += trailer_delay
        self.send(data, user, last, gaps)

    def next_header(self) -> int:
        """A header word that numbers the views, with random upper bits."""
        self.headers_sent += 1
        return (int(self.rng.integers(0, 1 << 16)) << 16) | (self.headers_sent & 0xFFFF)

    def packets_expected(self) -> int:
        return len(self.framing.closed)

    def model_packets(self) -> list:
        return self.model.packets

    def check_packets(self) -> None:
        """Check every packet received since the last call."""
        received = self.sink.packets
        expected = self.model_packets()
        views = self.framing.closed
        while self.packets_checked < len(received):
            number = self.packets_checked
            want = expected[number] if number < len(expected) else None
            view = views[number] if number < len(views) else None
            self.scoreboard.check(number, received[number], want, view)
            self.packets_checked += 1

    async def wait_idle(self, timeout: int | None = None) -> None:
        """Wait until every queued beat is in and every closed view is out, then check."""
        limit = timeout or (60 * self.source.pending + 50_000)
        start = self.cycle
        while self.source.pending or len(self.sink.packets) < self.packets_expected():
            await ClockCycles(self.dut.clk, 32)
            self.check_packets()
            if self.cycle - start > limit:
                self.scoreboard.error(
                    f"not idle after {limit} cycles: {self.source.pending} input beats waiting, "
                    f"{len(self.sink.packets)} of {self.packets_expected()} packets out"
                )
                break
        seen = -1
        while seen != self.sink.words:
            seen = self.sink.words
            await ClockCycles(self.dut.clk, QUIET_CYCLES)
        self.check_packets()

    def expected_counts(self) -> list[int]:
        """Event counts from the framing and the decoded packets, saturated at COUNT_W bits."""
        counts = dict(self.framing.events)
        counts["PACKET_OUT"] = len(self.sink.packets)
        counts["WORD_OUT"] = self.sink.words
        counts.update(self.scoreboard.block_counts())
        return [min(counts.get(name, 0), self.count_mask) for name in EVENT_NAMES]

    async def read_counters(self) -> list[int]:
        return [await self.read(REG_COUNT_BASE + 4 * index) for index in range(NUM_EVENTS)]

    async def check_counters(self) -> list[int]:
        """Every counter against the framing, the decoded packets and the model."""
        values = await self.read_counters()
        model = self.model.counts()
        for index, name in enumerate(EVENT_NAMES):
            if values[index] != model[index]:
                self.scoreboard.error(f"counter {name}: {values[index]}, model gives {model[index]}")

        # Check the counters once more against the input framing and the decoded packets
        if not self.counts_written:
            mine = self.expected_counts()
            for index, name in enumerate(EVENT_NAMES):
                if values[index] != mine[index]:
                    self.scoreboard.error(f"counter {name}: {values[index]}, input and packets give {mine[index]}")
            if self.framing.open is None and values[EV["VIEW_IN"]] != values[EV["PACKET_OUT"]] + values[EV["VIEW_DROPPED"]]:
                self.scoreboard.error("VIEW_IN is not PACKET_OUT + VIEW_DROPPED at idle")
        status = await self.read(REG_IRQ_STATUS)
        if status != self.model.irq_status:
            self.scoreboard.error(f"IRQ_STATUS {status:#05x}, model gives {self.model.irq_status:#05x}")
        self.log.info("env: counters " + ", ".join(f"{name}={values[i]}" for i, name in enumerate(EVENT_NAMES)))
        return values

    async def check_status(self) -> None:
        """STATUS at idle: the output empty and the open view as framed."""
        status = await self.read(REG_STATUS)
        view = self.framing.open
        wanted = STATUS_OUTPUT_EMPTY | STATUS_IDLE
        if view is not None:
            wanted |= STATUS_VIEW_OPEN | (STATUS_DROPPING if view.dropped else 0)
        if status != wanted:
            self.scoreboard.error(f"STATUS {status:#x} at idle, expected {wanted:#x}")

    async def finish(self) -> None:
        """Drain, check every packet, the counters and the stream protocol, and fail on any error."""
        await self.wait_idle()
        self.check_packets()
        sink = self.sink
        if sink.open_words is not None:
            self.scoreboard.error(f"a packet of {len(sink.open_words)} words never ended")
        if len(sink.packets) != self.packets_expected():
            self.scoreboard.error(f"{len(sink.packets)} packets received, {self.packets_expected()} views closed")
        model_count = len(self.model_packets())
        if model_count != self.packets_expected():
            self.scoreboard.error(f"the model made {model_count} packets, {self.packets_expected()} views closed")
        if self.framing.open is None:
            await self.check_status()
        await self.check_counters()
        for problem in sink.errors:
            self.scoreboard.error(f"output stream: {problem}")
        self.log.info(f"env: {self.report()}")
        errors = self.scoreboard.errors
        assert not errors, f"{len(errors)} errors, first: {errors[0]}"

    # Measurements

    def totals(self) -> dict:
        """Running totals of the checked packets, to measure a stretch of the run."""
        board = self.scoreboard
        return {
            "packets": board.checked,
            "samples": board.samples,
            "payload_bits": board.payload_bits,
            "packet_words": board.packet_words,
            "input_beats": board.input_beats,
        }

    def compression(self, since: dict | None = None) -> dict:
        """Bits out over bits in, and payload bits per sample, since a totals() snapshot."""
        now = self.totals()
        if since:
            now = {key: value - since[key] for key, value in now.items()}
        beats = now["input_beats"]
        samples = now["samples"]
        now["ratio"] = (64 * now["packet_words"]) / (32 * beats) if beats else float("nan")
        now["bits_per_sample"] = now["payload_bits"] / samples if samples else float("nan")
        return now

    def report(self) -> str:
        board = self.scoreboard
        return (
            f"{board.checked} packets and {board.samples} samples decoded, {self.source.stalls} input stall "
            f"cycles, {len(board.errors)} errors"
        )

    def latencies(self) -> np.ndarray:
        """Cycles from each trailer's handshake to its packet's final word."""
        return np.array(self.scoreboard.latencies, dtype=np.int64)

    def input_stalls(self) -> int:
        """Cycles with s_axis_tvalid high and s_axis_tready low."""
        return self.source.stalls
