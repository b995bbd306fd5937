"""Compressor stream tests against the model."""

from __future__ import annotations

import json
import os
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from model import vhc_pc_decoder as dec
from tb.pc_env import GapPattern, PcEnv, ReadyPattern, sample_words
from tb.runner import SimConfig, run_test
from tests.cases import pc_data

MODULE = Path(__file__).stem
PC = SimConfig(build="pc")
PC_WIDEST = SimConfig(build="pc", name="pc_row4095", parameters={"MAX_ROW_LEN": 4095})

ROW_LEN = 128
CLASS_VIEW_SIZES = (1, 16, 200, 333, 512)
RATIO_VIEWS = 4
RATIO_VIEW_SAMPLES = 2048
THROUGHPUT_BEATS = 40_000
THROUGHPUT_MAX_VIEW = 600
LATENCY_LIMIT = 100
LATENCY_VIEWS = 240
LATENCY_NOISE_VIEWS = 40
DELAYED_EVERY = 40
STALL_ROUNDS = 4
STALL_CYCLES = 3000
STALL_VIEWS = 30
TRAILER_DELAY = 3000
TINY_VIEWS = 200
MIXED_ROUNDS = 6
MIXED_VIEWS = 12
MIXED_MAX_VIEW = 700
SIZES = (0, 1, 15, 16, 17, 32_768)
RESULTS_FILE = "pc_stream_results.json"

# Rice 23 never wins: with every m below 2^23 Rice 22 costs no more, and any larger m makes
# Rice 23 dearer than RAW.
REACHABLE_OPTIONS = set(range(dec.NUM_RICE - 1)) | {dec.OPT_RAW, dec.OPT_ZERO}


def named(part: str) -> str:
    """A seed name for one part of the run, taken from the run's own seed."""
    return f"{os.environ.get('VHC_SEED_NAME', 'default')}/{part}"


async def started(dut, gaps: GapPattern | None = None, ready: ReadyPattern | None = None, **options) -> PcEnv:
    env = PcEnv(dut, gaps=gaps, ready=ready, **options)
    await env.start()
    return env


def class_samples(env: PcEnv, class_name: str, number: int, count: int, row_len: int = ROW_LEN) -> np.ndarray:
    generator = pc_data.DATA_CLASSES[class_name]
    name = f"{env.seed}/{class_name}/{number}"
    if class_name == "escapes":
        return generator(name, count, row_len, positions=(number % pc_data.BLOCK_LEN,))
    return generator(name, count, row_len)


def random_trailer(env: PcEnv) -> int:
    return int(env.rng.integers(0, 1 << 32))


def save_results(key: str, value) -> None:
    """Add a figure to the results file in the run folder."""
    path = Path.cwd() / RESULTS_FILE
    results = json.loads(path.read_text()) if path.is_file() else {}
    results[key] = value
    path.write_text(json.dumps(results, indent=2) + "\n")


def residual_samples(residuals, row_len: int = ROW_LEN) -> np.ndarray:
    return pc_data.pack(pc_data.values_from_residuals(residuals, row_len), 0)


def residual_of(mapped: int) -> int:
    return -((mapped + 1) >> 1) if mapped & 1 else mapped >> 1


# Data classes


async def run_classes(dut, ready: ReadyPattern, gaps: GapPattern) -> None:
    env = await started(dut, gaps=gaps, ready=ready)
    await env.configure(enable=True)
    for class_name in pc_data.DATA_CLASSES:
        env.log.info(f"stream: class {class_name}, views of {CLASS_VIEW_SIZES} samples")
        for number, count in enumerate(CLASS_VIEW_SIZES):
            env.send_view(env.next_header(), class_samples(env, class_name, number, count), random_trailer(env))
        await env.wait_idle()
    await env.finish()
    env.log.info(f"stream: {env.scoreboard.checked} packets over every data class")
    assert env.scoreboard.checked == len(pc_data.DATA_CLASSES) * len(CLASS_VIEW_SIZES)


@cocotb.test()
async def stream_classes_ready(dut):
    """Every data class with the output always ready."""
    await run_classes(dut, ReadyPattern("always"), GapPattern("random", seed=named("classes_gaps"), probability=0.2))


@cocotb.test()
async def stream_classes_stalls(dut):
    """Every data class with the output ready low in 10% of cycles."""
    ready = ReadyPattern("random", seed=named("classes_ready"), probability=0.1)
    await run_classes(dut, ready, GapPattern("burst", seed=named("classes_bursts")))


