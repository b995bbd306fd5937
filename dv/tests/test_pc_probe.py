"""Compressor probes of register timing, status, resets and limits."""

from __future__ import annotations

import os
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from model import vhc_pc_decoder as dec
from model.vhc_pc_model import encode_view, view_stats
from tb import pc_env as pe
from tb.pc_env import GapPattern, PcEnv, ReadyPattern, sample_words
from tb.runner import SimConfig, run_test
from tests.cases import pc_data
from test_pc_modes import header_meets_write
from test_pc_regs import check, finish_checks, measure_latencies, mid_cycle, orphans, record_accepts

MODULE = Path(__file__).stem
PC = SimConfig(build="pc")
PC_NARROW = SimConfig(build="pc", name="pc_count8_row128", parameters={"COUNT_W": 8, "MAX_ROW_LEN": 128})
PC_WIDEST = SimConfig(build="pc", name="pc_row4095", parameters={"MAX_ROW_LEN": 4095})

IDLE_STATUS = pe.STATUS_OUTPUT_EMPTY | pe.STATUS_IDLE
IRQ_SETTLE_CYCLES = 8
OUTPUT_WORDS = 88
FILL_HOLD_CYCLES = 2500
STALL_HOLD_CYCLES = 5000
ZERO_VIEW_SAMPLES = 1500
ZERO_VIEWS = 2
SATURATION_EXTRA = 4
OUTPUT_EVENTS = ("PACKET_OUT", "WORD_OUT")
RANDOM_RESETS = 10
STREAM_CLEARS = 4
STREAM_SAMPLES = 60
WIDE_VALUE = (1 << 21) + 12345
WIDE_SIDE = 0x5A

# ROW_LEN, header, values, side fields, trailer (None when the next header closes it), packet
WORKED_EXAMPLES = (
    (4, 0x1, [5, 7, 6, 6], 0, 0x12345678, ("5CA7100400000001", "D207F31360002000", "123456785F4F9CC3")),
    (128, 0x2, [0] * 15 + [1000], 0, 0, ("5CA7108000000002", "040007FFF8003E86", "C001000000000000", "00000000E7B4EA38")),
    (128, 0x3, [], 0, 0, ("5CA7108000000003", "D800000000000000", "00000000B98C2314")),
    (128, 0x4, [0] * 17, [0] * 16 + [0x20], None, ("5CA7108000000004", "CE84048370008800", "000000002633004E")),
)


async def started(dut, **options) -> PcEnv:
    env = PcEnv(dut, **options)
    await env.start()
    record_accepts(env)
    env.log.info(f"probe: MAX_ROW_LEN {env.max_row_len}, COUNT_W {env.params['COUNT_W']}, seed {env.seed}")
    return env


def trailer_word(env: PcEnv) -> int:
    return int(env.rng.integers(1, 1 << 32))


async def expect_status(env: PcEnv, want: int, when: str) -> None:
    got = await env.read(pe.REG_STATUS)
    check(env, got == want, f"STATUS {got:#x} {when}, expected {want:#x}")
    env.log.info(f"probe: STATUS {got:#x} {when}")


async def send_and_settle(env: PcEnv, data, user, last) -> None:
    """Queue beats and wait until they are taken and the output is quiet."""
    env.send(data, user, last)
    await env.wait_idle()


def sample_beats(words):
    words = np.asarray(words, dtype=np.int64)
    return words, np.zeros(words.size, dtype=bool), np.zeros(words.size, dtype=bool)


async def wait_for_header(env: PcEnv, header: int, samples: int = 0) -> None:
    """Wait until the view with this header is open and holds the given number of samples."""
    for _ in range(200_000):
        view = env.framing.open
        if view is not None and view.header == header and len(view.samples) >= samples:
            return
        await RisingEdge(env.dut.clk)
    raise AssertionError(f"view {header:#010x} never opened")


async def irq_matches_status(env: PcEnv, when: str) -> None:
    """The irq pin against IRQ_STATUS and IRQ_ENABLE, once both are quiet."""
    status = await env.read(pe.REG_IRQ_STATUS)
    enable = await env.read(pe.REG_IRQ_ENABLE)
    await ClockCycles(env.dut.clk, IRQ_SETTLE_CYCLES)
    await FallingEdge(env.dut.clk)
    want = int(status & enable != 0)
    got = int(env.dut.irq.value)
    check(env, got == want, f"irq {got} {when} with IRQ_STATUS {status:#05x} and IRQ_ENABLE {enable:#05x}")


class OneReadyCycle:
    """Output ready in exactly one cycle, delay cycles after the pattern is set, and low otherwise."""

    def __init__(self, delay: int = 0):
        self.delay = delay
        self.used = False

    def chunk(self) -> list[int]:
        if self.used:
            return [0] * pe.PATTERN_CHUNK
        self.used = True
        return [0] * self.delay + [1] + [0] * (pe.PATTERN_CHUNK - self.delay - 1)


def forget_block_counts(env: PcEnv) -> None:
    """Restart the decoded block counts with the counters, after a reset."""
    env.scoreboard.options.clear()
    env.scoreboard.escapes = 0


# Status


@cocotb.test()
async def status_conditions(dut):
    """Every STATUS bit as a view opens, fills its blocks, waits on a held output, is dropped and closes."""
    env = await started(dut)
    await env.configure(enable=True)
    await expect_status(env, IDLE_STATUS, "after reset with ENABLE set")

    # Fill an open view step by step: samples of an unfinished block wait for its option
    header = env.next_header()
    samples = pc_data.phantom(f"{env.seed}/status", 64)
    await send_and_settle(env, [header], [1], [0])
    await expect_status(env, pe.STATUS_VIEW_OPEN | IDLE_STATUS, "with a view open and no sample")
    taken = 0
    for total in (5, 15, 16, 21, 32, 48):
        await send_and_settle(env, *sample_beats(samples[taken:total]))
        taken = total
        want = pe.STATUS_VIEW_OPEN | pe.STATUS_OUTPUT_EMPTY
        if total % pc_data.BLOCK_LEN == 0:
            want |= pe.STATUS_IDLE
        await expect_status(env, want, f"with {total} samples of an open view taken")

    # Hold the output while a block of the open view is coded
    env.sink.hold(env.cycle + 1000)
    noise = pc_data.white_noise(f"{env.seed}/status_noise", 16)
    env.send(*sample_beats(noise))
    await ClockCycles(dut.clk, 300)
    await expect_status(env, pe.STATUS_VIEW_OPEN, "with coded words of an open view held at the output")
    env.sink.hold(env.cycle)
    await env.wait_idle()
    await expect_status(env, pe.STATUS_VIEW_OPEN | IDLE_STATUS, "after the held words left")

    # Clear ENABLE inside the compressed view: it is not dropping
    await env.configure(enable=False)
    await expect_status(env, pe.STATUS_VIEW_OPEN | IDLE_STATUS, "with ENABLE cleared inside a compressed view")
    await send_and_settle(env, [trailer_word(env)], [0], [1])
    await expect_status(env, IDLE_STATUS, "after the trailer")

    # A dropped view, then ENABLE set inside it: still dropping
    await send_and_settle(env, [env.next_header(), 1, 2, 3], [1, 0, 0, 0], [0, 0, 0, 0])
    dropping = pe.STATUS_VIEW_OPEN | pe.STATUS_DROPPING | IDLE_STATUS
    await expect_status(env, dropping, "inside a dropped view")
    await env.configure(enable=True)
    await expect_status(env, dropping, "with ENABLE set inside a dropped view")

    # A header closes the dropped view and opens a compressed one
    await send_and_settle(env, [env.next_header(), 7], [1, 0], [0, 0])
    await expect_status(env, pe.STATUS_VIEW_OPEN | pe.STATUS_OUTPUT_EMPTY, "with one sample of the view after the closing header")
    await send_and_settle(env, [0x600D], [0], [1])
    await expect_status(env, IDLE_STATUS, "after the trailer")

    # Let the words of a closed view leave one at a time: the last one is still held
    env.set_ready(ReadyPattern("random", seed="probe_status_never_ready", probability=1.0))
    env.send_view(env.next_header(), [], 0x600E)
    await ClockCycles(dut.clk, 100)
    for left in (3, 2, 1):
        await expect_status(env, 0, f"with {left} words of a closed view held at the output")
        check(env, int(dut.m_axis_tvalid.value) == 1, f"m_axis_tvalid low with {left} words to send")
        env.set_ready(OneReadyCycle())
        await ClockCycles(dut.clk, 20)
    env.set_ready(ReadyPattern("always"))
    await env.wait_idle()
    await expect_status(env, IDLE_STATUS, "after the last word left")

    # Orphan beats leave no view open
    await send_and_settle(env, *orphans(3))
    await send_and_settle(env, [0xBAD], [0], [1])
    await expect_status(env, IDLE_STATUS, "after orphan beats")
    await env.finish()


