"""Compressor mode changes, view framing and the sample limit."""

from __future__ import annotations

from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge

from model import vhc_pc_decoder as dec
from tb import pc_env as pe
from tb.pc_env import PcEnv, ReadyPattern
from tb.runner import SimConfig, run_test
from tests.cases import pc_data
from test_pc_regs import check, mid_cycle, orphans, record_accepts

MODULE = Path(__file__).stem
PC = SimConfig(build="pc")
MEETING_OFFSETS = (-1, 0, 1)
MEETING_SAMPLES = 70
STALL_CYCLES = 3000
LIMIT_HOLD_CYCLES = 2000
OUTPUT_WORDS = 88
FILL_SETTLE_CYCLES = 1500


async def started(dut, **options) -> PcEnv:
    env = PcEnv(dut, **options)
    await env.start()
    record_accepts(env)
    env.log.info(f"modes: MAX_ROW_LEN {env.max_row_len}, seed {env.seed}")
    return env


def decoded_since(env: PcEnv, start: int) -> list:
    return env.scoreboard.decoded[start:]


def samples_for(env: PcEnv, name: str, count: int, row_len: int = 128) -> np.ndarray:
    return pc_data.phantom(f"{env.seed}/{name}", count, row_len)


def beats_of(env: PcEnv, first: int, kind: str | None = None) -> list[int]:
    """Handshake cycles of the beats accepted since index first, of one kind if given."""
    return [
        cycle
        for cycle, beat in zip(env.accept_cycles[first:], env.accept_kinds[first:])
        if kind is None or beat == kind
    ]


# Register writes that meet a header


async def header_meets_write(env: PcEnv, address: int, data: int, offset: int, samples) -> int:
    """Send a view whose header is taken offset cycles after the write completes, and return the header's cycle."""
    await env.wait_idle()
    await FallingEdge(env.dut.clk)
    write_cycle = env.cycle + 4 + max(0, -offset)
    header_cycle = write_cycle + offset
    accepted = len(env.accept_cycles)

    async def write_at():
        await mid_cycle(env, write_cycle - 3)
        await env.write(address, data)

    async def view_at():
        await mid_cycle(env, header_cycle - 1)
        env.send_view(env.next_header(), samples, int(env.rng.integers(1, 1 << 32)))

    tasks = [cocotb.start_soon(write_at()), cocotb.start_soon(view_at())]
    for task in tasks:
        await task
    await env.wait_idle()
    check(env, env.write_cycles[-1] == write_cycle, f"write completed in cycle {env.write_cycles[-1]}, planned {write_cycle}")
    headers = beats_of(env, accepted, "header")
    check(env, headers == [header_cycle], f"header taken in cycles {headers}, planned {header_cycle}")
    return header_cycle


@cocotb.test()
async def config_meets_header(dut):
    """ROW_LEN, FORCE_RAW and ENABLE written one cycle before, in and one cycle after a header's handshake."""
    env = await started(dut)
    samples = samples_for(env, "meeting", MEETING_SAMPLES, 16)

    # ROW_LEN: the header of the write's cycle keeps the old value
    for offset in MEETING_OFFSETS:
        await env.configure(enable=True, force_raw=False, row_len=16)
        start = len(env.scoreboard.decoded)
        await header_meets_write(env, pe.REG_ROW_LEN, 40, offset, samples)
        got = [packet.row_len for packet in decoded_since(env, start)]
        want = [40 if offset > 0 else 16]
        check(env, got == want, f"ROW_LEN written {offset:+d} cycles from the header: packets carry {got}, expected {want}")
        env.log.info(f"modes: ROW_LEN 16 -> 40 at offset {offset:+d}: packet ROW_LEN {got}")

    # FORCE_RAW on and off
    for old, new in ((0, 1), (1, 0)):
        for offset in MEETING_OFFSETS:
            await env.configure(enable=True, force_raw=bool(old), row_len=16)
            start = len(env.scoreboard.decoded)
            await header_meets_write(env, pe.REG_CTRL, pe.CTRL_ENABLE | new * pe.CTRL_FORCE_RAW, offset, samples)
            packets = decoded_since(env, start)
            raw = [all(option == dec.OPT_RAW for option in packet.options) for packet in packets]
            want = [bool(new if offset > 0 else old)]
            check(env, raw == want, f"FORCE_RAW {old} -> {new} at offset {offset:+d}: every block RAW {raw}, expected {want}")
            env.log.info(f"modes: FORCE_RAW {old} -> {new} at offset {offset:+d}: all RAW {raw}")

    # ENABLE cleared and set
    for old, new in ((1, 0), (0, 1)):
        for offset in MEETING_OFFSETS:
            await env.configure(enable=bool(old), force_raw=False, row_len=16)
            before = len(env.sink.packets)
            await header_meets_write(env, pe.REG_CTRL, new * pe.CTRL_ENABLE, offset, samples)
            got = len(env.sink.packets) - before
            want = new if offset > 0 else old
            check(env, got == want, f"ENABLE {old} -> {new} at offset {offset:+d}: {got} packets, expected {want}")
            env.log.info(f"modes: ENABLE {old} -> {new} at offset {offset:+d}: {got} packets")
    await env.finish()