@cocotb.test()
async def stream_compression(dut):
    """Compression ratio of each data class."""
    env = await started(dut)
    await env.configure(enable=True)
    figures = {}
    for class_name in pc_data.DATA_CLASSES:
        before = env.totals()
        for number in range(RATIO_VIEWS):
            samples = class_samples(env, class_name, number, RATIO_VIEW_SAMPLES)
            env.send_view(env.next_header(), samples, random_trailer(env))
        await env.wait_idle()
        figures[class_name] = env.compression(before)
        result = figures[class_name]
        env.log.info(
            f"stream: {class_name}: {result['ratio']:.3f} bits out per bit in, "
            f"{result['bits_per_sample']:.2f} payload bits a sample over {result['samples']} samples"
        )
        assert result["packets"] == RATIO_VIEWS
    await env.finish()
    save_results("compression", figures)


# Throughput, stalls and latency


def throughput_sizes(env: PcEnv) -> list[int]:
    """View sizes of 16 samples and more, the smallest sizes included, up to THROUGHPUT_BEATS beats."""
    sizes = [16, 17, 31, 32, 16, 16, 47]
    total = sum(sizes) + 2 * len(sizes)
    while total < THROUGHPUT_BEATS:
        size = int(env.rng.integers(16, THROUGHPUT_MAX_VIEW + 1))
        sizes.append(size)
        total += size + 2
    return sizes


async def run_throughput(dut, class_name: str) -> None:
    ready = ReadyPattern("random", seed=named(f"throughput_{class_name}_ready"), probability=0.1)
    env = await started(dut, gaps=GapPattern("none"), ready=ready)
    await env.configure(enable=True)
    sizes = throughput_sizes(env)
    for number, count in enumerate(sizes):
        env.send_view(env.next_header(), class_samples(env, class_name, number, count), random_trailer(env))
    beats = sum(sizes) + 2 * len(sizes)
    env.log.info(f"stream: {len(sizes)} {class_name} views, {beats} beats offered in every cycle")
    first = env.cycle
    await env.wait_idle()
    await env.finish()

    sink = env.sink
    low_share = 1 - sink.ready_cycles / max(1, env.cycle - first)
    env.log.info(
        f"stream: throughput: {env.source.accepted} beats accepted in {env.source.offered_cycles} offered cycles, "
        f"input ready low in {env.input_stalls()} of them, output ready low in {100 * low_share:.1f}% of cycles"
    )
    save_results(f"throughput_{class_name}", {"beats": env.source.accepted, "input_stalls": env.input_stalls()})
    assert env.source.accepted == beats
    assert env.input_stalls() == 0, f"input ready was low in {env.input_stalls()} cycles with tvalid high"


@cocotb.test()
async def stream_throughput_phantom(dut):
    """Phantom views offered every cycle, output ready low 10% at random: input ready never low."""
    await run_throughput(dut, "phantom")


@cocotb.test()
async def stream_throughput_white_noise(dut):
    """Full-range white noise with random side fields at the full rate: input ready never low."""
    await run_throughput(dut, "white_noise")


@cocotb.test()
async def stream_long_stalls(dut):
    """Output stalls of thousands of cycles: input ready goes low and nothing is lost."""
    ready = ReadyPattern("stall", seed=named("long_stalls"), ready_min=100, ready_max=1500, stall_min=2000, stall_max=6000)
    env = await started(dut, gaps=GapPattern("none"), ready=ready, hang_cycles=20_000)
    await env.configure(enable=True)
    sizes = (0, 1, 2, 0, 17, 300, 1, 0, 64, 2)
    rounds = 10
    for round_number in range(rounds):
        for number, count in enumerate(sizes):
            class_name = "white_noise" if number % 2 else "constant"
            samples = class_samples(env, class_name, 10 * round_number + number, count)
            # Leave every fourth view open, so the next header closes it
            trailer = None if number % 4 == 3 else random_trailer(env)
            env.send_view(env.next_header(), samples, trailer)
    env.send_view(env.next_header(), [], 0)

    # Start with a stall, so the input certainly meets a full output buffer
    env.sink.hold(env.cycle + 5000)
    await env.finish()
    env.log.info(f"stream: long stalls: input ready low in {env.input_stalls()} cycles with tvalid high")
    assert env.input_stalls() > 4000, "the output stall never reached the input"
    assert env.framing.events["NO_TRAILER"] == 2 * rounds


