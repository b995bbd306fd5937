"""Reciprocal unit tests."""

import hashlib
import math
import os
import re
import subprocess
import sys
import time
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from tb.runner import SimConfig, rtl_dir, run_test

MODULE = Path(__file__).stem
TAG_W = 16
IN_W = 32
MANT_FRAC = 24
SEED_INDEX_W = 6
BOUND_LOG2 = -22
RANDOM_COUNT = 60_000

RECIP = SimConfig(
    name="unit_recip",
    top="vhc_recip",
    rtl_files=("vhc_pkg.sv", "vhc_recip_seed.sv", "vhc_recip.sv"),
    checkers=("vhc_recip_chk.sv", "vhc_bind_recip.sv"),
    parameters={"TAG_W": TAG_W},
)


def recip_latency():
    """RECIP_LAT as the package declares it."""
    text = (rtl_dir() / "vhc_pkg.sv").read_text()
    match = re.search(r"localparam\s+int\s+unsigned\s+RECIP_LAT\s*=\s*(\d+)\s*;", text)
    assert match, "RECIP_LAT not found in vhc_pkg.sv"
    return int(match.group(1))


def rng(salt):
    """Random generator named by the run's seed and a salt."""
    name = f"{os.environ['VHC_SEED_NAME']}/{salt}"
    return np.random.default_rng(int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little"))


# Stimulus


def directed_operands():
    """Range ends, powers of two, seed interval boundaries and mantissa rounding corners."""
    values = list(range(1, 4097))
    values += [2, 3, 2**31 - 1, 2**31, 2**31 + 1, 2**32 - 2, 2**32 - 1]

    # Add every power of two and its neighbours
    for exponent in range(IN_W):
        values += [(1 << exponent) + delta for delta in (-2, -1, 0, 1, 2)]

    # Add both sides of every seed interval boundary at every exponent
    entries = 1 << SEED_INDEX_W
    for exponent in range(SEED_INDEX_W, IN_W):
        for index in range(entries + 1):
            boundary = (entries + index) << (exponent - SEED_INDEX_W)
            values += [boundary - 1, boundary, boundary + 1]

    # Add rounding ties of the mantissa, which keeps MANT_FRAC fraction bits, including ties
    # that round up across a seed interval boundary and up to two
    interval = 1 << (MANT_FRAC - SEED_INDEX_W)
    mantissas = list(range(1 << MANT_FRAC, 2 << MANT_FRAC, interval >> 2))
    mantissas += [(entries + index) * interval - 1 for index in range(1, entries + 1)]
    for exponent in range(MANT_FRAC + 1, IN_W):
        shift = exponent - MANT_FRAC
        for mantissa in mantissas:
            tie = (mantissa << shift) + (1 << (shift - 1))
            values += [tie - 1, tie, tie + 1]

    # Add the tops of the large exponents, where the mantissa rounds up to two
    for exponent in range(MANT_FRAC, IN_W):
        top = 2 << exponent
        values += range(top - 300, top)

    operands = np.array(values, dtype=np.int64)
    return operands[(operands >= 1) & (operands < (1 << IN_W))]


def log_uniform_operands(count, salt):
    exponents = rng(salt).uniform(0.0, float(IN_W), count)
    operands = np.floor(np.exp2(exponents)).astype(np.int64)
    return np.clip(operands, 1, (1 << IN_W) - 1)


def uniform_operands(count, salt):
    return rng(salt).integers(1, 1 << IN_W, count, dtype=np.int64)


class Schedule:
    """Cycle-by-cycle input of one run, with garbage on the operand and tag between requests."""

    def __init__(self):
        self.valid = []
        self.operand = []
        self.tag = []
        self.reset = []
        self.sent = []
        self.phase_of = []
        self.phases = []

    def add(self, name, operands, gaps, salt, reset=False):
        garbage = rng(salt)
        phase = len(self.phases)
        self.phases.append(name)
        for operand, gap in zip(operands.tolist(), gaps.tolist()):
            for _ in range(gap):
                self.valid.append(0)
                self.operand.append(int(garbage.integers(0, 1 << IN_W)))
                self.tag.append(int(garbage.integers(0, 1 << TAG_W)))
                self.reset.append(int(reset))
            self.valid.append(1)
            self.operand.append(operand)
            self.tag.append(len(self.sent) & ((1 << TAG_W) - 1))
            self.reset.append(int(reset))
            self.sent.append(operand)
            self.phase_of.append(phase)

    def idle(self, cycles, reset=False):
        for _ in range(cycles):
            self.valid.append(0)
            self.operand.append(0)
            self.tag.append(0)
            self.reset.append(int(reset))


def random_gaps(count, salt):
    """Mostly back to back, with short random gaps and an occasional pipeline drain."""
    generator = rng(salt)
    gaps = generator.geometric(0.6, count) - 1
    gaps[generator.random(count) < 0.002] = 24
    return gaps


# Bench


async def start(dut):
    dut.in_valid.value = 0
    dut.in_operand.value = 0
    dut.in_tag.value = 0
    dut.rst_n.value = 0
    Clock(dut.clk, 2, unit="ns").start()
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert dut.out_valid.value == 0, "out_valid high in reset"
    dut.rst_n.value = 1


async def drive(dut, schedule, report_every=50_000):
    """Drive the schedule at falling edges and sample the outputs of every cycle."""
    in_valid = dut.in_valid
    in_operand = dut.in_operand
    in_tag = dut.in_tag
    rst_n = dut.rst_n
    out_valid = dut.out_valid
    out_mant = dut.out_mant
    out_exp = dut.out_exp
    out_tag = dut.out_tag
    falling = FallingEdge(dut.clk)

    seen_valid = []
    mants = []
    exps = []
    tags = []
    level_valid = None
    level_reset = 0
    started = time.monotonic()
    cycles = len(schedule.valid)
    for cycle, (valid, operand, tag, reset) in enumerate(
        zip(schedule.valid, schedule.operand, schedule.tag, schedule.reset)
    ):
        await falling
        if out_valid.value:
            seen_valid.append(1)
            mants.append(out_mant.value.to_unsigned())
            exps.append(out_exp.value.to_unsigned())
            tags.append(out_tag.value.to_unsigned())
        else:
            seen_valid.append(0)

        if reset != level_reset:
            rst_n.value = 1 - reset
            level_reset = reset
        if valid != level_valid:
            in_valid.value = valid
            level_valid = valid
        in_operand.value = operand
        in_tag.value = tag

        if cycle and cycle % report_every == 0:
            dut._log.info("cycle %d of %d, %.1f s", cycle, cycles, time.monotonic() - started)

    dut._log.info("drove %d cycles in %.1f s", cycles, time.monotonic() - started)
    return (
        np.array(seen_valid, dtype=np.int64),
        np.array(mants, dtype=np.int64),
        np.array(exps, dtype=np.int64),
        np.array(tags, dtype=np.int64),
    )


def expected_out_valid(schedule, latency):
    """A request leaves after the latency unless a reset falls on one of its edges."""
    valid = np.array(schedule.valid, dtype=np.int64)
    reset = np.array(schedule.reset, dtype=np.int64)
    cycles = valid.size
    expected = np.zeros(cycles, dtype=np.int64)
    in_reset = np.concatenate(([0], np.cumsum(reset)))
    for cycle in np.flatnonzero(valid):
        leave = cycle + latency
        if leave < cycles and in_reset[leave] == in_reset[cycle]:
            expected[leave] = 1
    return expected


def check_results(log, operands, phase_of, phases, mant, exp):
    """Check every result against exact integer arithmetic; return a list of failures."""
    failures = []
    exponent = np.frexp(operands.astype(np.float64))[1].astype(np.int64) - 1

    # Exponent
    bad_exp = np.flatnonzero(exp != exponent)
    for index in bad_exp[:10]:
        failures.append(f"a={operands[index]:#x}: out_exp {exp[index]}, expected {exponent[index]}")

    # Mantissa range
    low = 1 << (MANT_FRAC - 1)
    high = 1 << MANT_FRAC
    bad_range = np.flatnonzero((mant < low) | (mant > high))
    for index in bad_range[:10]:
        failures.append(f"a={operands[index]:#x}: out_mant {mant[index]:#x} outside [2^23, 2^24]")

    # Powers of two are exact
    power = (operands & (operands - 1)) == 0
    bad_power = np.flatnonzero(power & (mant != high))
    for index in bad_power[:10]:
        failures.append(f"a={operands[index]:#x}: out_mant {mant[index]:#x}, expected 2^24")

    # Relative error |mant * 2^-(24+n) - 1/a| * a = |mant * a - 2^(24+n)| / 2^(24+n), all below 2^57
    scale = np.left_shift(np.int64(1), MANT_FRAC + exponent)
    error = np.abs(mant * operands - scale)
    limit = np.left_shift(np.int64(1), MANT_FRAC + BOUND_LOG2 + exponent)
    bad_error = np.flatnonzero(error >= limit)
    for index in bad_error[:10]:
        failures.append(
            f"a={operands[index]:#x}: out_mant {mant[index]:#x}, relative error "
            f"2^{math.log2(error[index]) - MANT_FRAC - exponent[index]:.3f}"
        )

    # Report the worst error of each phase and how many results are not correctly rounded
    with np.errstate(divide="ignore"):
        error_log2 = np.log2(error.astype(np.float64)) - (MANT_FRAC + exponent)
    nearest = ((scale << 1) // operands + 1) >> 1
    for phase, name in enumerate(phases):
        members = np.flatnonzero(phase_of == phase)
        if members.size == 0:
            log.info("%s: no results", name)
            continue
        worst = members[np.argmax(error_log2[members])]
        off_nearest = int(np.count_nonzero(mant[members] != nearest[members]))
        log.info(
            "%s: %d operands, worst relative error 2^%.3f at a=%#x, %d not correctly rounded",
            name,
            members.size,
            error_log2[worst],
            operands[worst],
            off_nearest,
        )
    worst = int(np.argmax(error_log2))
    log.info(
        "all: %d operands, worst relative error 2^%.3f at a=%#x (bound 2^%d)",
        operands.size,
        error_log2[worst],
        operands[worst],
        BOUND_LOG2,
    )
    return failures


def check_stream(log, schedule, latency, seen_valid, mant, exp, tag):
    failures = []

    # Fixed latency, reset drops what is in flight
    expected_valid = expected_out_valid(schedule, latency)
    wrong = np.flatnonzero(seen_valid != expected_valid)
    for cycle in wrong[:10]:
        failures.append(f"cycle {cycle}: out_valid {seen_valid[cycle]}, expected {expected_valid[cycle]}")
    if wrong.size:
        return failures

    # Results leave in order with their tags
    valid = np.array(schedule.valid, dtype=np.int64)
    order = np.cumsum(valid) - 1
    leaving = order[np.flatnonzero(expected_valid) - latency]
    sent_tags = np.array(schedule.tag, dtype=np.int64)[np.flatnonzero(valid)]
    assert leaving.size == mant.size, "result count does not match the surviving requests"
    operands = np.array(schedule.sent, dtype=np.int64)[leaving]
    phase_of = np.array(schedule.phase_of, dtype=np.int64)[leaving]
    bad_tag = np.flatnonzero(tag != sent_tags[leaving])
    for index in bad_tag[:10]:
        failures.append(f"result {index}: out_tag {tag[index]:#x}, expected {sent_tags[leaving][index]:#x}")

    failures += check_results(log, operands, phase_of, schedule.phases, mant, exp)
    return failures


@cocotb.test()
async def recip_accuracy(dut):
    """Directed corners and random operands back to back and with gaps, checked exactly."""
    latency = recip_latency()
    schedule = Schedule()
    directed = directed_operands()
    schedule.add("directed", directed, np.zeros(directed.size, dtype=np.int64), "directed")
    log_uniform = log_uniform_operands(RANDOM_COUNT, "log_uniform")
    schedule.add("log_uniform", log_uniform, np.zeros(RANDOM_COUNT, dtype=np.int64), "log_uniform")
    uniform = uniform_operands(RANDOM_COUNT, "uniform")
    schedule.add("uniform_gaps", uniform, random_gaps(RANDOM_COUNT, "uniform_gaps"), "uniform_gaps")
    schedule.idle(latency + 4)
    dut._log.info(
        "latency %d, %d requests over %d cycles", latency, len(schedule.sent), len(schedule.valid)
    )

    await start(dut)
    seen_valid, mant, exp, tag = await drive(dut, schedule)
    failures = check_stream(dut._log, schedule, latency, seen_valid, mant, exp, tag)
    assert not failures, "\n".join(failures)


@cocotb.test()
async def recip_reset_in_traffic(dut):
    """Reset with requests in flight and requests offered in reset, then one in the first cycle after."""
    latency = recip_latency()
    schedule = Schedule()
    for round_index in range(3):
        salt = f"reset_{round_index}"
        operands = log_uniform_operands(3 * latency, salt)
        schedule.add(salt, operands, random_gaps(operands.size, salt), salt)
        schedule.idle(2, reset=True)
        schedule.add("in_reset", uniform_operands(3, salt), np.zeros(3, dtype=np.int64), salt, reset=True)
    schedule.add("after_reset", uniform_operands(50, "after_reset"), np.zeros(50, dtype=np.int64), "after")
    schedule.idle(latency + 4)

    await start(dut)
    seen_valid, mant, exp, tag = await drive(dut, schedule)
    dropped = len(schedule.sent) - mant.size
    dut._log.info("%d requests, %d results, %d dropped by reset", len(schedule.sent), mant.size, dropped)
    assert dropped > 0, "no request was in flight at a reset"
    failures = check_stream(dut._log, schedule, latency, seen_valid, mant, exp, tag)
    assert not failures, "\n".join(failures)


def test_recip_accuracy():
    run_test(RECIP, MODULE, "recip_accuracy", seed="recip_accuracy")


def test_recip_reset_in_traffic():
    run_test(RECIP, MODULE, "recip_reset_in_traffic", seed="recip_reset_in_traffic")


def test_recip_seed_table_generated():
    """The committed seed table is exactly what its generator writes."""
    repo = Path(__file__).resolve().parents[3]
    table = rtl_dir() / "vhc_recip_seed.sv"
    print(f"recip: checking {table} against scripts/gen_recip_seed.py")
    result = subprocess.run(
        [sys.executable, str(repo / "scripts" / "gen_recip_seed.py"), "--check", "--output", str(table)],
        capture_output=True,
        text=True,
        check=False,
    )
    print(result.stdout.strip())
    assert result.returncode == 0, result.stdout + result.stderr
