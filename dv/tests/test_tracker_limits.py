"""Tracker updates at the limits of the slice entries."""

from __future__ import annotations

from pathlib import Path

import cocotb
import numpy as np

from model import vhc_model as vm
from tb.env import VhcEnv
from tb.runner import SimConfig, run_test

MODULE = Path(__file__).stem
SE_SMALL = SimConfig(build="se", num_conv=4)
DE_SMALL = SimConfig(build="de", num_conv=4)

TRACKER_UNITS = ("badchan", "tracker")
TRACK = vm.CTRL_ENABLE | vm.CTRL_TRACK_ENABLE | vm.CTRL_INTERP_ENABLE

# Slice offsets a few LSB inside the 16-bit range, and shielded readings that push past it
OFFSET_HIGH = (1 << 15) - 1
OFFSET_LOW = -(1 << 15)
START_HIGH = OFFSET_HIGH - 5
START_LOW = OFFSET_LOW + 5
SHIELD_CODE_HIGH = 2061
SHIELD_CODE_LOW = 940
SHIELD_OFFSET_LOW = 48_000

# Injection reading 3,000 LSB above TRK_INJ_TARGET, inside TRK_INJ_LIMIT but past the gain step
INJECTION_EXCESS = 3000
VIEWS = 3


def check(env: VhcEnv, condition, message: str) -> None:
    if not condition:
        env.scoreboard.error(message)


def asr(value: int, shift: int) -> int:
    return value >> shift


def clamp(value: int, low: int, high: int) -> int:
    return min(max(value, low), high)