@cocotb.test()
async def stream_latency(dut):
    """Final word within 100 cycles of the trailer's handshake with the output ready."""
    env = await started(dut, gaps=GapPattern("random", seed=named("latency_gaps"), probability=0.3))
    await env.configure(enable=True)

    # Views of every class and size, some with the trailer thousands of cycles after the last
    # sample and a short last block of 1 to 15 samples
    names = list(pc_data.DATA_CLASSES)
    for number in range(LATENCY_VIEWS):
        delay = 0
        count = int(env.rng.integers(0, 200))
        if number % DELAYED_EVERY == 7:
            delayed = number // DELAYED_EVERY
            delay = TRAILER_DELAY
            count = 16 * delayed + 1 + (3 * delayed) % 15
        samples = class_samples(env, names[number % len(names)], number, count)
        env.send_view(env.next_header(), samples, random_trailer(env), trailer_delay=delay)
    await env.wait_idle()

    # Then white noise back to back at the full rate, the most bits a trailer can wait behind
    env.set_gaps(GapPattern("none"))
    for number in range(LATENCY_NOISE_VIEWS):
        count = 16 * int(env.rng.integers(1, 8)) + int(env.rng.integers(0, 16))
        env.send_view(env.next_header(), class_samples(env, "white_noise", 1000 + number, count), 0)
    await env.finish()

    latency = env.latencies()
    worst = int(latency.max())
    env.log.info(
        f"stream: latency over {latency.size} views: worst {worst} cycles, mean {latency.mean():.1f}, "
        f"target {LATENCY_LIMIT}"
    )
    save_results("latency", {"views": int(latency.size), "worst": worst, "mean": float(latency.mean())})
    assert latency.size == LATENCY_VIEWS + LATENCY_NOISE_VIEWS
    assert worst <= LATENCY_LIMIT, f"worst latency {worst} cycles"


@cocotb.test()
async def stream_latency_after_stall(dut):
    """Final word within 100 cycles of the trailer's handshake when a long stall ends."""
    env = await started(dut, gaps=GapPattern("none"))
    await env.configure(enable=True)

    # Fill every reservation behind a stall, then measure the trailers taken after it
    windows = []
    for round_number in range(STALL_ROUNDS):
        release = env.cycle + STALL_CYCLES
        env.sink.hold(release)
        for number in range(STALL_VIEWS):
            count = 16 * int(env.rng.integers(1, 4)) + int(env.rng.integers(0, 16))
            samples = class_samples(env, "white_noise", 100 * round_number + number, count)
            env.send_view(env.next_header(), samples, random_trailer(env))
        await env.wait_idle()
        windows.append((release, env.cycle))
        env.log.info(f"stream: stall round {round_number}: {env.scoreboard.checked} packets checked")
    await env.finish()

    # Keep the views whose trailer was taken with the output ready from then on
    latency = env.latencies()
    closings = np.array(env.scoreboard.latency_closings, dtype=np.int64)
    after = np.zeros(closings.size, dtype=bool)
    for release, end in windows:
        after |= (closings > release) & (closings < end)
    measured = latency[after]
    worst = int(measured.max()) if measured.size else -1
    env.log.info(
        f"stream: latency after stalls over {measured.size} views: worst {worst} cycles, target {LATENCY_LIMIT}"
    )
    save_results("latency_after_stall", {"views": int(measured.size), "worst": worst})
    assert measured.size >= STALL_ROUNDS, "no trailer was taken after a stall ended"
    assert worst <= LATENCY_LIMIT, f"worst latency after a stall {worst} cycles"


@cocotb.test()
async def stream_tiny_views(dut):
    """Views of 0 and 1 samples back to back, with the output always ready and then stalling."""
    env = await started(dut)
    await env.configure(enable=True)
    for ready in (ReadyPattern("always"), ReadyPattern("random", seed=named("tiny_ready"), probability=0.3)):
        env.set_ready(ready)
        for number in range(TINY_VIEWS):
            count = int(env.rng.integers(0, 2))
            env.send_view(env.next_header(), class_samples(env, "white_noise", number, count), random_trailer(env))
        await env.wait_idle()
        env.log.info(f"stream: {env.scoreboard.checked} tiny views out, {env.input_stalls()} input stall cycles")
    await env.finish()
    assert env.scoreboard.checked == 2 * TINY_VIEWS


# Geometry and view sizes