# Counters cleared inside a view


def coded_counts(words, first_block: int, end_block: int) -> dict:
    """Block and escape events of blocks first_block to end_block - 1 of a packet."""
    packet = dec.decode_packet(words)
    options = packet.options[first_block:end_block]
    low = first_block * pc_data.BLOCK_LEN
    high = end_block * pc_data.BLOCK_LEN
    return {
        "ESCAPE": sum(1 for index in packet.escapes if low <= index < high),
        "BLOCK_ZERO": sum(1 for option in options if option == dec.OPT_ZERO),
        "BLOCK_RAW": sum(1 for option in options if option == dec.OPT_RAW),
        "BLOCK_RICE": sum(1 for option in options if option < dec.NUM_RICE),
    }


class Snapshot:
    """Input events, output words and packets seen up to a moment."""

    def __init__(self, env: PcEnv):
        self.events = dict(env.framing.events)
        self.words = env.sink.words
        self.packets = len(env.sink.packets)


def interval_counts(env: PcEnv, since: Snapshot, blocks: dict) -> list[int]:
    """Counter values expected after a clear at since: events after it, blocks as given."""
    counts = {name: env.framing.events.get(name, 0) - since.events.get(name, 0) for name in pe.EVENT_NAMES}
    counts["PACKET_OUT"] = len(env.sink.packets) - since.packets
    counts["WORD_OUT"] = env.sink.words - since.words
    counts.update(blocks)
    return [counts[name] for name in pe.EVENT_NAMES]


async def clear_every_counter(env: PcEnv) -> Snapshot:
    for index in range(pe.NUM_EVENTS):
        await env.write(pe.REG_COUNT_BASE + 4 * index, 0)
    await env.write(pe.REG_IRQ_STATUS, 0xFFF)
    return Snapshot(env)


async def compare_counts(env: PcEnv, want: list[int], when: str) -> None:
    got = await env.read_counters()
    for index, name in enumerate(pe.EVENT_NAMES):
        check(env, got[index] == want[index], f"{name} {got[index]} {when}, expected {want[index]}")
    status = await env.read(pe.REG_IRQ_STATUS)
    bits = sum(1 << index for index, count in enumerate(want) if count)
    check(env, status == bits, f"IRQ_STATUS {status:#05x} {when}, expected {bits:#05x}")
    env.log.info("probe: " + when + ": " + ", ".join(f"{name}={got[i]}" for i, name in enumerate(pe.EVENT_NAMES)))