# ROW_LEN changes


@cocotb.test()
async def row_len_changes(dut):
    """ROW_LEN changed between views and written mid-view, with the geometry taken from the packets alone."""
    env = await started(dut)
    await env.configure(enable=True)
    lengths = [2, 128, env.max_row_len, 7, env.max_row_len - 1, 3, 16, 100]

    # Between views
    start = len(env.scoreboard.decoded)
    for number, row_len in enumerate(lengths):
        await env.configure(row_len=row_len)
        count = 3 * row_len + number
        env.send_view(env.next_header(), samples_for(env, f"between{number}", count, row_len), number + 1)
        await env.wait_idle()
    got = [packet.row_len for packet in decoded_since(env, start)]
    check(env, got == lengths, f"packets carry ROW_LEN {got}, expected {lengths}")
    env.log.info(f"modes: {len(lengths)} views with ROW_LEN {lengths} decoded from their packets")

    # Mid-view: each write lands among the samples of an open view, which keeps its value
    env.set_gaps(pe.GapPattern("random", seed=f"{env.seed}/gaps", probability=0.5))
    start = len(env.scoreboard.decoded)
    expected = []
    current = env.config["row_len"]
    for number, row_len in enumerate((5, 64, 2, env.max_row_len, 31)):
        env.send_view(env.next_header(), samples_for(env, f"mid{number}", 200, current), 0x100 + number)
        await ClockCycles(dut.clk, 60)
        check(env, env.framing.open is not None, f"mid-view write {number}: the view is not open")
        await env.configure(row_len=row_len)
        expected.append(current)
        current = row_len
        await env.wait_idle()
    env.send_view(env.next_header(), samples_for(env, "after", 50, current), 0x200)
    expected.append(current)
    await env.wait_idle()
    got = [packet.row_len for packet in decoded_since(env, start)]
    check(env, got == expected, f"mid-view writes: packets carry ROW_LEN {got}, expected {expected}")
    env.log.info(f"modes: ROW_LEN written mid-view, packets carry {got}")
    await env.finish()


# Enable