@cocotb.test()
async def stream_row_lengths(dut):
    """ROW_LEN 2, 128 and MAX_ROW_LEN, and a change written in mid-view."""
    env = await started(dut, gaps=GapPattern("random", seed=named("rows_gaps"), probability=0.1))
    await env.configure(enable=True)
    row_lengths = (2, 128, env.max_row_len)
    for row_len in row_lengths:
        await env.configure(row_len=row_len)
        env.log.info(f"stream: ROW_LEN {row_len}")
        for number, rows in enumerate((1, 3, 5)):
            count = rows * row_len + number
            for class_name in ("phantom", "random_sides"):
                samples = class_samples(env, class_name, 100 * row_len + number, count, row_len)
                env.send_view(env.next_header(), samples, random_trailer(env))
        await env.wait_idle()

    # Write ROW_LEN while a view streams in: the open view keeps its geometry
    await env.configure(row_len=128)
    header = env.next_header()
    env.send_view(header, class_samples(env, "phantom", 7, 1500, 128), random_trailer(env))
    env.send_view(env.next_header(), class_samples(env, "phantom", 8, 700, 77), random_trailer(env))
    await ClockCycles(dut.clk, 300)
    view = env.framing.open
    assert view is not None and view.header == header and view.row_len == 128, "the write is not in mid-view"
    await env.configure(row_len=77)
    await env.finish()

    seen = {packet.row_len for packet in env.scoreboard.decoded}
    env.log.info(f"stream: row lengths decoded from the packets: {sorted(seen)}")
    assert seen == set(row_lengths) | {77}


@cocotb.test()
async def stream_view_sizes(dut):
    """Views of 0, 1, 15, 16, 17 and 32,768 samples."""
    ready = ReadyPattern("random", seed=named("sizes_ready"), probability=0.1)
    env = await started(dut, gaps=GapPattern("random", seed=named("sizes_gaps"), probability=0.05), ready=ready)
    await env.configure(enable=True)
    for count in SIZES:
        for class_name in ("phantom", "white_noise"):
            env.log.info(f"stream: {class_name} view of {count} samples")
            env.send_view(env.next_header(), class_samples(env, class_name, count, count), random_trailer(env))
    await env.finish()
    counts = sorted(packet.count for packet in env.scoreboard.decoded)
    assert counts == sorted(2 * list(SIZES))


# Options


@cocotb.test()
async def stream_every_option(dut):
    """Blocks built to choose each Rice option, RAW and ZERO, and short blocks."""
    env = await started(dut, ready=ReadyPattern("random", seed=named("options_ready"), probability=0.1))
    await env.configure(enable=True)

    # Give a block one mapped residual, 1 for Rice 0 and 3 * 2^(k-1) for Rice k
    for k in range(dec.NUM_RICE - 1):
        mapped = 1 if k == 0 else 3 << (k - 1)
        env.send_view(env.next_header(), residual_samples([residual_of(mapped)] * 16), random_trailer(env))

    # Make every residual too large for any Rice option to beat RAW, then all zero, then short
    env.send_view(env.next_header(), residual_samples([residual_of((1 << 23) + 5)] * 16), random_trailer(env))
    env.send_view(env.next_header(), sample_words(np.zeros(32)), random_trailer(env))
    env.send_view(env.next_header(), sample_words(np.zeros(5)), random_trailer(env))
    env.send_view(env.next_header(), sample_words(np.arange(21) * 3), random_trailer(env))
    await env.finish()

    chosen = set(env.scoreboard.options)
    env.log.info(f"stream: options chosen: {sorted(dec.option_name(option) for option in chosen)}")
    missing = REACHABLE_OPTIONS - chosen
    assert not missing, f"options never chosen: {sorted(dec.option_name(option) for option in missing)}"
    assert env.scoreboard.short_blocks >= 2


@cocotb.test()
async def stream_force_raw(dut):
    """FORCE_RAW codes every block RAW; clearing it in mid-view applies from the next header."""
    env = await started(dut, gaps=GapPattern("random", seed=named("raw_gaps"), probability=0.1))
    await env.configure(enable=True, force_raw=True)
    for number, class_name in enumerate(("constant", "phantom", "sparse_sides", "white_noise")):
        env.send_view(env.next_header(), class_samples(env, class_name, number, 100 + 37 * number), random_trailer(env))
    header = env.next_header()
    env.send_view(header, class_samples(env, "constant", 9, 600), random_trailer(env))
    env.send_view(env.next_header(), class_samples(env, "constant", 10, 64), random_trailer(env))
    await ClockCycles(dut.clk, 900)
    view = env.framing.open
    assert view is not None and view.header == header and view.force_raw, "the write is not in mid-view"
    await env.configure(force_raw=False)
    await env.finish()

    decoded = env.scoreboard.decoded
    assert all(option == dec.OPT_RAW for packet in decoded[:-1] for option in packet.options)
    assert decoded[-1].options == [dec.OPT_ZERO] * 4, f"last view options {decoded[-1].options}"