@cocotb.test()
async def counters_cleared_mid_view(dut):
    """Counters and IRQ_STATUS cleared inside a view count only what follows, block events included."""
    env = await started(dut)
    row_len = 16
    await env.configure(enable=True, row_len=row_len)

    # One view with escapes, RAW-like noise and ZERO runs, paused inside a block and at a block end
    samples = np.concatenate(
        [
            pc_data.escapes(f"{env.seed}/clear_escapes", 48, row_len, positions=(2, 9)),
            pc_data.white_noise(f"{env.seed}/clear_noise", 32),
            pc_data.constant("clear_zero", 64, value=-40, side=0),
            pc_data.phantom(f"{env.seed}/clear_tail", 23, row_len),
        ]
    ).astype(np.int64)
    header = env.next_header()
    trailer = trailer_word(env)
    blocks = -(-samples.size // pc_data.BLOCK_LEN)
    model_words = encode_view(header, samples, row_len, trailer=trailer)
    pauses = (40, 80)

    await send_and_settle(env, [header], [1], [0])
    taken = 0
    snapshot = None
    for pause in pauses:
        await send_and_settle(env, *sample_beats(samples[taken:pause]))
        if snapshot is not None:
            want = interval_counts(env, snapshot, coded_counts(model_words, taken // pc_data.BLOCK_LEN, pause // pc_data.BLOCK_LEN))
            await compare_counts(env, want, f"between the clears at samples {taken} and {pause}")
        taken = pause
        snapshot = await clear_every_counter(env)
        env.log.info(f"probe: every counter cleared with {pause} samples of the view taken")
    await send_and_settle(env, *sample_beats(samples[taken:]))
    await send_and_settle(env, [trailer], [0], [1])
    want = interval_counts(env, snapshot, coded_counts(model_words, taken // pc_data.BLOCK_LEN, blocks))
    await compare_counts(env, want, f"after the clear at sample {taken} and the trailer")

    # Clear the output counters while a packet waits at a held output
    snapshot = await clear_every_counter(env)
    env.sink.hold(env.cycle + 1500)
    view = pc_data.white_noise(f"{env.seed}/clear_held", 100)
    header = env.next_header()
    trailer = trailer_word(env)
    env.send_view(header, view, trailer)
    await ClockCycles(dut.clk, 400)
    check(env, env.sink.words == snapshot.words, "words left while the output was held")
    for name in OUTPUT_EVENTS:
        await env.write(pe.REG_COUNT_BASE + 4 * pe.EV[name], 0xFFFFFFFF)
    output_snapshot = Snapshot(env)
    await env.wait_idle()
    blocks = coded_counts(encode_view(header, view, row_len, trailer=trailer), 0, -(-view.size // pc_data.BLOCK_LEN))
    want = interval_counts(env, snapshot, blocks)
    for name in OUTPUT_EVENTS:
        want[pe.EV[name]] = interval_counts(env, output_snapshot, blocks)[pe.EV[name]]
    check(env, want[pe.EV["WORD_OUT"]] == len(env.sink.packets[-1].words), "the held packet did not leave after the clear")
    await compare_counts(env, want, "after the output counters were cleared with a packet held")

    # Resynchronize the model at idle, where its output events are exact
    await clear_every_counter(env)
    await env.finish()


# Enable and mode changes inside views


@cocotb.test()
async def enable_toggles(dut):
    """ENABLE toggled inside compressed and dropped views and between views, with FORCE_RAW, ROW_LEN and IRQ_ENABLE written mid-view."""
    env = await started(dut, gaps=GapPattern("random", seed="probe_enable_gaps", probability=0.2))
    await env.configure(enable=True, row_len=32)
    await env.write(pe.REG_IRQ_ENABLE, 1 << pe.EV["VIEW_DROPPED"])

    # A compressed view: ENABLE off and on again, FORCE_RAW and ROW_LEN written inside it
    header = env.next_header()
    env.send_view(header, pc_data.phantom(f"{env.seed}/toggle_a", 300, 32), trailer_word(env))
    await wait_for_header(env, header, 50)
    await env.configure(enable=False)
    await wait_for_header(env, header, 120)
    await env.configure(enable=True, force_raw=True, row_len=7)
    await wait_for_header(env, header, 200)
    await env.write(pe.REG_IRQ_ENABLE, 0xFFF)
    await env.wait_idle()
    check(env, len(env.sink.packets) == 1, f"{len(env.sink.packets)} packets after ENABLE toggled inside a view")
    await irq_matches_status(env, "after IRQ_ENABLE was written inside a view")

    # A dropped view: ENABLE on and off again inside it
    await env.write(pe.REG_IRQ_STATUS, 0xFFF)
    await env.configure(enable=False, force_raw=False)
    header = env.next_header()
    env.send_view(header, pc_data.phantom(f"{env.seed}/toggle_b", 200, 7), trailer_word(env))
    await wait_for_header(env, header, 60)
    await env.configure(enable=True)
    await wait_for_header(env, header, 130)
    await env.configure(enable=False)
    await env.wait_idle()
    check(env, len(env.sink.packets) == 1, "a dropped view gave a packet after ENABLE was set and cleared inside it")
    await env.write(pe.REG_IRQ_ENABLE, 0)
    await irq_matches_status(env, "after IRQ_ENABLE was cleared")

    # ENABLE cleared inside a compressed view that a header then closes: the new view is dropped
    await env.configure(enable=True, force_raw=True)
    header = env.next_header()
    env.send_view(header, pc_data.phantom(f"{env.seed}/toggle_c", 90, 7), None)
    await wait_for_header(env, header, 40)
    await env.configure(enable=False, force_raw=False)
    closing = env.next_header()
    env.send_view(closing, pc_data.phantom(f"{env.seed}/toggle_d", 30, 7), None)
    await env.wait_idle()
    check(env, env.framing.open is not None and env.framing.open.dropped, "the view after the closing header is not dropped")
    await expect_status(env, pe.STATUS_VIEW_OPEN | pe.STATUS_DROPPING | IDLE_STATUS, "with the closing header's view dropped")

    # ENABLE set, then a header with TLAST high too closes the dropped view
    await env.configure(enable=True)
    env.send([env.next_header()], [1], [1])
    env.send(*sample_beats(pc_data.phantom(f"{env.seed}/toggle_e", 45, 7)))
    env.send([0x7EA1], [0], [1])

    # ENABLE set and cleared again between two views: the next view is dropped
    await env.wait_idle()
    await env.configure(enable=False)
    await env.configure(enable=True)
    await env.configure(enable=False)
    header = env.next_header()
    env.send_view(header, pc_data.phantom(f"{env.seed}/toggle_f", 20, 7), 0x1)
    await wait_for_header(env, header)
    await env.configure(enable=True)
    env.send_view(env.next_header(), pc_data.phantom(f"{env.seed}/toggle_g", 20, 7), 0x2)
    await env.wait_idle()

    # One compressed view per stage above, every other one dropped
    headers = [view.header for view in env.framing.closed]
    env.log.info(f"probe: {len(headers)} packets from {env.framing.events['VIEW_IN']} views")
    check(env, len(env.sink.packets) == 4, f"{len(env.sink.packets)} packets, expected 4")
    check(env, env.framing.events["VIEW_DROPPED"] == 3, f"{env.framing.events['VIEW_DROPPED']} views dropped, expected 3")
    check(env, env.scoreboard.decoded[0].row_len == 32, "ROW_LEN written mid-view reached the open view")
    await env.finish()


# Reset at awkward moments


async def reset_and_check_tail(env: PcEnv, tail, label: str, cycles: int = pe.RESET_CYCLES) -> None:
    """Reset now, send the interrupted view's remaining beats as orphans, fill the output buffer, then check."""
    await env.reset(cycles)
    forget_block_counts(env)
    data, user, last = tail
    env.send(data, user, last)
    await env.wait_idle()
    check(env, len(env.sink.packets) == 0, f"{label}: a packet came from beats after the reset")
    orphan_count = int(np.count_nonzero(~np.asarray(user, dtype=bool)))
    check(env, env.framing.events["ORPHAN"] == orphan_count, f"{label}: framing gives {env.framing.events['ORPHAN']} orphans")
    values = await env.check_counters()
    check(env, values[pe.EV["ORPHAN"]] == orphan_count, f"{label}: ORPHAN {values[pe.EV['ORPHAN']]} after the reset, expected {orphan_count}")
    await env.check_status()

    # Fill the output buffer behind a held output, so the reservations after the reset are whole
    await env.configure(enable=True, row_len=40)
    stalls = env.source.stalls
    env.sink.hold(env.cycle + FILL_HOLD_CYCLES)
    for number in range(3):
        env.send_view(env.next_header(), pc_data.white_noise(f"{env.seed}/{label}_fill{number}", 150), trailer_word(env))
    env.send_view(env.next_header(), pc_data.phantom(f"{env.seed}/{label}_clean", 90, 40), trailer_word(env))
    await env.wait_idle()
    check(env, env.source.stalls > stalls, f"{label}: the held output never stopped the input")
    await env.check_counters()
    await env.check_status()
    env.log.info(f"probe: {label}: {len(env.sink.packets)} packets after the reset, {len(env.framing.closed)} views closed")


async def reset_after_accept(env: PcEnv, index: int, delay: int) -> None:
    """Wait for the handshake of accepted beat number index, then delay more cycles."""
    while len(env.accept_cycles) <= index or env.cycle < env.accept_cycles[index] + 1 + delay:
        await FallingEdge(env.dut.clk)


@cocotb.test()
async def reset_moments(dut):
    """Reset just after a closing header, a trailer and inside dropped and partly coded views; the rest of the view is orphans."""
    env = await started(dut)
    rng = np.random.default_rng(pe.seed_value(f"{env.seed}/moments"))

    for delay in range(3):
        await env.configure(enable=True, row_len=40)
        first = pc_data.white_noise(f"{env.seed}/closed{delay}", 20 + delay)
        second = pc_data.phantom(f"{env.seed}/closer{delay}", 30, 40)
        start = len(env.accept_cycles)
        env.send_view(env.next_header(), first, None)
        env.send_view(env.next_header(), second, trailer_word(env))
        await reset_after_accept(env, start + 1 + first.size, delay)
        taken = len(env.accept_cycles) - start - first.size - 2
        env.log.info(f"probe: reset {delay} cycles after a closing header's handshake, {taken} of its samples taken")
        tail = pe.view_beats(0, second[max(taken, 0) :], 0x7A11)
        await reset_and_check_tail(env, tuple(part[1:] for part in tail), f"closing{delay}")

    for delay in (0, 1, 5):
        await env.configure(enable=True, row_len=40)
        view = pc_data.white_noise(f"{env.seed}/trailer{delay}", 37 + delay)
        start = len(env.accept_cycles)
        env.send_view(env.next_header(), view, trailer_word(env))
        env.send_view(env.next_header(), view[:3], trailer_word(env))
        await reset_after_accept(env, start + 1 + view.size, delay)
        env.log.info(f"probe: reset {delay} cycles after a trailer's handshake, {len(env.sink.packets)} packets out")
        tail = pe.view_beats(0, view[5:9], 0x7A12)
        await reset_and_check_tail(env, tuple(part[1:] for part in tail), f"trailer{delay}")

    # A dropped view, and a view paused inside an unfinished block
    for dropped in (True, False):
        await env.configure(enable=not dropped, row_len=40)
        view = pc_data.phantom(f"{env.seed}/paused{int(dropped)}", 60, 40)
        cut = int(rng.integers(17, 31)) if not dropped else 25
        header = env.next_header()
        env.send_view(header, view[:cut], None)
        await env.wait_idle()
        label = "dropped" if dropped else "unfinished_block"
        env.log.info(f"probe: reset inside a {'dropped' if dropped else 'compressed'} view after {cut} samples")
        tail = pe.view_beats(0, view[cut:], 0x7A13)
        await reset_and_check_tail(env, tuple(part[1:] for part in tail), label)

    # A reset held low across one clock edge inside a view
    await env.configure(enable=True, row_len=40)
    view = pc_data.white_noise(f"{env.seed}/glitch", 60)
    env.send_view(env.next_header(), view[:21], None)
    await env.wait_idle()
    env.log.info("probe: reset low for one clock edge inside a view")
    tail = pe.view_beats(0, view[21:], 0x7A14)
    await reset_and_check_tail(env, tuple(part[1:] for part in tail), "one_edge", cycles=1)

    # A reset asserted again while the release of the one before it is synchronized
    await env.configure(enable=True, row_len=40)
    env.send_view(env.next_header(), view[:37], None)
    await env.wait_idle()
    env.log.info("probe: reset asserted again one cycle after its release")
    await release_and_reassert(env)
    tail = pe.view_beats(0, view[37:], 0x7A15)
    await reset_and_check_tail(env, tuple(part[1:] for part in tail), "reasserted")
    await env.finish()


async def release_and_reassert(env: PcEnv) -> None:
    """Pulse rst_n low for one edge and release it, with the outputs checked low in the cycle after."""
    dut = env.dut
    env.check_packets()
    env.sink.cut()
    env.source.abandon()
    env.sink.check = False
    env.in_reset = True
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    await ReadOnly()
    env._check_outputs_low("one cycle after a release")
    await Timer(100, unit="ps")


@cocotb.test()
async def reset_random_moments(dut):
    """Resets at random moments of random traffic, the interrupted beat stream resumed after each one."""
    env = await started(dut)
    rng = np.random.default_rng(pe.seed_value(f"{env.seed}/random_moments"))
    classes = ("phantom", "white_noise", "constant", "random_sides", "escapes")

    for number in range(RANDOM_RESETS):
        await env.configure(enable=True, row_len=int(rng.choice([2, 16, 100, env.max_row_len])))
        env.set_gaps(GapPattern("random", seed=f"{env.seed}/gaps{number}", probability=float(rng.random()) * 0.3))
        env.set_ready(ReadyPattern("random", seed=f"{env.seed}/ready{number}", probability=float(rng.random()) * 0.7))
        beats = 0
        for view in range(6):
            name = classes[int(rng.integers(0, len(classes)))]
            samples = pc_data.DATA_CLASSES[name](f"{env.seed}/random{number}_{view}", int(rng.integers(0, 120)), 128)
            trailer = None if rng.random() < 0.25 else trailer_word(env)
            env.send_view(env.next_header(), samples, trailer)
            beats += samples.size + 2

        # Reset between edges, then offer the beats that were not taken, from wherever they start
        await ClockCycles(dut.clk, int(rng.integers(10, beats)))
        await FallingEdge(dut.clk)
        await Timer(int(rng.integers(100, 900)), unit="ps")
        source = env.source
        rest = (source.data[source.position :], source.user[source.position :], source.last[source.position :])
        cycles = int(rng.integers(1, 5))
        env.log.info(f"probe: reset {number} at cycle {env.cycle} for {cycles} cycles, {len(rest[0])} beats not yet taken")
        await env.reset(cycles)
        forget_block_counts(env)
        await env.configure(enable=True)
        env.send(*rest)
        env.send_view(env.next_header(), pc_data.phantom(f"{env.seed}/after{number}", 40), trailer_word(env))
        await env.wait_idle()
        await env.check_counters()
        await env.check_status()
    await env.finish()


# Register writes that meet a closing header


async def closing_header_meets_write(env: PcEnv, address: int, data: int, offset: int, samples) -> None:
    """Close an open view with a header taken offset cycles after a register write completes."""
    env.send_view(env.next_header(), samples[:20], None)
    await header_meets_write(env, address, data, offset, samples)


@cocotb.test()
async def closing_header_meets_config(dut):
    """ROW_LEN, FORCE_RAW and ENABLE written around the handshake of a header that closes an open view."""
    env = await started(dut)
    samples = pc_data.phantom(f"{env.seed}/closing_meeting", 40, 16)
    offsets = (-1, 0, 1, 2)

    for offset in offsets:
        await env.configure(enable=True, force_raw=False, row_len=16)
        await closing_header_meets_write(env, pe.REG_ROW_LEN, 40, offset, samples)
        got = env.scoreboard.decoded[-1].row_len
        want = 40 if offset > 0 else 16
        check(env, got == want, f"ROW_LEN written {offset:+d} cycles from a closing header: packet carries {got}, expected {want}")
        env.log.info(f"probe: ROW_LEN 16 -> 40 at {offset:+d} from a closing header: {got}")

    for offset in offsets:
        await env.configure(enable=True, force_raw=False, row_len=16)
        await closing_header_meets_write(env, pe.REG_CTRL, pe.CTRL_ENABLE | pe.CTRL_FORCE_RAW, offset, samples)
        raw = all(option == dec.OPT_RAW for option in env.scoreboard.decoded[-1].options)
        check(env, raw == (offset > 0), f"FORCE_RAW set {offset:+d} cycles from a closing header: every block RAW {raw}")
        env.log.info(f"probe: FORCE_RAW 0 -> 1 at {offset:+d} from a closing header: all RAW {raw}")

    for old in (1, 0):
        for offset in offsets:
            await env.configure(enable=bool(old), force_raw=False, row_len=16)
            before = len(env.sink.packets)
            await closing_header_meets_write(env, pe.REG_CTRL, (1 - old) * pe.CTRL_ENABLE, offset, samples)
            got = len(env.sink.packets) - before
            want = old + (1 - old if offset > 0 else old)
            check(env, got == want, f"ENABLE {old} -> {1 - old} at {offset:+d} from a closing header: {got} packets, expected {want}")
            env.log.info(f"probe: ENABLE {old} -> {1 - old} at {offset:+d} from a closing header: {got} packets")
    await env.finish()


# Output events that meet a clearing write


async def word_meets_write(env: PcEnv, address: int, data: int, offset: int, rise: int, fall: int) -> None:
    """Let one held word leave offset cycles from the edge at which its event meets the write."""
    await ClockCycles(env.dut.clk, IRQ_SETTLE_CYCLES)
    await FallingEdge(env.dut.clk)
    distance = fall - rise + offset
    write_cycle = env.cycle + 4 + max(0, 1 - distance)
    word_cycle = write_cycle + distance
    words = env.sink.words

    async def write_at():
        await mid_cycle(env, write_cycle - 3)
        await env.write(address, data)

    async def ready_at():
        await mid_cycle(env, word_cycle - 1)
        env.set_ready(OneReadyCycle())

    tasks = [cocotb.start_soon(write_at()), cocotb.start_soon(ready_at())]
    for task in tasks:
        await task
    await ClockCycles(env.dut.clk, IRQ_SETTLE_CYCLES)
    check(env, env.write_cycles[-1] == write_cycle, f"write completed in cycle {env.write_cycles[-1]}, planned {write_cycle}")
    check(env, (env.sink.words - words, env.sink.last_word_cycle) == (1, word_cycle), f"word taken in cycle {env.sink.last_word_cycle}, planned {word_cycle}")


@cocotb.test()
async def output_event_meets_clear(dut):
    """WORD_OUT's status bit and counter cleared in the cycle a word leaves, and a W1C of one bit meeting another bit's event."""
    env = await started(dut)
    word_out = pe.EV["WORD_OUT"]
    orphan = pe.EV["ORPHAN"]
    counter = pe.REG_COUNT_BASE + 4 * word_out
    await env.configure(enable=True)

    # Hold words of empty views at the output
    env.set_ready(ReadyPattern("random", seed="probe_never_ready", probability=1.0))
    for number in range(8):
        env.send_view(env.next_header(), [], number)
    await ClockCycles(dut.clk, 200)
    await env.write(pe.REG_IRQ_ENABLE, 1 << word_out)
    await env.write(pe.REG_IRQ_STATUS, 0xFFF)
    await ClockCycles(dut.clk, IRQ_SETTLE_CYCLES)

    # Measure irq's rise after a word's handshake and its fall after a W1C write
    await FallingEdge(dut.clk)
    word_cycle = env.cycle + 3
    env.set_ready(OneReadyCycle(2))
    rise = None
    for _ in range(64):
        await FallingEdge(dut.clk)
        if int(dut.irq.value):
            rise = env.cycle - word_cycle
            break
    assert rise is not None, "irq never rose after a word left with WORD_OUT enabled"
    check(env, env.sink.last_word_cycle == word_cycle, f"word taken in cycle {env.sink.last_word_cycle}, planned {word_cycle}")
    await env.write(pe.REG_IRQ_STATUS, 1 << word_out)
    written = env.write_cycles[-1]
    fall = None
    for _ in range(64):
        await FallingEdge(dut.clk)
        if not int(dut.irq.value):
            fall = env.cycle - written
            break
    assert fall is not None, "irq never fell after WORD_OUT was cleared"
    env.log.info(f"probe: irq rises {rise} cycles after a word's handshake, falls {fall} cycles after a W1C write")

    # The status bit and the counter, with the word one cycle early, at the meeting and one late
    for offset in (-1, 0, 1):
        await word_meets_write(env, pe.REG_IRQ_STATUS, 1 << word_out, offset, rise, fall)
        got = await env.read(pe.REG_IRQ_STATUS) >> word_out & 1
        check(env, got == int(offset >= 0), f"WORD_OUT status bit {got} with the word at {offset:+d} from the clear")
        await word_meets_write(env, counter, 0, offset, rise, fall)
        got = await env.read(counter)
        check(env, got == int(offset >= 0), f"WORD_OUT count {got} with the word at {offset:+d} from the counter write")
        env.log.info(f"probe: word at {offset:+d} from the clearing writes: status bit and count checked")

    # Clear ORPHAN alone while WORD_OUT is set by a word at the same edge
    env.send(*orphans(1))
    await ClockCycles(dut.clk, IRQ_SETTLE_CYCLES)
    await env.write(pe.REG_IRQ_STATUS, 1 << word_out)
    await word_meets_write(env, pe.REG_IRQ_STATUS, 1 << orphan, 0, rise, fall)
    got = await env.read(pe.REG_IRQ_STATUS) & (1 << word_out | 1 << orphan)
    check(env, got == 1 << word_out, f"IRQ_STATUS {got:#05x} after clearing ORPHAN as WORD_OUT was set, expected {1 << word_out:#05x}")

    # Drain, then resynchronize the model at idle
    env.set_ready(ReadyPattern("always"))
    await env.wait_idle()
    await clear_every_counter(env)
    await env.finish()


async def irq_rise_after_accept(env: PcEnv) -> int:
    """Cycles from the last accepted beat's handshake to irq high."""
    for _ in range(64):
        await FallingEdge(env.dut.clk)
        if int(env.dut.irq.value):
            return env.cycle - env.accept_cycles[-1]
    raise AssertionError("irq never rose after an enabled event")


async def irq_fall_after_write(env: PcEnv) -> int:
    """Cycles from the last write's completion to irq low."""
    for _ in range(64):
        await FallingEdge(env.dut.clk)
        if not int(env.dut.irq.value):
            return env.cycle - env.write_cycles[-1]
    raise AssertionError("irq never fell after its status bit was cleared")


@cocotb.test()
async def counter_clear_in_stream(dut):
    """SAMPLE_IN written while samples arrive in every cycle keeps exactly the samples from the clearing edge on."""
    env = await started(dut)
    sample_in = pe.EV["SAMPLE_IN"]
    counter = pe.REG_COUNT_BASE + 4 * sample_in
    await env.configure(enable=True)
    samples = pc_data.phantom(f"{env.seed}/stream_clear", 1 + STREAM_CLEARS * STREAM_SAMPLES)
    await send_and_settle(env, [env.next_header(), int(samples[0])], [1, 0], [0, 0])

    # Measure irq's rise after a sample and its fall after a W1C write
    await env.write(pe.REG_IRQ_ENABLE, 1 << sample_in)
    await env.write(pe.REG_IRQ_STATUS, 0xFFF)
    await ClockCycles(dut.clk, IRQ_SETTLE_CYCLES)
    env.send(*sample_beats(samples[1:2]))
    rise = await irq_rise_after_accept(env)
    await env.write(pe.REG_IRQ_STATUS, 1 << sample_in)
    fall = await irq_fall_after_write(env)
    env.log.info(f"probe: irq rises {rise} cycles after a sample, falls {fall} cycles after a W1C write")

    # Write the counter at a different point of each burst of back-to-back samples
    rng = np.random.default_rng(pe.seed_value(f"{env.seed}/stream_clear"))
    taken = 2
    for number in range(STREAM_CLEARS):
        first = len(env.accept_cycles)
        burst = samples[taken : taken + STREAM_SAMPLES]
        taken += burst.size
        env.send(*sample_beats(burst), gaps=[0] * burst.size)
        await ClockCycles(dut.clk, int(rng.integers(5, STREAM_SAMPLES - 10)))
        await env.write(counter, 0)
        await env.wait_idle()
        cycles = env.accept_cycles[first:]
        want = sum(1 for cycle in cycles if cycle - env.write_cycles[-1] >= fall - rise)
        got = await env.read(counter)
        check(env, got == want, f"SAMPLE_IN {got} after a write inside a burst, expected {want}")
        check(env, 0 < want < burst.size, f"the write landed outside the burst ({want} of {burst.size} samples after it)")
        env.log.info(f"probe: SAMPLE_IN written inside burst {number}: {got} of {burst.size} samples counted")

    # Close the view, then resynchronize the model's count at idle
    await send_and_settle(env, [0x5EED], [0], [1])
    await env.write(counter, 0)
    await env.finish()


# Back-to-back register accesses


async def write_now(env: PcEnv, address: int, data: int, strb: int = 0xF) -> bool:
    """A write whose setup phase follows the previous access with no idle cycle."""
    data &= 0xFFFFFFFF
    env.apb_write = (address, data, strb)
    error = await env.apb.write(address, data, strb, now=True)
    if env.apb_write is not None:
        env.scoreboard.error(f"APB write {address:#05x}: completion not seen by the stream loop")
        env.apb_write = None
    return error


@cocotb.test()
async def apb_back_to_back(dut):
    """Writes and reads with no idle cycle between them, against a model of the register map."""
    env = await started(dut)
    rng = np.random.default_rng(pe.seed_value(f"{env.seed}/apb"))
    await send_and_settle(env, *orphans(7))
    await env.configure(enable=False)

    # Start from the values read at idle
    shadow = {}
    for address in sorted(pe.REGISTER_ADDRESSES):
        shadow[address] = await env.read(address)
    addresses = sorted(pe.REGISTER_ADDRESSES) + [0x014, 0x108, 0x1FC, 0x230, 0xFFC]
    masks = {pe.REG_CTRL: 0x3, pe.REG_IRQ_ENABLE: 0xFFF}
    transfers = 0
    await RisingEdge(dut.clk)
    for _ in range(300):
        address = int(rng.choice(addresses))
        known = address in pe.REGISTER_ADDRESSES
        if rng.random() < 0.5:
            # Write a random value, a legal or refused ROW_LEN, sometimes with a partial strobe
            data = int(rng.integers(0, 1 << 32))
            if address == pe.REG_ROW_LEN and rng.random() < 0.7:
                data = int(rng.integers(0, env.max_row_len + 3))
            strb = 0xF if rng.random() < 0.85 else int(rng.integers(0, 15))
            error = await write_now(env, address, data, strb)
            refused = env.expected_write_error(address, data, strb)
            check(env, error == refused, f"back-to-back write {address:#05x} = {data:#010x} strobe {strb:#x}: pslverr {int(error)}")
            if known and not refused:
                if address in masks:
                    shadow[address] = data & masks[address]
                elif address == pe.REG_ROW_LEN:
                    shadow[address] = data
                elif address == pe.REG_IRQ_STATUS:
                    shadow[address] &= ~data
                elif address >= pe.REG_COUNT_BASE:
                    shadow[address] = 0
        else:
            data, error = await env.apb.read(address, now=True)
            want = shadow.get(address, 0)
            check(env, (data, error) == (want, not known), f"back-to-back read {address:#05x}: {data:#010x}/{int(error)}, expected {want:#010x}/{int(not known)}")
        transfers += 1
    env.log.info(f"probe: {transfers} back-to-back register accesses checked")

    # The settings written last apply to the next view
    await ClockCycles(dut.clk, 2)
    await env.configure(enable=True)
    env.send_view(env.next_header(), pc_data.phantom(f"{env.seed}/apb_view", 50), 0x5)
    await env.wait_idle()
    env.counts_written = True
    await env.finish()


# Row length extremes back to back


def extreme_sizes(row_len: int, widest: bool) -> list[int]:
    if widest:
        return [0, 1, 3, 17, row_len - 1, row_len + 1, 2 * row_len + 1]
    return sorted({0, 1, 2, 3, 15, 16, 17, row_len - 1, row_len, row_len + 1, 2 * row_len - 1, 2 * row_len, 2 * row_len + 1, 2 * row_len + 17})


@cocotb.test()
async def row_len_extremes(dut):
    """Views at ROW_LEN 2 and MAX_ROW_LEN back to back with input gaps of 0 and 1 cycle, and the geometry switched between adjacent views."""
    ready = ReadyPattern("random", seed=f"{os.environ.get('VHC_SEED_NAME', 'default')}/extreme_ready", probability=0.1)
    env = await started(dut, ready=ready)
    widest = env.max_row_len > 1024
    classes = ("phantom", "random_sides", "white_noise", "constant", "sparse_sides")
    await env.configure(enable=True)

    for row_len in (2, env.max_row_len):
        await env.configure(row_len=row_len)
        sizes = extreme_sizes(row_len, widest)
        for gap in (0, 1):
            for number, count in enumerate(sizes):
                name = classes[number % len(classes)]
                samples = pc_data.DATA_CLASSES[name](f"{env.seed}/extreme{row_len}_{gap}_{number}", count, row_len)
                trailer = None if number % 5 == 4 else trailer_word(env)
                data, user, last = pe.view_beats(env.next_header(), samples, trailer)
                env.send(data, user, last, gaps=[gap] * len(data))
            await env.wait_idle()
            env.log.info(f"probe: ROW_LEN {row_len}, {len(sizes)} views with input gaps of {gap}: {env.scoreboard.checked} packets")

    # Switch the geometry inside each view, so the view after it starts with the other one
    lengths = [2, env.max_row_len, 2, env.max_row_len, 3]
    await env.configure(row_len=lengths[0])
    headers = []
    for number, row_len in enumerate(lengths):
        count = 300 if row_len < 16 else row_len + 40
        header = env.next_header()
        headers.append(header)
        data, user, last = pe.view_beats(header, pc_data.phantom(f"{env.seed}/switch{number}", count, row_len), trailer_word(env))
        env.send(data, user, last, gaps=[number % 2] * len(data))
    env.log.info(f"probe: {len(lengths)} views back to back with ROW_LEN {lengths}")
    for number, header in enumerate(headers[:-1]):
        await wait_for_header(env, header, 1)
        await env.configure(row_len=lengths[number + 1])
    await env.wait_idle()
    got = [packet.row_len for packet in env.scoreboard.decoded[-len(lengths) :]]
    check(env, got == lengths, f"switched views carry ROW_LEN {got}, expected {lengths}")

    # Views of 16 samples or more offered in every cycle: input ready never low
    for row_len in (2, env.max_row_len):
        await env.configure(row_len=row_len)
        stalls = env.source.stalls
        sizes = [16, 17, 31, 2 * row_len + 5, row_len + 1] * 2 if not widest else [16, 17, row_len + 1]
        sizes = [size for size in sizes if size >= pc_data.BLOCK_LEN]
        for number, count in enumerate(sizes):
            samples = pc_data.white_noise(f"{env.seed}/rate{row_len}_{number}", count)
            data, user, last = pe.view_beats(env.next_header(), samples, trailer_word(env))
            env.send(data, user, last, gaps=[0] * len(data))
        await env.wait_idle()
        check(env, env.source.stalls == stalls, f"input ready low in {env.source.stalls - stalls} cycles at the full rate with ROW_LEN {row_len}")
        env.log.info(f"probe: ROW_LEN {row_len}, {len(sizes)} views at the full rate: {env.source.stalls - stalls} input stalls")
    await env.finish()


# Framing bits and side fields


@cocotb.test()
async def framing_and_side_fields(dut):
    """TUSER with TLAST as a header in every place, and side fields that change at block, view and row edges."""
    env = await started(dut, ready=ReadyPattern("random", seed="probe_framing_ready", probability=0.2))
    await env.configure(enable=True, row_len=16)

    # TUSER and TLAST together open a view, close an open one, and open a view with no samples
    env.send([env.next_header(), 5, 6, 0x11], [1, 0, 0, 0], [1, 0, 0, 1])
    env.send([env.next_header(), 9, env.next_header(), 10, 11], [1, 0, 1, 0, 0], [1, 0, 1, 0, 0])
    env.send([env.next_header(), 0x22], [1, 0], [1, 1])
    await env.wait_idle()

    # ZERO is refused when the side field changes at a block's first or last sample
    edge = np.zeros(48, dtype=np.int64)
    edge_sides = np.zeros(48, dtype=np.int64)
    edge_sides[16:] = 0x01
    edge_sides[47] = 0x02
    env.send_view(env.next_header(), sample_words(edge, edge_sides), 0x33)
    env.send_view(env.next_header(), sample_words(np.zeros(20), 0x80), 0x34)
    flip = np.zeros(37, dtype=np.int64)
    flip[[17, 35]] = 0x40
    env.send_view(env.next_header(), sample_words(np.full(37, 12), flip), 0x35)

    # The running side field restarts at each view, after a view closed by a header or dropped
    env.send_view(env.next_header(), sample_words(np.zeros(18), 0x55), None)
    env.send_view(env.next_header(), sample_words(np.zeros(18), 0x55), 0x36)
    await env.wait_idle()
    await env.configure(enable=False)
    env.send_view(env.next_header(), sample_words(np.zeros(9), 0x66), 0x37)
    await env.wait_idle()
    await env.configure(enable=True)
    env.send_view(env.next_header(), sample_words(np.zeros(16), 0x66), 0x38)

    # Extreme values and side fields, all ones words included
    extremes = np.array([pc_data.VALUE_MAX, pc_data.VALUE_MIN] * 20, dtype=np.int64)
    env.send_view(env.next_header(), sample_words(extremes, 0xFF), 0xFFFFFFFF)

    # Residuals of -2^23 give the largest mapped residual, as escapes and in RAW blocks
    largest = np.zeros(21, dtype=np.int64)
    largest[0] = pc_data.VALUE_MIN
    env.send_view(env.next_header(), sample_words(largest), 0x39)
    env.send_view(env.next_header(), sample_words(np.array([pc_data.VALUE_MIN, 0] * 10)), 0x3A)
    env.send_view(env.next_header(), np.full(33, 0xFFFFFFFF, dtype=np.int64), 0)
    env.send_view(env.next_header(), np.full(33, 0x80000000, dtype=np.int64), 0)
    await env.wait_idle()

    # The specification's worked examples, word for word
    first = len(env.sink.packets)
    for row_len, header, values, sides, trailer, _ in WORKED_EXAMPLES:
        await env.configure(row_len=row_len)
        env.send_view(header, sample_words(values, sides), trailer)
        await env.wait_idle()
    env.send_view(0x5, [], 0)
    await env.finish()
    check(env, env.framing.events["NO_TRAILER"] == 4, f"{env.framing.events['NO_TRAILER']} views closed by a header, expected 4")
    for number, example in enumerate(WORKED_EXAMPLES):
        got = env.sink.packets[first + number].words
        want = [int(word, 16) for word in example[-1]]
        check(env, got == want, f"worked example {number + 1}: {[f'{word:016X}' for word in got]}, expected {example[-1]}")
    env.log.info(f"probe: {len(WORKED_EXAMPLES)} worked examples checked word for word")

    packets = env.scoreboard.decoded
    env.log.info(f"probe: options of the edge views: {[packet.options for packet in packets[4:9]]}")
    check(env, packets[4].options[0] == dec.OPT_ZERO and packets[4].options[1] != dec.OPT_ZERO, f"side change at a block's first sample: options {packets[4].options}")
    check(env, dec.OPT_ZERO not in packets[5].options[:1], "a first side field of 0x80 gave a ZERO block")
    check(env, packets[0].count == 2 and packets[1].unterminated and packets[3].count == 0, "TUSER with TLAST was not taken as a header")
    largest = [packet for packet in packets if (1 << 24) - 1 in packet.mapped]
    check(env, len(largest) == 2 and largest[0].escapes[:2] == [0, 1], "no escape of the largest mapped residual")
    finish_checks(env)


# The widest sample fields at every packer offset


def wide_field_view(zero_blocks: int, size: int) -> np.ndarray:
    """ZERO blocks, then a block whose first sample is an escape with a new side field."""
    values = np.zeros(pc_data.BLOCK_LEN * zero_blocks + size, dtype=np.int64)
    sides = np.zeros_like(values)
    values[pc_data.BLOCK_LEN * zero_blocks :] = WIDE_VALUE
    sides[pc_data.BLOCK_LEN * zero_blocks :] = WIDE_SIDE
    return sample_words(values, sides)


@cocotb.test()
async def widest_fields(dut):
    """A 64-bit sample field (SHORT header, escape and side field) and a 55-bit one at every bit offset of the packer."""
    env = await started(dut, ready=ReadyPattern("random", seed="probe_wide_ready", probability=0.3))
    await env.configure(enable=True, row_len=128)

    # ZERO blocks of 5 bits each move the wide field through all 64 offsets
    widths = set()
    for zero_blocks in range(64):
        samples = wide_field_view(zero_blocks, pc_data.BLOCK_LEN - 1)
        widths.add(int(view_stats(0, samples, 128).sample_bits[pc_data.BLOCK_LEN * zero_blocks]))
        env.send_view(env.next_header(), samples, trailer_word(env))
    for zero_blocks in range(0, 64, 7):
        samples = wide_field_view(zero_blocks, pc_data.BLOCK_LEN)
        widths.add(int(view_stats(0, samples, 128).sample_bits[pc_data.BLOCK_LEN * zero_blocks]))
        env.send_view(env.next_header(), samples, None)
    env.send_view(env.next_header(), [], 0)
    check(env, widths == {64, 55}, f"the wide samples take {sorted(widths)} bits, expected 55 and 64")
    await env.finish()
    env.log.info(f"probe: {env.scoreboard.checked} packets with wide fields at every packer offset, {env.scoreboard.escapes} escapes")


# Sample limit in a dropped view and a header at the limit


@cocotb.test()
async def limit_dropped_and_closed(dut):
    """A dropped view past the sample limit counts LONG, and a view of exactly 65,535 samples closed by a header is not OVERLONG."""
    env = await started(dut)
    limit = pe.MAX_VIEW_SAMPLES
    env.source.record_stalls = True

    # A dropped view one sample past the limit
    await env.configure(enable=False)
    first = len(env.accept_cycles)
    env.log.info(f"probe: a dropped view of {limit + 1} samples")
    env.send_view(env.next_header(), pc_data.constant("dropped_long", limit + 1, value=3, side=1), 0x10)
    await env.wait_idle(timeout=300_000)
    cycles = env.accept_cycles[first:]
    check(env, len(cycles) == limit + 3, f"{len(cycles)} beats of the dropped view taken")
    values = await env.check_counters()
    for name, want in (("LONG", 1), ("ORPHAN", 2), ("VIEW_DROPPED", 1), ("SAMPLE_IN", 0), ("PACKET_OUT", 0), ("NO_TRAILER", 0)):
        check(env, values[pe.EV[name]] == want, f"dropped overlong view: {name} {values[pe.EV[name]]}, expected {want}")
    steps = np.diff(cycles[: limit + 1])
    check(env, int(steps.max()) == 1, f"the dropped view's samples were not taken at the full rate (step {int(steps.max())})")
    extra = cycles[limit + 1]
    check(env, cycles[limit + 2] - extra >= 2, f"the trailer after the sample past the limit was taken {cycles[limit + 2] - extra} cycle after it")
    env.log.info(f"probe: the beat after the sample past the limit was taken {cycles[limit + 2] - extra} cycles after it")

    # A compressed view of exactly the limit, closed by a header
    await env.configure(enable=True)
    env.log.info(f"probe: a view of {limit} samples closed by a header")
    env.send_view(env.next_header(), pc_data.dark(f"{env.seed}/at_limit", limit, 128), None)
    env.send_view(env.next_header(), pc_data.dark(f"{env.seed}/after_limit", 20, 128), 0x20)
    await env.wait_idle(timeout=300_000)
    closed = env.scoreboard.decoded[-2]
    check(
        env,
        (closed.count, closed.unterminated, closed.overlong) == (limit, True, False),
        f"view of {limit} samples closed by a header: SAMPLES {closed.count}, UNTERMINATED {closed.unterminated}, OVERLONG {closed.overlong}",
    )
    values = await env.check_counters()
    for name, want in (("LONG", 1), ("NO_TRAILER", 1), ("PACKET_OUT", 2)):
        check(env, values[pe.EV[name]] == want, f"{name} {values[pe.EV[name]]}, expected {want}")
    await env.finish()


# Saturation of every counter that a short run can fill


async def saturated_meeting(env: PcEnv, offset: int, rise: int, fall: int) -> int:
    """Saturate ORPHAN, then write its counter offset cycles from the edge at which an orphan meets the clear."""
    counter = pe.REG_COUNT_BASE + 4 * pe.EV["ORPHAN"]
    env.send(*orphans(env.count_mask + SATURATION_EXTRA))
    await env.wait_idle()
    before = await env.read(counter)
    check(env, before == env.count_mask, f"ORPHAN {before} before the meeting, expected {env.count_mask}")

    # Place the write and the beat as the register test does, from the irq latencies
    await ClockCycles(env.dut.clk, IRQ_SETTLE_CYCLES)
    await FallingEdge(env.dut.clk)
    distance = fall - rise + offset
    write_cycle = env.cycle + 4 + max(0, 1 - distance)
    beat_cycle = write_cycle + distance

    async def write_at():
        await mid_cycle(env, write_cycle - 3)
        await env.write(counter, 0)

    async def send_at():
        await mid_cycle(env, beat_cycle - 1)
        env.send(*orphans(1))

    tasks = [cocotb.start_soon(write_at()), cocotb.start_soon(send_at())]
    for task in tasks:
        await task
    await ClockCycles(env.dut.clk, IRQ_SETTLE_CYCLES)
    check(env, env.write_cycles[-1] == write_cycle, f"write completed in cycle {env.write_cycles[-1]}, planned {write_cycle}")
    check(env, env.accept_cycles[-1] == beat_cycle, f"orphan taken in cycle {env.accept_cycles[-1]}, planned {beat_cycle}")
    return await env.read(counter)


@cocotb.test()
async def saturate_every_counter(dut):
    """Narrow counters of packets, closings, escapes and every block kind stop at all ones; a saturated counter written at its event reads 1."""
    env = await started(dut)
    limit = env.count_mask
    views = limit + SATURATION_EXTRA
    block_samples = pc_data.BLOCK_LEN * views
    await env.configure(enable=True, row_len=64)

    # Headers alone, each closing the one before it
    env.log.info(f"probe: {views} headers in a row, then {block_samples}-sample ZERO, RAW and Rice views")
    env.send(np.arange(views) + 0x4000, np.ones(views, dtype=bool), np.zeros(views, dtype=bool))
    env.send([0x5000], [0], [1])

    # Views of ZERO blocks, Rice blocks with escapes, RAW blocks
    env.send_view(env.next_header(), pc_data.constant("saturate_zero", block_samples, value=9), 0x1)
    env.send_view(env.next_header(), pc_data.escapes(f"{env.seed}/saturate_rice", block_samples, 64, positions=(0, 7)), 0x2)
    await env.wait_idle()
    await env.configure(force_raw=True)
    env.send_view(env.next_header(), pc_data.phantom(f"{env.seed}/saturate_raw", block_samples, 64), 0x3)
    await env.wait_idle()
    await env.configure(force_raw=False)

    # Counters against the model, which saturates them too
    env.counts_written = True
    values = await env.check_counters()
    for name in ("VIEW_IN", "PACKET_OUT", "NO_TRAILER", "WORD_OUT", "SAMPLE_IN", "ESCAPE", "BLOCK_ZERO", "BLOCK_RAW", "BLOCK_RICE"):
        check(env, env.model.totals[pe.EV[name]] > limit, f"the run raised only {env.model.totals[pe.EV[name]]} {name} events")
        check(env, values[pe.EV[name]] == limit, f"{name} reads {values[pe.EV[name]]}, expected {limit}")

    # Status bits still set on events once their counters are saturated
    await env.write(pe.REG_IRQ_STATUS, 0xFFF)
    env.send_view(env.next_header(), pc_data.escapes(f"{env.seed}/after_saturation", 40, 64, positions=(3,)), 0x4)
    env.send_view(env.next_header(), [], None)
    env.send([0x5, 0x6], [1, 0], [0, 1])
    await env.wait_idle()
    status = await env.read(pe.REG_IRQ_STATUS)
    want = env.model.irq_status
    check(env, status == want, f"IRQ_STATUS {status:#05x} after events at saturated counters, expected {want:#05x}")
    values = await env.read_counters()
    check(env, values[pe.EV["PACKET_OUT"]] == limit, f"PACKET_OUT {values[pe.EV['PACKET_OUT']]} after more packets, expected {limit}")

    # A saturated counter written in the cycle its event arrives reads 1, one cycle earlier 0
    rise, fall = await measure_latencies(env, pe.EV["ORPHAN"])
    env.log.info(f"probe: irq rises {rise} cycles after an orphan, falls {fall} cycles after a W1C write")
    for offset in (-1, 0, 1):
        got = await saturated_meeting(env, offset, rise, fall)
        want = int(offset >= 0)
        check(env, got == want, f"saturated ORPHAN written with an event at offset {offset:+d}: reads {got}, expected {want}")
        env.log.info(f"probe: saturated counter written with an event at offset {offset:+d}: {got}")

    # Resynchronize the model's ORPHAN count, which does not place the meeting, at idle
    await env.write(pe.REG_COUNT_BASE + 4 * pe.EV["ORPHAN"], 0)
    await env.finish()


# Output stalls


@cocotb.test()
async def held_output(dut):
    """A held output fills the buffer and stops the input only once the words need it; ZERO views keep flowing."""
    env = await started(dut)
    await env.configure(enable=True, row_len=50)
    env.source.record_stalls = True

    # Views of ZERO blocks make few words, so a held output does not stop them
    env.sink.hold(env.cycle + 4 * ZERO_VIEW_SAMPLES * ZERO_VIEWS)
    for number in range(ZERO_VIEWS):
        env.send_view(env.next_header(), pc_data.constant("held_zero", ZERO_VIEW_SAMPLES), trailer_word(env))
    while env.source.pending:
        await ClockCycles(dut.clk, 64)
        if env.cycle > env.sink.hold_until:
            break
    words = sum(len(packet) for packet in env.model_packets())
    env.log.info(f"probe: {ZERO_VIEWS} ZERO views of {ZERO_VIEW_SAMPLES} samples make {words} words, {env.source.stalls} input stalls under the held output")
    check(env, env.source.pending == 0, f"{env.source.pending} beats of ZERO views still waiting under the held output")
    check(env, env.source.stalls == 0, f"input ready low in {env.source.stalls} cycles while {words} words waited")
    env.sink.hold(env.cycle)
    await env.wait_idle()

    # White noise behind a held output: the input stops and stays stopped
    stalls = env.source.stalls
    first = len(env.accept_cycles)
    start = env.cycle
    env.sink.hold(start + STALL_HOLD_CYCLES)
    for number in range(4):
        env.send_view(env.next_header(), pc_data.white_noise(f"{env.seed}/held_noise{number}", 200), trailer_word(env))
    while env.cycle < env.sink.hold_until - 10:
        await ClockCycles(dut.clk, 64)
    cycles = env.accept_cycles[first:]
    late = [cycle for cycle in cycles if cycle > start + STALL_HOLD_CYCLES // 2]
    check(env, not late, f"{len(late)} beats taken late in the held output, the first at cycle {late[0] - start if late else 0}")

    # Words of the accepted beats, counting only whole words of the open view
    view = env.framing.open
    closed = sum(len(packet) for packet in env.model_packets()) - sum(len(packet.words) for packet in env.sink.packets)
    open_words = 0
    if view is not None:
        full_blocks = len(view.samples) // pc_data.BLOCK_LEN
        stats = view_stats(view.header, view.samples, view.row_len)
        open_words = 1 + int(stats.block_bits[:full_blocks].sum()) // 64
    env.log.info(
        f"probe: {len(cycles)} beats taken behind a held output of {STALL_HOLD_CYCLES} cycles, "
        f"{closed} words of closed views and at least {open_words} of the open view, {env.source.stalls - stalls} input stalls"
    )
    check(env, closed + open_words <= OUTPUT_WORDS, f"{closed + open_words} words waiting, the buffer holds {OUTPUT_WORDS}")
    check(env, env.source.stalls - stalls > STALL_HOLD_CYCLES // 2, "the held output never stopped the input")
    env.sink.hold(env.cycle)
    await env.wait_idle()

    # Fill the buffer with empty views, then drop the view whose header waits at the input
    stalls = env.source.stalls
    env.sink.hold(env.cycle + STALL_HOLD_CYCLES)
    for number in range(60):
        env.send_view(env.next_header(), [], number)
    while env.source.stalls == stalls or env.source.pending == 0:
        await ClockCycles(dut.clk, 16)
    await ClockCycles(dut.clk, 200)
    await env.configure(enable=False)
    dropped = pc_data.constant("dropped_behind", 64)
    env.send_view(env.next_header(), dropped, 0xD0)
    waiting = env.source.pending
    await ClockCycles(dut.clk, 1000)
    taken = waiting - env.source.pending
    env.log.info(f"probe: {taken} beats taken in 1,000 cycles with ENABLE cleared behind a full output buffer, {env.source.pending} waiting")
    check(env, taken == 0, f"{taken} beats taken behind a full output buffer")
    await env.finish()

    # Once the dropped view's header is in, its samples and trailer follow in consecutive cycles
    steps = np.diff(env.accept_cycles[-dropped.size - 2 :])
    check(env, int(steps.max()) == 1, f"the dropped view's beats after its header were taken with gaps up to {int(steps.max())} cycles")
    finish_checks(env)


# pytest entry points


def _run(config: SimConfig, case: str, seed: str) -> None:
    run_test(config, MODULE, case, seed=seed)


def test_status_conditions():
    _run(PC, "status_conditions", "pc_probe_status")


def test_counters_cleared_mid_view():
    _run(PC, "counters_cleared_mid_view", "pc_probe_clear")


def test_enable_toggles():
    _run(PC, "enable_toggles", "pc_probe_enable")


def test_reset_moments():
    _run(PC, "reset_moments", "pc_probe_reset")


def test_reset_random_moments():
    _run(PC, "reset_random_moments", "pc_probe_reset_random")


def test_closing_header_meets_config():
    _run(PC, "closing_header_meets_config", "pc_probe_closing_meeting")


def test_output_event_meets_clear():
    _run(PC, "output_event_meets_clear", "pc_probe_output_meeting")


def test_counter_clear_in_stream():
    _run(PC, "counter_clear_in_stream", "pc_probe_stream_clear")


def test_apb_back_to_back():
    _run(PC, "apb_back_to_back", "pc_probe_apb")


def test_row_len_extremes():
    _run(PC, "row_len_extremes", "pc_probe_extremes")


def test_row_len_extremes_widest():
    _run(PC_WIDEST, "row_len_extremes", "pc_probe_extremes_widest")


def test_framing_and_side_fields():
    _run(PC, "framing_and_side_fields", "pc_probe_framing")


def test_widest_fields():
    _run(PC, "widest_fields", "pc_probe_wide")


def test_limit_dropped_and_closed():
    _run(PC, "limit_dropped_and_closed", "pc_probe_limit")


def test_saturate_every_counter():
    _run(PC_NARROW, "saturate_every_counter", "pc_probe_saturation")


def test_held_output():
    _run(PC, "held_output", "pc_probe_held")