@cocotb.test()
async def enable_mid_view(dut):
    """ENABLE cleared and set inside views: whole packets only, dropped views counted and taken at full rate."""
    env = await started(dut)
    await env.configure(enable=True)
    env.set_gaps(pe.GapPattern("random", seed=f"{env.seed}/gaps", probability=0.3))

    # Clear ENABLE inside a compressed view: it still gives its whole packet
    env.send_view(env.next_header(), samples_for(env, "kept", 300), 0xA1)
    await ClockCycles(dut.clk, 100)
    check(env, env.framing.open is not None and not env.framing.open.dropped, "no compressed view open at the write")
    await env.configure(enable=False)
    await env.wait_idle()
    check(env, len(env.sink.packets) == 1, f"{len(env.sink.packets)} packets after clearing ENABLE mid-view, expected 1")

    # Dropped views, back to back with no gaps: every beat taken in consecutive cycles
    env.set_gaps(pe.GapPattern("none"))
    first = len(env.accept_cycles)
    stalls = env.source.stalls
    sizes = (0, 1, 17, 256, 5)
    for number, count in enumerate(sizes):
        env.send_view(env.next_header(), samples_for(env, f"dropped{number}", count), 0xB0 + number)
    await env.wait_idle()
    cycles = beats_of(env, first)
    steps = set(np.diff(cycles).tolist())
    check(env, len(cycles) == sum(sizes) + 2 * len(sizes), f"{len(cycles)} beats of dropped views taken")
    check(env, steps <= {1}, f"dropped views not taken at the full rate: cycle steps {sorted(steps)}")
    check(env, env.source.stalls == stalls, f"{env.source.stalls - stalls} input stall cycles during dropped views")
    check(env, len(env.sink.packets) == 1, "a dropped view gave a packet")

    # Set ENABLE inside a dropped view: it stays dropped, and the next view is compressed
    env.set_gaps(pe.GapPattern("random", seed=f"{env.seed}/gaps2", probability=0.3))
    env.send_view(env.next_header(), samples_for(env, "dropped_long", 300), 0xC1)
    await ClockCycles(dut.clk, 100)
    check(env, env.framing.open is not None and env.framing.open.dropped, "no dropped view open at the write")
    await env.configure(enable=True)
    env.send_view(env.next_header(), samples_for(env, "next", 64), 0xC2)
    await env.wait_idle()
    check(env, len(env.sink.packets) == 2, f"{len(env.sink.packets)} packets, expected 2 (the view after the dropped one)")
    check(env, env.sink.packets[-1].words[0] & 0xFFFFFFFF == env.framing.closed[-1].header, "last packet is not the view after the dropped one")

    # A header closing a dropped view: NO_TRAILER counted, still no packet
    await env.configure(enable=False)
    env.send_view(env.next_header(), samples_for(env, "dropped_open", 20), None)
    await env.configure(enable=True)
    env.send_view(env.next_header(), samples_for(env, "closer", 20), 0xC3)
    await env.wait_idle()
    check(env, len(env.sink.packets) == 3, f"{len(env.sink.packets)} packets after a header closed a dropped view")
    values = await env.check_counters()
    check(env, values[pe.EV["VIEW_DROPPED"]] == len(sizes) + 2, f"VIEW_DROPPED {values[pe.EV['VIEW_DROPPED']]}")
    check(env, values[pe.EV["NO_TRAILER"]] == 1, f"NO_TRAILER {values[pe.EV['NO_TRAILER']]}")
    await env.finish()


# Headers that close an open view


async def closing_headers(env: PcEnv, stall: bool) -> None:
    await env.configure(enable=True)
    sizes = (0, 1, 15, 16, 17, 40, 2)
    first = len(env.accept_cycles)
    env.source.record_stalls = True
    if stall:
        env.sink.hold(env.cycle + STALL_CYCLES)

    # Each view but the last is closed by the next header
    for number, count in enumerate(sizes):
        trailer = 0x7000 + number if number == len(sizes) - 1 else None
        env.send_view(env.next_header(), samples_for(env, f"closed{number}", count), trailer)
    await env.wait_idle(timeout=STALL_CYCLES + 50_000)

    # Input ready is low for at least one cycle after each closing header's handshake
    cycles = env.accept_cycles[first:]
    kinds = env.accept_kinds[first:]
    closing = [index for index in range(1, len(cycles)) if kinds[index] == "header"]
    check(env, len(closing) == len(sizes) - 1, f"{len(closing)} closing headers taken, expected {len(sizes) - 1}")
    for index in closing:
        stalls = [cycle - cycles[index] for cycle in env.source.stall_cycles if abs(cycle - cycles[index]) < 4]
        check(
            env,
            cycles[index + 1] - cycles[index] >= 2,
            f"the beat after a closing header taken {cycles[index + 1] - cycles[index]} cycle after it "
            f"(input stalls at {stalls} cycles from the header's handshake)",
        )

    # The closed views are unterminated with a zero trailer word
    packets = env.sink.packets[-len(sizes) :]
    check(env, len(packets) == len(sizes), f"{len(packets)} packets for {len(sizes)} views")
    for number, packet in enumerate(packets[:-1]):
        decoded = dec.decode_packet(packet.words)
        check(env, decoded.unterminated and packet.words[-1] >> 32 == 0, f"view {number} closed by a header: UNTERMINATED {decoded.unterminated}, trailer {packet.words[-1] >> 32:#x}")
    if stall:
        held = [packet.first_cycle for packet in packets]
        check(env, min(held) > env.sink.hold_until, "a packet left while the output was held")
    env.log.info(f"modes: {len(sizes) - 1} views closed by headers{' under a stall of ' + str(STALL_CYCLES) + ' cycles' if stall else ''}")