@cocotb.test()
async def stream_escapes(dut):
    """An escape in every position of a block."""
    env = await started(dut, ready=ReadyPattern("random", seed=named("escape_ready"), probability=0.1))
    await env.configure(enable=True)
    for position in range(pc_data.BLOCK_LEN):
        samples = pc_data.escapes(f"{env.seed}/{position}", 64, ROW_LEN, positions=(position,))
        env.send_view(env.next_header(), samples, random_trailer(env))
    samples = pc_data.escapes(f"{env.seed}/all", 96, ROW_LEN, positions=(0, 5, 10, 15))
    env.send_view(env.next_header(), samples, random_trailer(env))
    await env.finish()

    positions = env.scoreboard.escape_positions
    env.log.info(f"stream: {env.scoreboard.escapes} escapes, by block position {dict(sorted(positions.items()))}")
    assert set(positions) == set(range(pc_data.BLOCK_LEN))


# Mixed traffic


@cocotb.test()
async def stream_mixed(dut):
    """Random classes, sizes, gaps, stalls, open views and register writes in mid-stream."""
    ready = ReadyPattern("random", seed=named("mixed_ready"), probability=0.25)
    env = await started(dut, gaps=GapPattern("burst", seed=named("mixed_bursts"), gap_max=12), ready=ready)
    await env.configure(enable=True)
    names = list(pc_data.DATA_CLASSES)
    row_choices = (2, 3, 16, 100, 128, env.max_row_len)
    for round_number in range(MIXED_ROUNDS):
        # Queue a round of views, each generated for the geometry it will likely get
        row_len = env.config["row_len"]
        for number in range(MIXED_VIEWS):
            class_name = names[int(env.rng.integers(0, len(names)))]
            count = int(env.rng.integers(0, MIXED_MAX_VIEW))
            samples = class_samples(env, class_name, 100 * round_number + number, count, row_len)
            trailer = None if env.rng.random() < 0.1 else random_trailer(env)
            env.send_view(env.next_header(), samples, trailer)

        # Change the geometry and the mode while the round streams in
        await ClockCycles(dut.clk, int(env.rng.integers(50, 2000)))
        await env.configure(
            row_len=row_choices[int(env.rng.integers(0, len(row_choices)))],
            force_raw=bool(env.rng.random() < 0.2),
        )
        env.set_ready(ReadyPattern("random", seed=named(f"mixed_ready_{round_number}"), probability=env.rng.random() * 0.5))
        await env.wait_idle()
        env.log.info(f"stream: round {round_number}: {env.scoreboard.checked} packets checked")
    env.send_view(env.next_header(), [], 0)
    await env.finish()


# Pytest entry points


def test_pc_stream_classes_ready():
    run_test(PC, MODULE, "stream_classes_ready", seed=named("pc_classes_ready"))


def test_pc_stream_classes_stalls():
    run_test(PC, MODULE, "stream_classes_stalls", seed=named("pc_classes_stalls"))


def test_pc_stream_compression():
    run_test(PC, MODULE, "stream_compression", seed=named("pc_compression"))


def test_pc_stream_throughput_phantom():
    run_test(PC, MODULE, "stream_throughput_phantom", seed=named("pc_throughput_phantom"))


def test_pc_stream_throughput_white_noise():
    run_test(PC, MODULE, "stream_throughput_white_noise", seed=named("pc_throughput_white_noise"))


def test_pc_stream_long_stalls():
    run_test(PC, MODULE, "stream_long_stalls", seed=named("pc_long_stalls"))


def test_pc_stream_latency():
    run_test(PC, MODULE, "stream_latency", seed=named("pc_latency"))


def test_pc_stream_latency_after_stall():
    run_test(PC, MODULE, "stream_latency_after_stall", seed=named("pc_latency_after_stall"))


def test_pc_stream_tiny_views():
    run_test(PC, MODULE, "stream_tiny_views", seed=named("pc_tiny_views"))


def test_pc_stream_row_lengths():
    run_test(PC, MODULE, "stream_row_lengths", seed=named("pc_row_lengths"))


def test_pc_stream_row_lengths_widest():
    run_test(PC_WIDEST, MODULE, "stream_row_lengths", seed=named("pc_row_lengths_widest"))


def test_pc_stream_view_sizes():
    run_test(PC, MODULE, "stream_view_sizes", seed=named("pc_view_sizes"))


def test_pc_stream_every_option():
    run_test(PC, MODULE, "stream_every_option", seed=named("pc_every_option"))


def test_pc_stream_force_raw():
    run_test(PC, MODULE, "stream_force_raw", seed=named("pc_force_raw"))


def test_pc_stream_escapes():
    run_test(PC, MODULE, "stream_escapes", seed=named("pc_escapes"))


def test_pc_stream_mixed():
    run_test(PC, MODULE, "stream_mixed", seed=named("pc_mixed"))
