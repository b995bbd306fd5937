"""Stream tests of the whole block against the model."""

from __future__ import annotations

import time
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from model import vhc_model as vm
from tb.axis import window_excess
from tb.env import VhcEnv
from tb.runner import SimConfig, run_test

MODULE = Path(__file__).stem
SMALL_CONV = 4
FULL_CONV = 512

SE_SMALL = SimConfig(build="se", num_conv=SMALL_CONV)
DE_SMALL = SimConfig(build="de", num_conv=SMALL_CONV)
SE_FULL = SimConfig(build="se", num_conv=FULL_CONV)
DE_FULL = SimConfig(build="de", num_conv=FULL_CONV)


async def started(dut) -> VhcEnv:
    env = VhcEnv(dut)
    await env.start()
    env.log.info(f"stream: {env.build.upper()} with {env.num_conv} converters, seed {env.seed}")
    return env


# Table contents


def random_tables(env: VhcEnv, set_index: int) -> dict:
    """Random tables with every extreme of each field present."""
    rng = env.rng
    count = env.num_chan
    entries = vm.NUM_SLICES * env.num_conv
    offset = rng.integers(0, 16 * 3000, count)
    wide = rng.random(count) < 0.05
    offset[wide] = rng.integers(0, 1 << 24, int(wide.sum()))
    gain = rng.integers(int(0.7 * (1 << 22)), int(1.4 * (1 << 22)), count)
    bad = rng.random(count) < 0.03
    slice_offset = rng.integers(-400, 400, entries)
    slice_gain = rng.integers(int(0.9 * (1 << 23)), int(1.1 * (1 << 23)), entries)

    # Put every extreme somewhere
    spots = rng.permutation(count)
    offset[spots[0:3]] = 0
    offset[spots[3:6]] = (1 << 24) - 1
    offset[spots[6:12]] = rng.integers(0, 1 << 24, 6)
    gain[spots[12:15]] = 0
    gain[spots[15:18]] = (1 << 24) - 1
    gain[spots[18:22]] = rng.integers(0, 1 << 24, 4)
    bad[spots[12:22]] = False

    # Bad runs at both ends of row 0, and all of the last row, which has no good neighbour
    bad[[0, 1, 2, vm.ROW_LEN - 1]] = True
    bad[count - vm.ROW_LEN :] = True
    entry_spots = rng.permutation(entries)
    slice_offset[entry_spots[0:2]] = -(1 << 15)
    slice_offset[entry_spots[2:4]] = (1 << 15) - 1
    slice_gain[entry_spots[4:6]] = 0
    slice_gain[entry_spots[6:8]] = (1 << 24) - 1
    return {
        "offset": offset,
        "gain": gain,
        "bad": bad,
        "slice_offset": slice_offset,
        "slice_gain": slice_gain,
    }


def extreme_codes(env: VhcEnv) -> np.ndarray:
    codes = env.random_codes()
    spots = env.rng.permutation(env.num_chan)[:8]
    codes[spots[:4]] = 0
    codes[spots[4:]] = (1 << 20) - 1
    return codes


def set_bits(env: VhcEnv) -> int:
    bits = 1 << vm.TBL_SLICE
    for set_index in range(env.num_sets):
        bits |= 1 << vm.dark_table(set_index) | 1 << vm.flat_table(set_index)
    return bits


# Clean streaming


@cocotb.test()
async def stream_identity(dut):
    """Views through identity tables: every sample UNCAL and bit-exact."""
    env = await started(dut)
    await env.enable()
    for _ in range(24):
        env.send(env.next_view(extreme_codes(env)))
    await env.finish()


@cocotb.test()
async def stream_tables(dut):
    """Random tables with every extreme, then a clamp change after the commit."""
    env = await started(dut)

    # Upload with the clamp open, so that gains of 0 and the maximum are stored as good
    await env.write(vm.REG_GAIN_MIN, 0)
    for set_index in range(env.num_sets):
        env.log.info(f"stream: uploading random tables of set {set_index}")
        await env.load_set(set_index, **random_tables(env, set_index))
    await env.commit(set_bits(env))
    await env.read(vm.REG_TABLE_VALID)
    await env.enable()

    env.log.info("stream: 24 views with every table valid")
    for _ in range(24):
        env.send(env.next_view(extreme_codes(env)))
    await env.wait_idle()

    # Narrow the clamp, so valid gains outside it turn BAD and are counted
    env.log.info("stream: 8 views with a narrowed gain clamp")
    await env.write(vm.REG_GAIN_MIN, int(0.9 * (1 << 22)))
    await env.write(vm.REG_GAIN_MAX, int(1.2 * (1 << 22)))
    for _ in range(8):
        env.send(env.next_view(extreme_codes(env)))
    await env.finish()

    stats = env.scoreboard.float_stats
    env.log.info(
        f"stream: TARGET correction accuracy: worst {stats.worst:.4f} LSB from float64 over {stats.samples} samples "
        f"(limit 1 LSB), {stats.beyond} beyond 1 LSB, {stats.off_by_one} samples 1 LSB from the rounded value"
    )
    assert stats.beyond == 0 and stats.worst <= 1.0, f"correction accuracy target missed: worst {stats.worst:.4f} LSB"
    assert env.model.counts[vm.EV["GAIN_CLAMP"]] > 0