@cocotb.test()
async def closing_header_ready(dut):
    """Headers that close open views of several sizes, the output always ready."""
    env = await started(dut)
    await closing_headers(env, stall=False)
    await env.finish()


@cocotb.test()
async def closing_header_stalled(dut):
    """Headers that close open views while the output is held low for thousands of cycles."""
    env = await started(dut)
    await closing_headers(env, stall=True)
    env.set_ready(ReadyPattern("random", seed=f"{env.seed}/ready", probability=0.5))
    await closing_headers(env, stall=False)
    await env.finish()


# Orphans


@cocotb.test()
async def orphan_beats(dut):
    """Samples and trailers outside a view, before any header and between views, are dropped and counted."""
    env = await started(dut)
    await env.configure(enable=True)

    # Before any header, then between views, then between a dropped and a compressed view
    env.send(*orphans(3))
    env.send([0xAAAA0001], [0], [1])
    env.send_view(env.next_header(), samples_for(env, "first", 33), 0x1)
    env.send([0xAAAA0002, 0x5, 0xAAAA0003], [0, 0, 0], [1, 0, 1])
    env.send_view(env.next_header(), samples_for(env, "second", 16), 0x2)
    await env.wait_idle()
    await env.configure(enable=False)
    env.send_view(env.next_header(), samples_for(env, "dropped", 8), 0x3)
    env.send(*orphans(2))
    await env.wait_idle()
    await env.configure(enable=True)
    env.send_view(env.next_header(), samples_for(env, "third", 0), 0x4)
    await env.wait_idle()
    values = await env.check_counters()
    check(env, values[pe.EV["ORPHAN"]] == 9, f"ORPHAN {values[pe.EV['ORPHAN']]}, expected 9")
    check(env, len(env.sink.packets) == 3, f"{len(env.sink.packets)} packets, expected 3")
    await env.finish()


# Sample limit


@cocotb.test()
async def sample_limit(dut):
    """A view of 65,535 samples closes normally, and one of 65,536 closes as LONG and OVERLONG with its extra sample and trailer as orphans."""
    env = await started(dut)
    await env.configure(enable=True)
    limit = pe.MAX_VIEW_SAMPLES

    # Exactly at the limit
    samples = pc_data.flat(f"{env.seed}/at_limit", limit)
    env.log.info(f"modes: a view of {limit} samples")
    env.send_view(env.next_header(), samples, 0x1111)
    await env.wait_idle(timeout=300_000)
    at_limit = env.scoreboard.decoded[-1]
    check(env, (at_limit.count, at_limit.unterminated, at_limit.overlong) == (limit, False, False), f"view of {limit} samples: SAMPLES {at_limit.count}, UNTERMINATED {at_limit.unterminated}, OVERLONG {at_limit.overlong}")

    # One past it, with the output held as the limit is reached
    samples = pc_data.dark(f"{env.seed}/past_limit", limit + 1)
    first = len(env.accept_cycles)
    env.source.record_stalls = True
    env.log.info(f"modes: a view of {limit + 1} samples, the output held at the limit")
    env.send_view(env.next_header(), samples, 0x2222)
    while len(env.accept_cycles) - first < limit - 200:
        await ClockCycles(dut.clk, 64)
    env.sink.hold(env.cycle + LIMIT_HOLD_CYCLES)
    await env.wait_idle(timeout=300_000)
    past = env.scoreboard.decoded[-1]
    check(env, (past.count, past.unterminated, past.overlong) == (limit, True, True), f"view of {limit + 1} samples: SAMPLES {past.count}, UNTERMINATED {past.unterminated}, OVERLONG {past.overlong}")
    check(env, env.sink.packets[-1].words[-1] >> 32 == 0, "overlong view's TRAILER field not 0")

    # Input ready is low for at least one cycle after the extra sample's handshake
    cycles = env.accept_cycles[first:]
    check(env, len(cycles) == limit + 3, f"{len(cycles)} beats taken, expected {limit + 3}")
    extra = cycles[limit + 1]
    stalls = [cycle - extra for cycle in env.source.stall_cycles if abs(cycle - extra) < 4]
    check(
        env,
        cycles[limit + 2] - extra >= 2,
        f"the trailer after the sample past the limit was taken {cycles[limit + 2] - extra} cycle after it "
        f"(input stalls at {stalls} cycles from its handshake)",
    )
    values = await env.check_counters()
    for name, want in (("LONG", 1), ("ORPHAN", 2), ("NO_TRAILER", 0), ("PACKET_OUT", 2)):
        check(env, values[pe.EV[name]] == want, f"{name} {values[pe.EV[name]]}, expected {want}")
    await env.finish()