@cocotb.test()
async def offset_and_gain_limits(dut):
    """One walk that saturates slice offsets at both ends and clamps a negative gain step.

    Converters 0 and 1 start with the offsets of slices 0 and 1 just below 2^15 - 1 and see
    shielded readings above them, converters 2 and 3 start just above -2^15 and see readings
    below. Every injection reading is 3,000 LSB above the target, so the gain step is
    clamped to -TRK_GAIN_STEP. The expected entries are computed here from the tracker
    rules of the specification, and the walked slice bank is read back over AXI.
    """
    env = VhcEnv(dut, units=TRACKER_UNITS)
    await env.start()
    env.log.info(f"limits: {env.build.upper()} with {env.num_conv} converters")
    regs = env.model.regs
    shift = regs[vm.REG_TRK_CFG] & 0xF
    target = regs[vm.REG_TRK_INJ_TARGET]
    ofs_step = regs[vm.REG_TRK_OFS_STEP]
    ofs_limit = regs[vm.REG_TRK_OFS_LIMIT]
    gain_step = regs[vm.REG_TRK_GAIN_STEP]
    recip = regs[vm.REG_TRK_INJ_RECIP]

    # Channel tables: identity gains, a high dark level on the shielded channels of the low converters
    channels = np.arange(env.num_chan)
    converter = channels // vm.CHAN_PER_CONV
    local = channels % vm.CHAN_PER_CONV
    shielded = local <= 1
    low_side = converter % 4 >= 2
    offset = np.where(shielded & low_side, SHIELD_OFFSET_LOW, 0)
    gain = np.full(env.num_chan, vm.IDENTITY_GAIN)

    # Slice table: slices 0 and 1 near the limits, identity elsewhere
    entries = vm.NUM_SLICES * env.num_conv
    entry_conv = np.arange(entries) // vm.NUM_SLICES
    entry_slice = np.arange(entries) % vm.NUM_SLICES
    start = np.where(entry_conv % 4 >= 2, START_LOW, START_HIGH)
    slice_offset = np.where(entry_slice <= 1, start, 0)
    slice_gain = np.full(entries, vm.IDENTITY_SLICE_GAIN)
    bits = 1 << vm.TBL_SLICE
    for set_index in range(env.num_sets):
        await env.load_set(set_index, offset=offset, gain=gain, slice_offset=slice_offset, slice_gain=slice_gain)
        bits |= 1 << vm.dark_table(set_index) | 1 << vm.flat_table(set_index)
    await env.commit(bits)
    await env.write(vm.REG_CTRL, TRACK)

    # Views of set 0: shielded readings past the offsets, injection above the target
    codes = env.random_codes(low=2000, high=60_000)
    codes[shielded & ~low_side] = SHIELD_CODE_HIGH
    codes[shielded & low_side] = SHIELD_CODE_LOW
    codes[local == vm.CHAN_PER_CONV - 1] = target + INJECTION_EXCESS
    for _ in range(VIEWS):
        env.send(env.next_view(codes, kv=0))
    await env.wait_idle()

    # Expected entries after the walk of view 0, from the update rules
    expected_offset = {}
    for conv in range(env.num_conv):
        reading = 16 * (SHIELD_CODE_LOW if conv % 4 >= 2 else SHIELD_CODE_HIGH) - (
            SHIELD_OFFSET_LOW if conv % 4 >= 2 else 0
        )
        for slice_index in (0, 1):
            error = reading - int(start[conv * vm.NUM_SLICES])
            check(env, abs(error) <= ofs_limit, f"test setup: shielded error {error} beyond TRK_OFS_LIMIT")
            step = clamp(asr(error, shift), -ofs_step, ofs_step)
            expected_offset[(conv, slice_index)] = clamp(int(start[conv * vm.NUM_SLICES]) + step, OFFSET_LOW, OFFSET_HIGH)
    difference = target - (target + INJECTION_EXCESS)
    gain_change = clamp(asr(difference * recip, 24 + shift), -gain_step, gain_step)
    expected_gain = clamp(vm.IDENTITY_SLICE_GAIN + gain_change, regs[vm.REG_TRK_GAIN_MIN], regs[vm.REG_TRK_GAIN_MAX])
    check(env, gain_change == -gain_step, f"test setup: gain step {gain_change} is not clamped")
    check(env, {expected_offset[(0, 0)], expected_offset[(2 % env.num_conv, 0)]} == {OFFSET_HIGH, OFFSET_LOW},
          "test setup: the offsets do not reach both limits")

    # Slices 0 and 1 stay at their limits through the later walks, and only view 0 steps slice 7
    active, _ = await env.apb.read(vm.REG_TABLE_ACTIVE)
    bank = active >> vm.TBL_SLICE & 1
    wrong = []
    for set_index in range(env.num_sets):
        beats = await env.axi_read(vm.table_address(vm.REGION_SLICE, set_index, bank, 0), entries)
        words = [int(data) for data, _ in beats]
        for conv in range(env.num_conv):
            for slice_index in (0, 1):
                word = words[conv * vm.NUM_SLICES + slice_index]
                value = int(vm.to_signed(word & vm.SLICE_OFFSET_MASK, 16))
                want = expected_offset[(conv, slice_index)] if set_index == 0 else int(start[conv * vm.NUM_SLICES])
                if value != want:
                    wrong.append(f"set {set_index} converter {conv} slice {slice_index}: offset {value}, expected {want}")
            word = words[conv * vm.NUM_SLICES + 7]
            value = word >> vm.SLICE_GAIN_SHIFT & vm.SLICE_GAIN_MASK
            if value != expected_gain:
                wrong.append(f"set {set_index} converter {conv} slice 7: gain {value:#x}, expected {expected_gain:#x}")
    for problem in wrong:
        check(env, False, f"after the walks: {problem}")
    env.log.info(f"limits: active slice bank {bank} read back, {len(wrong)} entries wrong")
    await env.finish()


# pytest entry points


def test_offset_and_gain_limits_se():
    run_test(SE_SMALL, MODULE, "offset_and_gain_limits", seed="tracker_limits_se")


def test_offset_and_gain_limits_de():
    run_test(DE_SMALL, MODULE, "offset_and_gain_limits", seed="tracker_limits_de")