@cocotb.test()
async def stream_saturation(dut):
    """Largest gains on the largest and smallest differences: VALUE clips at both ends."""
    env = await started(dut)
    count = env.num_chan
    entries = vm.NUM_SLICES * env.num_conv
    converter = np.arange(count) // vm.CHAN_PER_CONV
    high = converter % 2 == 0
    entry_high = (np.arange(entries) // vm.NUM_SLICES) % 2 == 0

    # Even converters clip high and odd converters clip low
    await env.write(vm.REG_GAIN_MIN, 0)
    for set_index in range(env.num_sets):
        await env.load_set(
            set_index,
            offset=np.where(high, 0, (1 << 24) - 1),
            gain=np.full(count, (1 << 24) - 1),
            bad=np.zeros(count, dtype=bool),
            slice_offset=np.where(entry_high, -(1 << 15), (1 << 15) - 1),
            slice_gain=np.full(entries, (1 << 24) - 1),
        )
    await env.commit(set_bits(env))
    await env.enable()

    env.log.info("stream: 4 views driven into saturation")
    for _ in range(4):
        codes = np.where(high, (1 << 20) - 1, 0)
        env.send(env.next_view(codes))
    await env.finish()

    clipped = int(env.scoreboard.flag_counts[5])
    env.log.info(f"stream: {clipped} samples with SAT_OUT")
    assert clipped == 4 * count, "every sample should clip"


# Input errors


@cocotb.test()
async def stream_errors(dut):
    """Every input error the checks know, each followed by good views."""
    env = await started(dut)
    num_chan = env.num_chan
    stuck_channels = np.array([5, 77, num_chan - 3])

    # Load tables, so that a wrong tag or view number would show in the corrected values
    for set_index in range(env.num_sets):
        await env.load_set(set_index, **random_tables(env, set_index))
    await env.commit(set_bits(env))
    await env.write(vm.REG_STUCK_VIEWS, 3)
    await env.write(vm.REG_SAT_LEVEL, 0xF0000)
    await env.enable()

    def codes(count=num_chan):
        values = extreme_codes(env)
        values[stuck_channels] = 0x1234 + stuck_channels
        if count > num_chan:
            values = np.concatenate([values, env.random_codes(count - num_chan)])
        return values[:count]

    def good(number=1):
        for _ in range(number):
            env.send(env.next_view(codes()))

    env.log.info("stream: good views until the stuck channels are flagged")
    good(5)

    env.log.info("stream: CRC error")
    env.send(env.next_view(codes(), crc=0xDEADBEEF))
    good()

    env.log.info("stream: gap of three views")
    env.view_number += 3
    good(2)

    env.log.info("stream: corrupted header number")
    beats = env.next_view(codes())
    beats.data[0] ^= 0x0100
    env.send(beats)
    good(2)

    env.log.info("stream: gaps right after a CRC failure and after a missing trailer")
    env.send(env.next_view(codes(), crc=0))
    env.view_number += 2
    good()
    env.send(env.next_view(codes(), trailer=False))
    env.view_number += 1
    good()

    env.log.info("stream: short and long views")
    env.send(env.next_view(codes(num_chan - 7)))
    env.send(env.next_view(codes(num_chan + 5)))
    good()

    env.log.info("stream: headers without a trailer")
    env.send(env.next_view(codes(), trailer=False))
    env.send(env.next_view(codes(10), trailer=False))
    env.send(env.next_view(codes(num_chan + 2), trailer=False))
    good()

    env.log.info("stream: orphan beats and trailers")
    env.send(vm.loose_beats([0x11, 0x22, 0x33]))
    env.send(vm.loose_beats([0x12345678], last=True))
    good()

    env.log.info("stream: wrong slice tags")
    number = env.view_number
    tags = vm.slice_of(np.arange(num_chan), number)
    wrong = env.rng.permutation(num_chan)[:5]
    tags[wrong] = (tags[wrong] + 3) % 8
    env.send(env.next_view(codes(), tags=tags))
    good()

    env.log.info("stream: saturated codes")
    values = codes()
    values[env.rng.permutation(num_chan)[:9]] = 0xF0000 + env.rng.integers(0, 0x10000, 9)
    env.send(env.next_view(values))

    env.log.info("stream: header beat with tlast high and reserved header bits")
    beats = env.next_view(codes())
    beats.last[0] = True
    env.send(beats)
    beats = env.next_view(codes(), header=vm.header_word(env.view_number, env.next_kv if env.num_sets == 2 else 0, 0x5A5A))
    env.send(beats)
    good()

    if env.num_sets == 2:
        env.log.info("stream: two views with the same kV tag")
        kv = env.next_kv
        env.send(env.next_view(codes(), kv=kv))
        env.send(env.next_view(codes(), kv=kv))
        env.send(env.next_view(codes(), kv=kv))
        good(2)
    await env.wait_idle()

    env.log.info("stream: views while disabled are dropped and still checked")
    await env.enable(False)
    good(2)
    env.send(env.next_view(codes(), crc=1))
    env.send(vm.loose_beats([7]))
    good()
    await env.wait_idle()
    await env.enable(True)
    good(4)
    await env.finish()

    counts = env.model.counts
    for event in ("CRC_ERR", "GAP", "MISSING", "SHORT", "LONG", "NO_TRAILER", "ORPHAN", "TAG_ERR", "SAT",
                  "STUCK", "VIEW_DROPPED"):
        assert counts[vm.EV[event]], f"the test raised no {event}"
    if env.num_sets == 2:
        assert counts[vm.EV["KV_SEQ"]] == 2


# Swaps


def set_tables_bits(env: VhcEnv, set_index: int) -> int:
    return 1 << vm.dark_table(set_index) | 1 << vm.flat_table(set_index)


async def wait_mid_view(env: VhcEnv, headers: int) -> None:
    """Wait until the output is inside a view, after at least the given number of headers."""
    while not (env.sink.headers >= headers and env.sink.headers > env.sink.trailers):
        await ClockCycles(env.dut.clk, 1)
    await ClockCycles(env.dut.clk, int(env.rng.integers(1, env.num_chan // 2)))


@cocotb.test()
async def stream_swap(dut):
    """Swaps requested while idle, mid-view and with views queued in the input FIFO."""
    env = await started(dut)
    all_bits = set_bits(env)
    await env.write(vm.REG_GAIN_MIN, 0)
    for set_index in range(env.num_sets):
        await env.load_set(set_index, **random_tables(env, set_index))
    await env.complete(all_bits)
    await env.enable()

    env.log.info("stream: swap while idle")
    await env.swap(all_bits)
    for _ in range(4):
        env.send(env.next_view())
    await env.wait_idle()

    env.log.info("stream: new shadows marked complete, then swapped mid-view")
    for set_index in range(env.num_sets):
        await env.load_set(set_index, **random_tables(env, set_index))
    await env.complete(all_bits)
    for _ in range(14):
        env.send(env.next_view())
    await wait_mid_view(env, 3)
    env.log.info(f"stream: swap requested at output view {env.sink.headers - 1}")
    await env.swap(all_bits)
    await wait_mid_view(env, env.sink.headers + 2)
    env.log.info(f"stream: slice swap back at output view {env.sink.headers - 1}")
    await env.swap(1 << vm.TBL_SLICE)
    if env.num_sets == 2:
        await wait_mid_view(env, env.sink.headers + 1)
        env.log.info("stream: set 1 dark swap back mid-view")
        await env.swap(1 << vm.TBL_DARK1)
    await env.wait_idle()

    env.log.info("stream: swap with views waiting in the input FIFO behind a stalled output")
    env.sink.hold(env.cycle + 4 * env.num_chan)
    for _ in range(6):
        env.send(env.next_view())
    await ClockCycles(env.dut.clk, 2 * env.num_chan)
    await env.swap(set_tables_bits(env, 0), wait=False)
    pending = env.model.pending[vm.TBL_DARK0]
    if pending:
        await env.wait_swaps(set_tables_bits(env, 0))
    await env.finish()
    trailers = env.scoreboard.trailers_seen
    dark_banks = [trailer >> 6 & 1 for trailer in trailers]
    env.log.info(f"stream: dark bank bit per output view: {dark_banks}")


# Throughput


@cocotb.test()
async def stream_throughput(dut):
    """Full rate at the link limit with 10% random output stalls: input ready never low."""
    env = await started(dut)
    entries = vm.NUM_SLICES * env.num_conv
    for set_index in range(env.num_sets):
        await env.load_set(
            set_index,
            slice_offset=env.rng.integers(-200, 200, entries),
            slice_gain=env.rng.integers(int(0.95 * (1 << 23)), int(1.05 * (1 << 23)), entries),
        )
    await env.commit(1 << vm.TBL_SLICE)
    await env.enable()
    await ClockCycles(env.dut.clk, 8)

    env.source.monitor = True
    start_cycle = env.cycle
    ready_start = env.sink.ready_cycles
    wall = time.monotonic()
    env.link.mode = "burst"
    env.send(env.next_view())
    env.link.mode = "greedy"
    env.send(env.next_view())
    env.send(env.next_view())
    await env.finish()
    wall = time.monotonic() - wall

    source, sink = env.source, env.sink
    beats = len(source.accept_cycles)
    span = source.accept_cycles[-1] - source.accept_cycles[0] + 1
    excess = window_excess(source.accept_cycles)
    out_span = sink.last_beat_cycle - start_cycle
    ready_share = (sink.ready_cycles - ready_start) / max(1, env.cycle - start_cycle)
    env.log.info(
        f"throughput: {beats} input beats in {span} cycles ({beats / span:.4f} per cycle), "
        f"largest window excess {excess:.1f} beats (limit 185), "
        f"{len(source.ready_low_cycles)} cycles with s_axis_tready low, {len(source.stall_cycles)} stalled beats"
    )
    env.log.info(
        f"throughput: output ready low in {1 - ready_share:.3f} of cycles, "
        f"last output beat {out_span} cycles after the start, {env.scoreboard.views_checked} views out, "
        f"{wall:.0f} s of wall time"
    )
    assert excess <= 185.0 + 1e-9, "the link model broke the burst limit"
    assert excess > 150.0, "the link model did not reach the burst limit"
    assert not source.ready_low_cycles, (
        f"s_axis_tready low in {len(source.ready_low_cycles)} cycles, first {source.ready_low_cycles[:5]}"
    )
    assert 0.08 < 1 - ready_share < 0.12, "the output was not stalled in 10% of cycles"
    assert env.scoreboard.views_checked == 3


@cocotb.test()
async def stream_backpressure(dut):
    """Input beyond the link limit and a stalled output: backpressure and nothing lost."""
    env = await started(dut)
    await env.enable()
    env.link.mode = "full"
    env.sink.hold(env.cycle + 6 * env.num_chan)
    for _ in range(20):
        env.send(env.next_view())
    await env.wait_idle()
    stalls_full = len(env.source.stall_cycles)

    env.link.mode = "beyond"
    env.sink.set_low(0.3)
    for _ in range(20):
        env.send(env.next_view())
    await env.finish()
    stalls = len(env.source.stall_cycles)
    env.log.info(
        f"backpressure: {stalls_full} stalled input cycles behind a held output, "
        f"{stalls - stalls_full} more beyond the limit with 30% output stalls, "
        f"{env.scoreboard.views_checked} of 40 views out"
    )
    assert stalls_full > 0 and stalls > stalls_full, "no backpressure seen"
    assert env.scoreboard.views_checked == 40


# Pytest entry points


def test_stream_identity_se():
    run_test(SE_SMALL, MODULE, "stream_identity", seed="clean_stream_se")


def test_stream_identity_de():
    run_test(DE_SMALL, MODULE, "stream_identity", seed="clean_stream_de")


def test_stream_tables_se():
    run_test(SE_SMALL, MODULE, "stream_tables", seed="table_stream_se")


def test_stream_tables_de():
    run_test(DE_SMALL, MODULE, "stream_tables", seed="table_stream_de")


def test_stream_saturation_se():
    run_test(SE_SMALL, MODULE, "stream_saturation", seed="saturation_stream_se")


def test_stream_saturation_de():
    run_test(DE_SMALL, MODULE, "stream_saturation", seed="saturation_stream_de")


def test_stream_errors_se():
    run_test(SE_SMALL, MODULE, "stream_errors", seed="error_stream_se")


def test_stream_errors_de():
    run_test(DE_SMALL, MODULE, "stream_errors", seed="error_stream_de")


def test_stream_swap_se():
    run_test(SE_SMALL, MODULE, "stream_swap", seed="swap_stream_se")


def test_stream_swap_de():
    run_test(DE_SMALL, MODULE, "stream_swap", seed="swap_stream_de")


def test_stream_backpressure_se():
    run_test(SE_SMALL, MODULE, "stream_backpressure", seed="backpressure_se")


def test_stream_backpressure_de():
    run_test(DE_SMALL, MODULE, "stream_backpressure", seed="backpressure_de")


def test_stream_throughput_full_se():
    run_test(SE_FULL, MODULE, "stream_throughput", seed="throughput_full_se")


def test_stream_throughput_full_de():
    run_test(DE_FULL, MODULE, "stream_throughput", seed="throughput_full_de")
