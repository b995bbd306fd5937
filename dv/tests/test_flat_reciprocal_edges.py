"""Flat sums at the edges of the reciprocal's operand rounding."""

from __future__ import annotations

from pathlib import Path

import cocotb
import numpy as np

from model import vhc_model as vm
from tb.env import VhcEnv
from tb.runner import SimConfig, run_test
from test_capture import CaptureBench, enable, table_bit

MODULE = Path(__file__).stem
SE_TINY = SimConfig(build="se", num_conv=2)
DE_TINY = SimConfig(build="de", num_conv=2)

FRAMES = 64

# With slice gain 1 + 12 * 2^-23 these codes give flat points p of 2^20 and 2^20 - 1, so 63
# frames of the first and one of the second sum to 2^26 - 1, whose 26 leading ones round the
# reciprocal's 24-bit mantissa up to 2.0
EDGE_SLICE_GAIN = 0x80000C
CODE_FULL_POINT = 1_048_574
CODE_SHORT_POINT = 1_048_573
EDGE_SUM = (1 << 26) - 1


def check(env: VhcEnv, condition, message: str) -> None:
    if not condition:
        env.scoreboard.error(message)


def flat_point(code: int, slice_gain: int) -> int:
    """Flat point p of a sample with zero offsets, from the correction arithmetic."""
    diff = 16 * code
    scaled = (diff * slice_gain + (1 << 20)) >> 21
    return (scaled + 32) >> 6


@cocotb.test()
async def mantissa_round_up(dut):
    """Flat capture in which every channel of converter 0 sums to 2^26 - 1.

    The other converter sums to ordinary flat levels. The captured gains and bad flags must
    match the capture model, which allows the reciprocal's stated error.
    """
    env = VhcEnv(dut)
    await env.start()
    bench = CaptureBench(env)
    env.log.info(f"recip edges: {env.build.upper()} with {env.num_conv} converters")
    check(env, 63 * flat_point(CODE_FULL_POINT, EDGE_SLICE_GAIN) + flat_point(CODE_SHORT_POINT, EDGE_SLICE_GAIN) == EDGE_SUM,
          "test setup: the edge codes do not sum to 2^26 - 1")

    # Zero dark table, identity flat table, slice gain of converter 0 just above one
    await env.write(vm.REG_STUCK_VIEWS, 0)
    entries = vm.NUM_SLICES * env.num_conv
    slice_gain = np.where(np.arange(entries) // vm.NUM_SLICES == 0, EDGE_SLICE_GAIN, vm.IDENTITY_SLICE_GAIN)
    bits = 1 << vm.TBL_SLICE
    for set_index in range(env.num_sets):
        await env.load_set(set_index, offset=np.zeros(env.num_chan, dtype=np.int64),
                           slice_offset=np.zeros(entries, dtype=np.int64), slice_gain=slice_gain)
        bits |= table_bit(vm.dark_table(set_index))
    await env.commit(bits)
    await enable(env)

    # Frames: converter 0 at the edge codes, converter 1 at random flat levels
    set_index = env.num_sets - 1
    kv = set_index if env.num_sets == 2 else 0
    edge = np.arange(env.num_chan) < vm.CHAN_PER_CONV
    await bench.arm(vm.CAP_MODE_FLAT, set_index, FRAMES)
    for frame in range(FRAMES):
        codes = env.random_codes(low=300_000, high=700_000)
        codes[edge] = CODE_SHORT_POINT if frame == FRAMES - 1 else CODE_FULL_POINT
        env.send(env.next_view(codes, kv=kv))
    await env.wait_idle()
    await bench.finish()
    check(env, bench.readback is not None, "no captured flat table to check")

    # Use the captured table
    await env.swap(table_bit(vm.flat_table(set_index)))
    env.send(env.next_view(env.random_codes(low=300_000, high=700_000), kv=kv))
    await env.finish()


# pytest entry points


def test_mantissa_round_up_se():
    run_test(SE_TINY, MODULE, "mantissa_round_up", seed="recip_edges_se")


def test_mantissa_round_up_de():
    run_test(DE_TINY, MODULE, "mantissa_round_up", seed="recip_edges_de")
