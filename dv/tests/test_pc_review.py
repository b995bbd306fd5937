"""Compressor plan review cases."""

from __future__ import annotations

from pathlib import Path

import cocotb
import numpy as np

from model import vhc_pc_decoder as dec
from tb import pc_env as pe
from tb.pc_env import GapPattern, PcEnv, ReadyPattern
from tb.runner import SimConfig, run_test
from tests.cases import pc_data
from test_pc_regs import check

MODULE = Path(__file__).stem
PC = SimConfig(build="pc")
LATENCY_LIMIT = 100
LATE_TRAILER_CYCLES = (1000, 2500, 4000)
STALL_VIEWS = 360
SMALL_VIEWS = 600


async def started(dut, **options) -> PcEnv:
    env = PcEnv(dut, **options)
    await env.start()
    env.log.info(f"review: seed {env.seed}")
    return env


def trailer_word(env: PcEnv) -> int:
    return int(env.rng.integers(0, 1 << 32))


def small_view(env: PcEnv, name: str, count: int) -> np.ndarray:
    """Samples that leave many bits in the packer: large residuals and changing side fields."""
    return pc_data.white_noise(f"{env.seed}/{name}", count)


def report_options(env: PcEnv) -> None:
    options = ", ".join(f"{dec.option_name(option)}={count}" for option, count in sorted(env.scoreboard.options.items()))
    env.log.info(f"review: options seen: {options}; {env.scoreboard.short_blocks} short blocks")


# C1: blocks whose samples arrive with gaps, and last blocks that close late


@cocotb.test()
async def c1_gaps_and_late_trailers(dut):
    """Random input gaps, trailers thousands of cycles late, last blocks of 1 to 15 samples, and a last view with no input after it."""
    env = await started(dut, gaps=GapPattern("random", seed="c1_gaps", probability=0.35))
    await env.configure(enable=True)
    classes = ("phantom", "white_noise", "escapes", "sparse_sides", "constant")

    # Every short last block, each view with its own gaps
    for short in range(1, 16):
        count = 16 * (short % 4) + short
        name = classes[short % len(classes)]
        samples = pc_data.DATA_CLASSES[name](f"{env.seed}/c1_{short}", count, 128)
        delay = LATE_TRAILER_CYCLES[short % 3] if short % 4 == 0 else int(env.rng.integers(0, 40))
        env.send_view(env.next_header(), samples, trailer_word(env), trailer_delay=delay)
    await env.wait_idle()
    env.log.info("review: views with short last blocks of 1 to 15 samples done")

    # Bursts with long pauses, full blocks only
    env.set_gaps(GapPattern("burst", seed="c1_bursts", burst_min=3, burst_max=20, gap_min=1, gap_max=300))
    for number in range(4):
        samples = pc_data.phantom(f"{env.seed}/c1_burst{number}", 64 + 16 * number)
        env.send_view(env.next_header(), samples, trailer_word(env), trailer_delay=LATE_TRAILER_CYCLES[number % 3])
    await env.wait_idle()

    # The last view of the run: a short last block, a late trailer, then nothing
    env.set_gaps(GapPattern("random", seed="c1_last", probability=0.5))
    samples = pc_data.phantom(f"{env.seed}/c1_last", 16 * 5 + 7)
    env.send_view(env.next_header(), samples, trailer_word(env), trailer_delay=LATE_TRAILER_CYCLES[-1])
    await env.finish()

    latencies = env.latencies()
    env.log.info(f"review: trailer to final word: worst {latencies.max()} cycles over {latencies.size} views")
    assert latencies.max() <= LATENCY_LIMIT, f"a final word left {latencies.max()} cycles after its trailer"
    report_options(env)


# C2: long output stalls with tiny, constant and unterminated views


@cocotb.test()
async def c2_long_stalls(dut):
    """Output stalls of thousands of cycles with views of 0, 1 and 2 samples, constant views and unterminated views."""
    env = await started(dut, ready=ReadyPattern("stall", seed="c2_ready", ready_min=50, ready_max=600, stall_min=2000, stall_max=5000))
    await env.configure(enable=True)
    rng = env.rng
    kinds = ("tiny", "constant", "unterminated")
    for number in range(STALL_VIEWS):
        kind = kinds[number % 3]
        count = int(rng.integers(0, 3))
        if kind == "tiny":
            env.send_view(env.next_header(), small_view(env, f"c2_{number}", count), trailer_word(env))
        elif kind == "constant":
            samples = pc_data.constant("c2", 16 * count + int(rng.integers(0, 2)), value=int(rng.integers(-100, 100)), side=number % 256)
            env.send_view(env.next_header(), samples, trailer_word(env))
        else:
            env.send_view(env.next_header(), small_view(env, f"c2_{number}", count), None)
    env.send_view(env.next_header(), [], trailer_word(env))
    await env.finish()
    stalls = env.input_stalls()
    env.log.info(f"review: {STALL_VIEWS + 1} views through stalls of 2,000 to 5,000 cycles, {stalls} input stall cycles")
    assert stalls > 2000, f"only {stalls} input stall cycles: the stalls never filled the output buffer"
    report_options(env)


# C3: back-to-back views of 0 and 1 samples


async def small_views_back_to_back(env: PcEnv, label: str) -> None:
    rng = env.rng
    for number in range(SMALL_VIEWS):
        count = int(rng.integers(0, 2))
        trailer = None if rng.random() < 0.2 else trailer_word(env)
        env.send_view(env.next_header(), small_view(env, f"c3_{label}{number}", count), trailer)
    env.send_view(env.next_header(), small_view(env, f"c3_{label}_end", 1), trailer_word(env))
    await env.wait_idle()
    env.log.info(f"review: {SMALL_VIEWS + 1} views of 0 and 1 samples back to back, output {label}")