# The largest residual


@cocotb.test()
async def largest_residual(dut):
    """Views that open with -2^23, whose residual 2^24 - 1 is the largest, coded as RAW or as an escape."""
    env = await started(dut)
    await env.configure(enable=True, row_len=16)
    sizes = (1, 16, 33)

    # The first sample predicts 0, and the extremes that follow differ by one modulo 2^24
    for count in sizes:
        samples = pc_data.alternating(f"{env.seed}/extremes{count}", count + 1, 16)[1:]
        env.send_view(env.next_header(), samples, 0x3000 + count)
    await env.wait_idle()
    for count, packet in zip(sizes, env.scoreboard.decoded[-len(sizes) :]):
        first = packet.samples[0] & pe.VALUE_MASK
        check(env, first == 1 << 23, f"view of {count}: first sample {first:#08x}, expected 0x800000")
        coded = packet.options[0] == dec.OPT_RAW or 0 in packet.escapes
        check(env, coded, f"view of {count}: first block option {packet.options[0]}, escapes {packet.escapes[:4]}")
    env.log.info(f"modes: {len(sizes)} views opened with -2^23")
    await env.finish()


# Every output word held


@cocotb.test()
async def headers_fill_every_credit(dut):
    """Headers of empty views with the output held take every output word, and ROW_LEN written as the last one is taken reaches only later headers."""
    env = await started(dut)
    await env.configure(enable=True)
    hold = env.cycle + STALL_CYCLES
    env.sink.hold(hold)
    first = len(env.accept_cycles)

    # A header takes one word, and a header that closes an empty view takes three more for
    # the view's END and final words, so 1 + 29 x 3 words fill the 88
    filling = (OUTPUT_WORDS - 1) // 3 + 1
    for _ in range(filling + 2):
        env.send_view(env.next_header(), [], None)

    # Write ROW_LEN in the cycle the last header that fits is taken
    while len(env.accept_cycles) - first < filling and env.cycle < hold - 100:
        await FallingEdge(dut.clk)
    await env.write(pe.REG_ROW_LEN, 64)
    await ClockCycles(dut.clk, FILL_SETTLE_CYCLES)
    taken = len(env.accept_cycles) - first
    check(env, taken == filling, f"{taken} headers taken with the output held, expected {filling}")
    check(env, env.cycle < hold, "the output hold ended before the input was counted")

    # The last header taken keeps the old ROW_LEN, the ones after it take the new one
    env.send([0x7E7E], [0], [1])
    await env.wait_idle(timeout=STALL_CYCLES + 50_000)
    row_lens = [packet.row_len for packet in env.scoreboard.decoded[filling - 2 :]]
    check(env, row_lens == [128, 128, 64, 64], f"ROW_LEN of the last four packets {row_lens}, expected [128, 128, 64, 64]")
    check(env, min(packet.first_cycle for packet in env.sink.packets) > hold, "a packet left while the output was held")
    env.log.info(f"modes: {taken} headers fill {OUTPUT_WORDS} output words, {len(env.sink.packets)} packets")
    await env.finish()


# pytest entry points


def _run(case: str, seed: str) -> None:
    run_test(PC, MODULE, case, seed=seed)


def test_config_meets_header():
    _run("config_meets_header", "pc_modes_meeting")


def test_row_len_changes():
    _run("row_len_changes", "pc_modes_row_len")


def test_enable_mid_view():
    _run("enable_mid_view", "pc_modes_enable")


def test_closing_header_ready():
    _run("closing_header_ready", "pc_modes_closing_ready")


def test_closing_header_stalled():
    _run("closing_header_stalled", "pc_modes_closing_stalled")


def test_orphan_beats():
    _run("orphan_beats", "pc_modes_orphans")


def test_sample_limit():
    _run("sample_limit", "pc_modes_limit")


def test_largest_residual():
    _run("largest_residual", "pc_modes_largest")


def test_headers_fill_every_credit():
    _run("headers_fill_every_credit", "pc_modes_fill")