@cocotb.test()
async def c3_back_to_back_small_views(dut):
    """Views of 0 and 1 samples back to back with the output always ready, stalled at random, and held."""
    env = await started(dut)
    await env.configure(enable=True)
    await small_views_back_to_back(env, "ready")
    env.set_ready(ReadyPattern("random", seed="c3_random", probability=0.1))
    await small_views_back_to_back(env, "random")
    env.set_ready(ReadyPattern("stall", seed="c3_stall", ready_min=20, ready_max=200, stall_min=200, stall_max=800))
    await small_views_back_to_back(env, "stalled")
    await env.finish()
    four_words = sum(1 for packet in env.sink.packets if len(packet.words) == 4)
    env.log.info(f"review: {four_words} packets of one sample took two payload words")
    assert four_words > 0, "no view made two payload words"


# C4: geometry from the packet alone


@cocotb.test()
async def c4_row_len_from_packets(dut):
    """ROW_LEN changed between views and written mid-view, and the decoder given nothing but the packets."""
    env = await started(dut, gaps=GapPattern("random", seed="c4_gaps", probability=0.2))
    await env.configure(enable=True)
    lengths = [2, 128, env.max_row_len, 3, 77, env.max_row_len - 1, 128, 16]
    sent = []

    # Between views, and mid-view with the new value for the next header
    for number, row_len in enumerate(lengths):
        await env.configure(row_len=row_len)
        samples = pc_data.phantom(f"{env.seed}/c4_{number}", 2 * row_len + 40, row_len)
        env.send_view(env.next_header(), samples, trailer_word(env))
        sent.append(row_len)
        if number % 2:
            await env.configure(row_len=lengths[(number + 3) % len(lengths)])
        await env.wait_idle()
    await env.finish()

    # Decode each packet from its words alone
    packets = [packet.words for packet in env.sink.packets]
    views = env.framing.closed
    check(env, len(packets) == len(views), f"{len(packets)} packets for {len(views)} views")
    mispredicted = 0
    for number, (words, view) in enumerate(zip(packets, views)):
        decoded = dec.decode_packet(words)
        check(env, decoded.row_len == view.row_len, f"packet {number}: ROW_LEN {decoded.row_len}, view {view.row_len}")
        check(env, np.array_equal(decoded.samples, np.array(view.samples, dtype=np.uint32)), f"packet {number}: samples differ")

        # The same bits read with another geometry give other samples, so the field matters
        other = 2 if view.row_len != 2 else 3
        forged = dec.seal([words[0] & ~(0xFFF << 32) | other << 32] + words[1:])
        if not np.array_equal(dec.decode_packet(forged).samples, decoded.samples):
            mispredicted += 1
    env.log.info(f"review: {len(packets)} packets decoded alone with ROW_LEN {[dec.decode_packet(w).row_len for w in packets]}")
    check(env, mispredicted == len(packets), f"only {mispredicted} of {len(packets)} packets decode differently with another ROW_LEN")
    errors = env.scoreboard.errors
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# C5: the CRC covers the whole packet


@cocotb.test()
async def c5_every_bit_flipped(dut):
    """Every bit of every word of packets from the block flipped in turn: the CRC check fails each time."""
    env = await started(dut)
    await env.configure(enable=True)
    env.send_view(env.next_header(), [], 0xFFFFFFFF)
    env.send_view(env.next_header(), small_view(env, "c5_one", 1), 0x80000001)
    env.send_view(env.next_header(), pc_data.phantom(f"{env.seed}/c5_phantom", 100), trailer_word(env))
    env.send_view(env.next_header(), small_view(env, "c5_open", 5), None)
    env.send_view(env.next_header(), pc_data.escapes(f"{env.seed}/c5_escapes", 40, positions=(3, 9)), trailer_word(env))
    await env.finish()

    flips = 0
    failures = []
    for number, packet in enumerate(env.sink.packets):
        words = packet.words
        for index in range(len(words)):
            for bit in range(64):
                bad = list(words)
                bad[index] ^= 1 << bit
                flips += 1
                crc_ok = dec.packet_crc(bad[0], bad[1:-1], bad[-1] >> 32) == bad[-1] & 0xFFFFFFFF
                try:
                    dec.decode_packet(bad)
                    decoded = True
                except dec.DecodeError:
                    decoded = False
                if crc_ok or decoded:
                    failures.append(f"packet {number} word {index} bit {bit}: CRC check {'passes' if crc_ok else 'fails'}, decode {'passes' if decoded else 'fails'}")
    for failure in failures[:10]:
        env.log.info(f"review: {failure}")
    sizes = [len(packet.words) for packet in env.sink.packets]
    env.log.info(f"review: {flips} single-bit flips over packets of {sizes} words, {len(failures)} undetected")
    assert not failures, f"{len(failures)} flipped packets pass, first: {failures[0]}"


# pytest entry points


def test_c1_gaps_and_late_trailers():
    run_test(PC, MODULE, "c1_gaps_and_late_trailers", seed="pc_review_c1")


def test_c2_long_stalls():
    run_test(PC, MODULE, "c2_long_stalls", seed="pc_review_c2")


def test_c3_back_to_back_small_views():
    run_test(PC, MODULE, "c3_back_to_back_small_views", seed="pc_review_c3")


def test_c4_row_len_from_packets():
    run_test(PC, MODULE, "c4_row_len_from_packets", seed="pc_review_c4")


def test_c5_every_bit_flipped():
    run_test(PC, MODULE, "c5_every_bit_flipped", seed="pc_review_c5")
