"""Photon-counting engine stream tests against the model."""

from __future__ import annotations

import bisect
import json
import os
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles

from model import vhc_pcd_model as pm
from tb.pcd_env import (
    FULL_PARAMETERS,
    RUN_MAX,
    SMALL_PARAMETERS,
    LinkModel,
    PcdEnv,
    ReadyPattern,
    envelope_excess,
)
from tb.runner import SimConfig, run_test
from tests.cases import pcd_data

MODULE = Path(__file__).stem
PCD_SMALL = SimConfig(build="pcd", parameters=SMALL_PARAMETERS)
PCD_FULL = SimConfig(build="pcd", parameters=FULL_PARAMETERS)
RESULTS_FILE = "pcd_stream_results.json"

LATENCY_MARGIN = 64
FLOAT_LIMIT = 1.0
FULL_SCALE_COUNT = 20000
DEAD_TIME_MEAN = 2000
IDLE_CYCLES = 3000
ENVELOPE_REFILL = 400
SWEEP_TOP = 0.7
SWEEP_PAST_PEAK = 1.6
STALL_VIEWS = 16
MIXED_ROUNDS = 8
MIXED_VIEWS = 8

# Idle link between a header and its first pixel: from 36 cycles the header has left the
# block, so the first pixel's table read is the only item of its set in flight
HEADER_GAPS = (35, 36, 40, 100, IDLE_CYCLES)
HEADER_GAP_SWAP = 100
HEADER_GAP_SWAP_OFFSETS = 10
HEADER_GAP_WRITES = 6

# The specification's longest run of s_axis_tready low under the throughput target: none
READY_LOW_LIMIT = 0

# Runs of s_axis_tready low listed in the figures: the first few of at least this length
REPORTED_RUN = 8
REPORTED_RUNS = 12

# Longest run of s_axis_tready low allowed at MAX_ROW_LEN after a short last row that up to
# three views shorter than a row follow: the specification's figure
SHORT_ROW_TINY_VIEWS_READY_LOW = 0

# Views of the short-last-row pattern at MAX_ROW_LEN 512: full rows before the short one
SHORT_ROW_LEN = 512
SHORT_ROW_FULL_ROWS = 3
SHORT_ROW_NUM_ROWS = 4
SHORT_ROW_FULL_VIEW = SHORT_ROW_LEN * SHORT_ROW_NUM_ROWS
SHORT_ROW_SIZES = ((1, 1), (1, 16), (79, 1), (79, 16), (1, 100), (79, 100))
SHORT_ROW_RANDOM_GROUPS = 8

# Four or more views shorter than a row after a short last row: pixels in the last row,
# the tiny views' sizes and whether m_axis_tready is low in 10% of cycles. The link sends
# full-rate runs, so the trailer and the views after it arrive one a cycle while the short
# row drains.
SHORT_ROW_MANY_TINY_CASES = {
    "four_one_pixel": (1, (1,) * 4, False),
    "four_empty": (1, (0,) * 4, False),
    "eight_tiny": (1, (1, 0) * 4, False),
    "four_one_pixel_stalls": (1, (1,) * 4, True),
}

# Rows of a group's first view that the link sends before it waits for its whole allowance,
# so that the last row, its drain and the views behind it arrive at the full rate
PAUSE_ROWS = 3

# Views behind a drain, with the link paused before the first view's last row: the first
# view's size, the size of the four views after it and after the one-row view, and whether
# m_axis_tready is low in 10% of cycles
BACKLOG_ROW_VIEW = SHORT_ROW_LEN
BACKLOG_TINY_VIEWS = 4
DRAIN_BACKLOG_CASES = {
    "empty": (SHORT_ROW_FULL_VIEW, 0, False),
    "empty_stalls": (SHORT_ROW_FULL_VIEW, 0, True),
    "short_last_row": (SHORT_ROW_FULL_ROWS * SHORT_ROW_LEN + 1, 0, False),
    "one_pixel": (SHORT_ROW_FULL_VIEW, 1, False),
}

# A run of views shorter than a row during one drain, with the link paused before the first
# view's last row: the first view's size and the sizes of the views before the full view
ONE_DRAIN_CASES = {
    "empty_4": (SHORT_ROW_FULL_VIEW, (0,) * 4),
    "empty_20": (SHORT_ROW_FULL_VIEW, (0,) * 20),
    "empty_100": (SHORT_ROW_FULL_VIEW, (0,) * 100),
    "empty_230": (SHORT_ROW_FULL_VIEW, (0,) * 230),
    "one_pixel_160": (SHORT_ROW_FULL_VIEW, (1,) * 160),
    "five_pixels_60": (SHORT_ROW_FULL_VIEW, (5,) * 60),
    "falling_sizes": (SHORT_ROW_FULL_ROWS * SHORT_ROW_LEN + 1, (30, 20, 10, 0, 0, 0, 0)),
}

# Random groups with m_axis_tready low in 10% of cycles: a view whose last row is short,
# then four to eight views of 0 to 23 pixels and a full view
ONE_DRAIN_RANDOM_GROUPS = 8
ONE_DRAIN_RANDOM_VIEWS = (4, 8)
ONE_DRAIN_RANDOM_PIXELS = 23

# Output backlog at MAX_ROW_LEN 512 with m_axis_tready low in 10% of cycles: view A of two
# rows, its header and first row at 0.8 beats a cycle, then one full-rate run from A's second
# row through its trailer into empty views, then empty views at 0.8 beats a cycle for at
# least PAYOUT_STEADY_CYCLES (1,664 views last about 3,200 cycles past the run) and a full
# view. A block that owes ROW_LEN items at the end of the run pays them out while the input
# still arrives, so output demand stays at the full rate for PAYOUT_CYCLES.
PAYOUT_ROW_LEN = 512
PAYOUT_NUM_ROWS = 2
PAYOUT_EMPTY_VIEWS = 1664
PAYOUT_STEADY_CYCLES = 3000
PAYOUT_CYCLES = RUN_MAX + 5 * PAYOUT_ROW_LEN
PAYOUT_SEEDS = ("granite", "saffron")


def named(part: str) -> str:
    """A seed name for one part of the run, taken from the run's own seed."""
    return f"{os.environ.get('VHC_SEED_NAME', 'default')}/{part}"


def save_results(key: str, value) -> None:
    """Add a figure to the results file in the run folder."""
    path = Path.cwd() / RESULTS_FILE
    results = json.loads(path.read_text()) if path.is_file() else {}
    results[key] = value
    path.write_text(json.dumps(results, indent=2) + "\n")


async def started(dut, link: LinkModel | None = None, ready: ReadyPattern | None = None, **options) -> PcdEnv:
    env = PcdEnv(dut, link=link, ready=ready, **options)
    await env.start()
    return env


def physical_tables(
    env: PcdEnv,
    name: str,
    curves: str = "paralyzable",
    bad_kind: str = "none",
    table_id: int = 1,
    matrices="sharing",
    detector: str | None = None,
) -> pm.TableSet:
    """A table set as software computes it: dead times, a curve model, a bad map, matrices.

    detector names the measured curves and dead times (name by default), so that sets that
    differ only in their bad map can share them.
    """
    detector = detector or name
    if curves == "measured":
        base, step = pcd_data.measured_curves(f"{detector}/curves")
    else:
        base, step = pcd_data.model_curves(curves)
    m, k = pcd_data.sharing_matrices() if matrices == "sharing" else pcd_data.energy_bin_matrices()
    dead = pcd_data.dead_times(f"{detector}/dead", env.max_pixels, DEAD_TIME_MEAN)
    bad = pcd_data.bad_map(bad_kind, env.model.row_len, env.model.num_rows, f"{name}/bad", env.max_pixels)
    return pm.make_tables(env.max_pixels, dead, bad, base, step, m, k, table_id=table_id)


def random_tables(env: PcdEnv, name: str, table_id: int, bad_share: float = 0.05) -> pm.TableSet:
    """Every table value random, the ranges' ends included."""
    rng = pcd_data.rng_for(name)
    base, step = pcd_data.random_curves(f"{name}/curves", extremes=True)
    m, k = pcd_data.random_matrices(f"{name}/matrices", extremes=True)
    dead = rng.integers(0, 4096, env.max_pixels)
    bad = (rng.random(env.max_pixels) < bad_share).astype(np.int64)
    return pm.make_tables(env.max_pixels, dead, bad, base, step, m, k, table_id=table_id)


def sweep_counts(
    name: str, pixels: int, model: str = "paralyzable", order: str = "ramp", top: float = SWEEP_TOP
) -> np.ndarray:
    """Poisson counts over the flux sweep up to n tau = top, as a ramp along the view or shuffled.

    The rate leaves the curves' range at n tau of about 0.45, so the default top puts about a
    third of the pixels out of range.
    """
    flux = pcd_data.flux_sweep(pixels, top)
    if order == "shuffled":
        flux = pcd_data.rng_for(f"{name}/order").permutation(flux)
    return pcd_data.flux_counts(name, flux, np.full(pixels, DEAD_TIME_MEAN), FULL_SCALE_COUNT, model)


def geometry(env: PcdEnv) -> int:
    return env.model.row_len * env.model.num_rows


def flag_count(env: PcdEnv, name: str) -> int:
    return int(env.scoreboard.flag_totals[pm.FLAG_NAMES.index(name)])


def status_count(env: PcdEnv, name: str) -> int:
    return int(env.scoreboard.status_totals[pm.STATUS_NAMES.index(name)])


async def finished(env: PcdEnv, key: str) -> None:
    """Finish the run and keep its figures in the results file."""
    try:
        await env.finish()
    finally:
        save_results(key, env.results())


def check_float(env: PcdEnv, key: str) -> None:
    worst = env.scoreboard.worst_float
    env.log.info(f"stream: {key}: worst float64 error {worst:.4f} LSB over {env.scoreboard.pixels_checked} pixels")
    save_results(f"{key}_float", {"worst_error_lsb": round(worst, 6), "pixels": env.scoreboard.pixels_checked})
    assert worst <= FLOAT_LIMIT, f"worst float64 error {worst:.4f} LSB"


# Corrections


@cocotb.test()
async def stream_flux_sweep(dut):
    """Poisson counts from zero flux past the out-of-range point, paralyzable and measured curves."""
    link = LinkModel("random", seed=named("sweep_link"), rate=0.85)
    env = await started(dut, link=link, ready=ReadyPattern("random", seed=named("sweep_ready"), probability=0.1))
    rate_scale = pcd_data.rate_scale_for(DEAD_TIME_MEAN, FULL_SCALE_COUNT)
    await env.configure(enable=True, rate_scale=rate_scale)
    for number, (curves, physics) in enumerate(
        (("paralyzable", "paralyzable"), ("measured", "paralyzable"), ("nonparalyzable", "nonparalyzable"))
    ):
        tables = physical_tables(env, named(f"sweep_{curves}"), curves, table_id=0x100 + number)
        await env.load(tables)
        env.log.info(f"stream: flux sweep with {curves} curves, RATE_SCALE {rate_scale}")
        for view in range(4):
            order = "ramp" if view % 2 == 0 else "shuffled"
            top = SWEEP_PAST_PEAK if view == 2 else SWEEP_TOP
            counts = sweep_counts(named(f"sweep_{curves}_{view}"), geometry(env), physics, order, top)
            env.send_view(counts)
        await env.wait_idle()
    await finished(env, "flux_sweep")
    out_of_range = flag_count(env, "RANGE")
    env.log.info(f"stream: flux sweep: {out_of_range} pixels out of range, {env.scoreboard.report()}")
    assert out_of_range > 0 and out_of_range < env.scoreboard.pixels_checked // 2
    check_float(env, "flux_sweep")


@cocotb.test()
async def stream_random_tables(dut):
    """Random curves, dead times and coefficients with their extremes, random RATE_SCALE."""
    env = await started(dut, link=LinkModel("random", seed=named("random_link"), rate=0.9))
    await env.configure(enable=True)
    for number in range(3):
        await env.load(random_tables(env, named(f"random_{number}"), table_id=0xA0 + number))
        for view in range(3):
            await env.wait_idle()
            await env.configure(rate_scale=int(env.rng.integers(0, 1 << 16)))
            counts = pcd_data.random_counts(named(f"random_{number}_{view}"), geometry(env))
            env.send_view(counts)
    await finished(env, "random_tables")
    env.log.info(f"stream: random tables: {env.scoreboard.report()}")
    assert flag_count(env, "CLIPPED") > 0, "no output was clipped"
    clamped = [view.result.gain for view in env.model.views if view.result is not None and not view.no_cal]
    gains = np.concatenate([gain.reshape(-1) for gain in clamped])
    assert np.any(gains == pm.GAIN_MAX), "k never clamped at 2^26 - 1"
    check_float(env, "random_tables")


@cocotb.test()
async def stream_bad_pixels(dut):
    """Bad pixels alone, in pairs, at both row ends, whole bad rows and every pixel bad."""
    env = await started(dut, ready=ReadyPattern("random", seed=named("bad_ready"), probability=0.1))
    await env.configure(enable=True, rate_scale=pcd_data.rate_scale_for(DEAD_TIME_MEAN, FULL_SCALE_COUNT))
    for number, kind in enumerate(pcd_data.BAD_KINDS):
        tables = physical_tables(
            env, named(f"bad_{kind}"), "measured", bad_kind=kind, table_id=0x200 + number, detector=named("bad")
        )
        await env.load(tables)
        env.log.info(f"stream: bad map {kind}: {int(tables.bad.sum())} bad pixels")
        for view in range(2):
            counts = sweep_counts(named(f"bad_{kind}_{view}"), geometry(env), order="shuffled")
            env.send_view(counts)
        # A short view too, so that a bad pixel loses a right neighbour that never came
        env.send_view(sweep_counts(named(f"bad_{kind}_short"), geometry(env) - 9))
        await env.wait_idle()
    await finished(env, "bad_pixels")
    assert flag_count(env, "INTERPOLATED") > 0 and flag_count(env, "UNRECOVERED") > 0
    check_float(env, "bad_pixels")


@cocotb.test()
async def stream_invalid_causes(dut):
    """Each invalid cause alone, together on one pixel, and on neighbours."""
    env = await started(dut)
    await env.configure(enable=True, rate_scale=0xFFFF)
    row_len = env.model.row_len
    pixels = geometry(env)
    dead = np.full(env.max_pixels, 100, dtype=np.int64)
    bad = np.zeros(env.max_pixels, dtype=np.int64)

    # Place BAD, SATURATED, ORDER and RANGE on separate pixels, on one pixel, and side by side
    bad[[3, 40, 41, 5 * row_len]] = 1
    dead[[7, 41, 42, 60, 5 * row_len + 1]] = 4095
    tables = pm.make_tables(env.max_pixels, dead, bad, *pcd_data.model_curves(), *pcd_data.sharing_matrices(), table_id=0x300)
    counts = pcd_data.random_counts(named("causes"), pixels, high=4000)
    counts[[7, 41, 42, 60, 5 * row_len + 1]] = [30000, 20000, 10000, 5000]
    counts = pcd_data.inject(counts, "saturated", [11, 41, 43, 80, 81, 82])
    counts = pcd_data.inject(counts, "order", [13, 41, 44, 90, 91, 2 * row_len - 1])

    # Send the counts under the identity (where BAD and RANGE cannot occur), then calibrated
    env.send_view(counts)
    await env.wait_idle()
    await env.load(tables)
    for _ in range(2):
        env.send_view(counts)
    await finished(env, "invalid_causes")
    for name in ("BAD", "SATURATED", "ORDER", "RANGE", "INTERPOLATED", "UNRECOVERED"):
        assert flag_count(env, name) > 0, f"no pixel with {name}"
    pixel = env.model.views[1].result.flags[41]
    assert pixel & pm.FLAG_BAD and pixel & pm.FLAG_SATURATED and pixel & pm.FLAG_ORDER and pixel & pm.FLAG_RANGE
    check_float(env, "invalid_causes")


@cocotb.test()
async def stream_identity(dut):
    """No valid set: y = 16 C for every valid pixel, NO_CAL everywhere; then a loaded set."""
    env = await started(dut, ready=ReadyPattern("random", seed=named("identity_ready"), probability=0.2))
    await env.configure(enable=True, rate_scale=0xFFFF)
    sent = []
    for view in range(3):
        counts = pcd_data.random_counts(named(f"identity_{view}"), geometry(env))
        sent.append(counts)
        env.send_view(counts)
    env.send_view(pcd_data.inject(sent[0], "saturated", [5, 6, 100]))
    await env.wait_idle()

    # Check the identity from the received beats themselves
    for number, counts in enumerate(sent):
        view = env.model.views[number]
        start = sum(other.beat_count for other in env.model.views[:number]) + 1
        received = env.sink.data[start : start + len(counts)]
        lo = np.array([value & ((1 << 64) - 1) for value in received], dtype=np.uint64)
        hi = np.array([value >> 64 for value in received], dtype=np.uint64)
        y, c0, flags = pm.split_pixel_beats(lo, hi)
        assert np.array_equal(y, 16 * counts), f"view {number}: y is not 16 C"
        assert np.all(flags & pm.FLAG_NO_CAL) and view.status & pm.STATUS_NO_CAL
        assert np.array_equal(c0, counts[:, 0])
    await env.load(physical_tables(env, named("identity_after"), table_id=0x400))
    env.send_view(sent[1])
    await finished(env, "identity")
    assert not env.model.views[-1].status & pm.STATUS_NO_CAL
    assert env.model.views[-1].table_id == 0x400


# Geometry and framing


@cocotb.test()
async def stream_geometry(dut):
    """NUM_ROWS 1 and 2, ROW_LEN 2 and MAX_ROW_LEN, full and short, settings written mid-view."""
    env = await started(dut, link=LinkModel("random", seed=named("geometry_link"), rate=0.7))
    await env.configure(enable=True, rate_scale=pcd_data.rate_scale_for(DEAD_TIME_MEAN, FULL_SCALE_COUNT))
    await env.load(physical_tables(env, named("geometry"), "measured", table_id=0x500))
    max_rows = env.max_pixels // env.max_row_len
    shapes = [
        (2, 1),
        (2, 2),
        (env.max_row_len, 1),
        (env.max_row_len, 2),
        (2, env.max_pixels // 2),
        (5, 3),
        (env.max_row_len, max_rows),
        (3, max_rows),
    ]
    for number, (row_len, num_rows) in enumerate(shapes):
        await env.wait_idle()
        await env.configure(row_len=row_len, num_rows=num_rows)
        pixels = row_len * num_rows
        env.log.info(f"stream: geometry {row_len} x {num_rows}")
        for size in (pixels, max(pixels - 1, 0), row_len + 1, 1):
            env.send_view(sweep_counts(named(f"geometry_{number}_{size}"), min(size, pixels), order="shuffled"))

    # Write new settings while a view streams in: it keeps the values of its header
    await env.wait_idle()
    await env.configure(row_len=env.max_row_len, num_rows=max_rows)
    before = env.source.position
    for number in range(2):
        env.send_view(sweep_counts(named(f"geometry_mid_{number}"), env.max_pixels))
    await env.wait_accepted(before + env.max_pixels // 2)
    await env.configure(row_len=4, num_rows=max_rows // 2, rate_scale=1234)
    await finished(env, "geometry")
    mid = env.model.views[-2:]
    assert (mid[0].row_len, mid[0].num_rows) == (env.max_row_len, max_rows)
    assert (mid[1].row_len, mid[1].num_rows, mid[1].rate_scale) == (4, max_rows // 2, 1234)
    check_float(env, "geometry")


@cocotb.test()
async def stream_short_views(dut):
    """Short views ending at columns 0, 1, ROW_LEN / 2 and ROW_LEN - 1, each followed at once by a
    full-rate full view."""
    env = await started(dut, link=LinkModel("full"))
    await env.configure(enable=True, rate_scale=pcd_data.rate_scale_for(DEAD_TIME_MEAN, FULL_SCALE_COUNT))
    await env.load(physical_tables(env, named("short"), "measured", bad_kind="row_ends", table_id=0x600))
    row_len = env.model.row_len
    pixels = geometry(env)
    full = sweep_counts(named("short_full"), pixels, order="shuffled")
    for row in (0, 1, env.model.num_rows // 2, env.model.num_rows - 1):
        for column in (0, 1, row_len // 2, row_len - 1):
            size = row * row_len + column + 1
            if size >= pixels:
                continue
            env.send_view(full[:size])
            env.send_view(full)
    env.send_view(full[:0])
    env.send_view(full)
    await finished(env, "short_views")
    shorts = status_count(env, "SHORT")
    env.log.info(f"stream: {shorts} short views, {env.source.stalls} input stall cycles")
    assert shorts >= 13
    check_float(env, "short_views")


@cocotb.test()
async def stream_long_and_unterminated(dut):
    """Long views, views closed by a header (full, short and long), and a dropped one."""
    env = await started(dut, ready=ReadyPattern("random", seed=named("long_ready"), probability=0.1))
    await env.configure(enable=True, rate_scale=pcd_data.rate_scale_for(DEAD_TIME_MEAN, FULL_SCALE_COUNT))
    await env.load(physical_tables(env, named("long"), table_id=0x700))
    pixels = geometry(env)
    counts = sweep_counts(named("long_counts"), pixels + 300, order="shuffled")
    for extra in (1, 17, 300):
        env.send_view(counts[: pixels + extra])
    env.send_view(counts[: pixels + 5], trailer="bad")
    env.send_view(counts[:pixels], trailer=None)
    env.send_view(counts[: pixels // 2], trailer=None)
    env.send_view(counts[: pixels + 40], trailer=None)
    env.send_view(counts[:0], trailer=None)
    env.send_view(counts[:pixels])
    await env.wait_idle()

    # A disabled view left open is closed by the next header without any output
    await env.configure(enable=False)
    env.send_view(counts[:20], trailer=None)
    await env.wait_idle()
    await env.configure(enable=True)
    env.send_view(counts[:pixels])
    await finished(env, "long_and_unterminated")
    assert status_count(env, "LONG") == 5 and status_count(env, "UNTERMINATED") == 4
    dropped = [int(view.hi[-1]) & 0xFFFFFFFF for view in env.model.views]
    assert dropped[:4] == [1, 17, 300, 5]
    check_float(env, "long_unterminated")


@cocotb.test()
async def stream_crc_and_gaps(dut):
    """CRC errors, view-number gaps, the wrap of VIEW, and views whose CRC does not count."""
    env = await started(dut, link=LinkModel("random", seed=named("crc_link"), rate=0.9))
    await env.configure(enable=True)
    pixels = geometry(env)
    counts = pcd_data.random_counts(named("crc"), pixels)
    plan = [
        (0xFFFFFFFD, "good"),
        (0xFFFFFFFE, "bad"),
        (0xFFFFFFFF, "good"),
        (0, "good"),
        (2, "good"),
        (3, None),
        (9, "good"),
        (10, "bad"),
        (12, "bad"),
        (11, "good"),
        (11, "good"),
        (100, "good"),
    ]
    for view, trailer in plan:
        env.send_view(counts[: pixels - view % 3], view=view, trailer=trailer)
    # A wrong CRC in the upper trailer bits is ignored
    env.send_view(counts, view=101, trailer_upper=0xDEADBEEF)
    await finished(env, "crc_and_gaps")
    statuses = [view.status & 0x1F for view in env.model.views]
    env.log.info(f"stream: CRC and gap statuses {[pm.status_names(status) for status in statuses]}")
    assert status_count(env, "CRC_ERROR") == 3 and status_count(env, "GAP") == 6


@cocotb.test()
async def stream_orphans_and_enable(dut):
    """Orphan beats, dropped views, and ENABLE written in the middle of a view."""
    env = await started(dut, link=LinkModel("random", seed=named("orphan_link"), rate=0.9))
    pixels = geometry(env)
    counts = pcd_data.random_counts(named("orphans"), pixels)

    # Orphans before any header, after a trailer, and while disabled
    env.send_orphans(5, trailer=True)
    env.send_view(counts)
    env.send_orphans(3)
    env.send_orphans(0, trailer=True)
    await env.wait_idle()
    await env.configure(enable=True)
    env.send_orphans(2)
    env.send_view(counts, header_last=True)
    env.send_orphans(1, trailer=True)
    await env.wait_idle()

    # Clear ENABLE in mid-view: that view goes on, the next one is dropped
    start = env.source.position
    env.send_view(counts)
    env.send_view(counts)
    env.send_view(counts)
    await env.wait_accepted(start + pixels // 3)
    await env.configure(enable=False)
    await env.wait_accepted(start + pixels + 2 + pixels // 2)
    await env.configure(enable=True)
    await finished(env, "orphans_and_enable")
    counters = env.model.counts()
    assert counters[pm.EV["ORPHAN"]] == 6 + 3 + 1 + 2 + 2
    assert counters[pm.EV["VIEW_DROPPED"]] == 2
    assert len(env.model.views) == 3


@cocotb.test()
async def stream_back_to_back(dut):
    """Views back to back at the full rate, so every drain overlaps the next view's first row."""
    env = await started(dut, link=LinkModel("full"))
    await env.configure(enable=True, rate_scale=pcd_data.rate_scale_for(DEAD_TIME_MEAN, FULL_SCALE_COUNT))
    await env.load(physical_tables(env, named("b2b"), "measured", bad_kind="alone", table_id=0x800))
    pixels = geometry(env)
    for ready in (ReadyPattern("always"), ReadyPattern("random", seed=named("b2b_ready"), probability=0.1)):
        env.set_ready(ready)
        for view in range(12):
            size = pixels if view % 3 else pixels - int(env.rng.integers(1, env.model.row_len + 1))
            env.send_view(sweep_counts(named(f"b2b_{view}"), size, order="shuffled"))
        await env.wait_idle()
    await finished(env, "back_to_back")
    check_float(env, "back_to_back")


@cocotb.test()
async def stream_idle_after_view(dut):
    """A view followed by a long idle link: its last row and trailer leave with no more input."""
    env = await started(dut)
    await env.configure(enable=True, rate_scale=pcd_data.rate_scale_for(DEAD_TIME_MEAN, FULL_SCALE_COUNT))
    await env.load(physical_tables(env, named("idle"), table_id=0x900))
    pixels = geometry(env)
    for size in (pixels, pixels - 3, env.model.row_len, 1, 0):
        env.send_view(sweep_counts(named(f"idle_{size}"), size))
        before = env.scoreboard.views_checked
        await ClockCycles(dut.clk, IDLE_CYCLES)
        env.check()
        assert env.scoreboard.views_checked == before + 1, f"a view of {size} pixels did not leave while the link was idle"
    await finished(env, "idle_after_view")
    worst, measured = env.latency()
    env.log.info(f"stream: idle link: worst latency {worst} cycles over {measured} views")
    assert worst <= env.model.row_len + LATENCY_MARGIN


def split_view(env: PcdEnv, name: str, pixels: int):
    """Beats of the next view, to be sent in parts."""
    _, beats = env.numbered_view(pcd_data.random_counts(named(name), pixels))
    return beats


async def gap_ready(dut, name: str, table_id: int) -> PcdEnv:
    """Enabled block whose active set was swapped in by a first full view."""
    env = await started(dut)
    await env.configure(enable=True, rate_scale=pcd_data.rate_scale_for(DEAD_TIME_MEAN, FULL_SCALE_COUNT))
    await env.load(physical_tables(env, named(f"{name}_tables"), bad_kind="alone", table_id=table_id))
    env.send_view(sweep_counts(named(f"{name}_first"), geometry(env)))
    await env.wait_idle()
    return env


@cocotb.test()
async def stream_header_gap(dut):
    """A header, an idle link long enough for it to leave the block, then the view's pixels
    and trailer: the first pixel reads its table set while nothing else of the set is in flight."""
    env = await gap_ready(dut, "gap", 0xA00)
    for gap in HEADER_GAPS:
        for size in (3, geometry(env)):
            data, user, last = split_view(env, f"gap_{gap}_{size}", size)
            env.send(data[:1], user[:1], last[:1])
            await ClockCycles(dut.clk, gap)
            env.send(data[1:], user[1:], last[1:])
            await env.wait_idle()
        env.log.info(f"stream: header gap {gap}: {env.scoreboard.views_checked} views out")
    await finished(env, "header_gap")


@cocotb.test()
async def stream_header_gap_swap(dut):
    """As the header gap, with a SWAP pending during the gap and the next view right behind the
    trailer, so that the gap view's pixel reads the old set in the cycle the swap is taken; then
    table writes from every offset after the pixel, each refused or taken as the model says."""
    env = await gap_ready(dut, "gap_swap", 0xB00)
    await env.upload(physical_tables(env, named("gap_swap_shadow"), table_id=0xB01))
    for offset in range(HEADER_GAP_SWAP_OFFSETS):
        data, user, last = split_view(env, f"gap_swap_{offset}", 1)
        env.send(data[:1], user[:1], last[:1])
        await ClockCycles(dut.clk, HEADER_GAP_SWAP)
        assert not await env.swap(), "SWAP refused with a valid, idle shadow"
        await env.write(pm.REG_TABLE_SEL, pm.TABLE_PIXEL)
        send_cycle = env.cycle
        env.send(data[1:], user[1:], last[1:])
        env.send_view(sweep_counts(named(f"gap_swap_next_{offset}"), geometry(env)))
        refused = 0
        for number in range(HEADER_GAP_WRITES):
            refused += bool(await env.write(pm.REG_TABLE_DATA, 0x1000 | number, start_cycle=send_cycle + offset + number))
        env.log.info(f"stream: header gap swap: offset {offset}: {refused} of {HEADER_GAP_WRITES} table writes refused")
        await env.wait_idle()
        await env.upload(physical_tables(env, named(f"gap_swap_shadow_{offset}"), table_id=0xB10 + offset))
    await finished(env, "header_gap_swap")


@cocotb.test()
async def stream_mixed(dut):
    """Random sizes, trailers, orphans, geometry, RATE_SCALE, ENABLE and swaps while views stream."""
    env = await started(dut, link=LinkModel("random", seed=named("mixed_link"), rate=0.9))
    await env.configure(enable=True, rate_scale=pcd_data.rate_scale_for(DEAD_TIME_MEAN, FULL_SCALE_COUNT))

    # Load two valid sets, so that swaps can go either way in mid-traffic
    await env.load(physical_tables(env, named("mixed_a"), "measured", bad_kind="alone", table_id=0xC01))
    env.send_view(sweep_counts(named("mixed_first"), geometry(env)))
    await env.wait_idle()
    await env.upload(random_tables(env, named("mixed_b"), table_id=0xC02))
    rng = env.rng
    shapes = [(env.max_row_len, env.max_pixels // env.max_row_len), (2, 7), (5, 9), (env.max_row_len, 1), (3, 1)]
    for round_number in range(MIXED_ROUNDS):
        row_len, num_rows = env.model.row_len, env.model.num_rows
        pixels = row_len * num_rows
        disabled = round_number % 3 == 1
        if disabled:
            await env.configure(enable=False)
        for number in range(MIXED_VIEWS):
            size = int(rng.choice([0, 1, pixels // 2, pixels - 1, pixels, pixels + 5, int(rng.integers(0, pixels + 1))]))
            trailer = str(rng.choice(["good"] * 6 + ["bad", None]))
            trailer = None if trailer == "None" else trailer
            env.send_view(sweep_counts(named(f"mixed_{round_number}_{number}"), size, order="shuffled"), trailer=trailer)
            if rng.random() < 0.1:
                env.send_orphans(int(rng.integers(0, 3)), trailer=True)

        # Change the settings and swap while the round streams in
        await ClockCycles(dut.clk, int(rng.integers(20, 600)))
        if disabled:
            await env.configure(enable=True)
        row_len, num_rows = shapes[int(rng.integers(0, len(shapes)))]
        await env.configure(row_len=row_len, num_rows=num_rows, rate_scale=int(rng.integers(0, 1 << 16)))
        await env.swap()
        env.set_ready(ReadyPattern("random", seed=named(f"mixed_ready_{round_number}"), probability=rng.random() * 0.3))
        await env.wait_idle()
        env.log.info(f"stream: mixed round {round_number}: {env.scoreboard.views_checked} views checked")
    await finished(env, "mixed")
    env.log.info(f"stream: mixed: {env.model.counts()[pm.EV['SWAP']]} swaps taken, {env.scoreboard.report()}")
    assert env.model.counts()[pm.EV["SWAP"]] >= 2
    assert env.model.dropped_views > 0, "no view arrived while ENABLE was 0"
    check_float(env, "mixed")


# Flow control and targets


@cocotb.test()
async def stream_long_stalls(dut):
    """Output stalls of thousands of cycles: s_axis_tready falls and nothing is lost."""
    ready = ReadyPattern("stall", seed=named("stalls"), ready_min=50, ready_max=1000, stall_min=1000, stall_max=3000)
    env = await started(dut, link=LinkModel("full"), ready=ready, hang_cycles=20_000)
    await env.configure(enable=True, rate_scale=pcd_data.rate_scale_for(DEAD_TIME_MEAN, FULL_SCALE_COUNT))
    await env.load(physical_tables(env, named("stalls"), table_id=0xA00))
    pixels = geometry(env)
    env.sink.hold(env.cycle + 4000)
    for view in range(STALL_VIEWS):
        size = (pixels, pixels - 7, 0, 1, pixels + 3)[view % 5]
        trailer = None if view % 6 == 5 else "good"
        env.send_view(sweep_counts(named(f"stalls_{view}"), size, order="shuffled"), trailer=trailer)
    env.send_view(sweep_counts(named("stalls_end"), pixels))
    await finished(env, "long_stalls")
    env.log.info(f"stream: long stalls: s_axis_tready low in {env.source.stalls} cycles with tvalid high")
    save_results("long_stalls", {"input_stall_cycles": env.source.stalls, "views": env.scoreboard.views_checked})
    assert env.source.stalls > 1000, "the output stall never reached the input"


@cocotb.test()
async def stream_latency(dut):
    """Trailer beat within ROW_LEN + 64 cycles of the trailer's handshake with the output ready,
    for views of every size and for short views followed at once by a full view."""
    env = await started(dut, link=LinkModel("random", seed=named("latency_link"), rate=0.8))
    await env.configure(enable=True, rate_scale=pcd_data.rate_scale_for(DEAD_TIME_MEAN, FULL_SCALE_COUNT))
    if env.max_row_len > 64:
        # Keep the full-size run short: three rows of MAX_ROW_LEN
        await env.configure(num_rows=3)
    await env.load(physical_tables(env, named("latency"), bad_kind="row_ends", table_id=0xB00))
    pixels = geometry(env)
    row_len = env.model.row_len
    views = 20 if pixels <= 1024 else 5
    for view in range(views):
        size = (pixels, pixels - 1, pixels // 2, 1, 0)[view % 5]
        env.send_view(sweep_counts(named(f"latency_{view}"), size))
    await env.wait_idle()

    # Short views ending at columns 0, 1, ROW_LEN / 2 and ROW_LEN - 1 of the last row, each
    # followed at once by a full view, at the link's worst envelope (after an idle stretch
    # that leaves the envelope's whole allowance to the new link model)
    await ClockCycles(dut.clk, ENVELOPE_REFILL)
    env.set_link(LinkModel("worst", seed=named("latency_worst")))
    last_row = (env.model.num_rows - 1) * row_len
    for column in (0, 1, row_len // 2, row_len - 1):
        env.send_view(sweep_counts(named(f"latency_short_{column}"), last_row + column + 1))
        env.send_view(sweep_counts(named(f"latency_full_{column}"), pixels))

    # Then views of 1 and 0 pixels between full and short views
    for number, size in enumerate((1, pixels, 0, pixels, row_len + 1, 1, pixels)):
        env.send_view(sweep_counts(named(f"latency_tiny_{number}"), size))
    await finished(env, f"latency_{env.max_row_len}")
    worst, measured = env.latency()
    limit = row_len + LATENCY_MARGIN
    env.log.info(f"stream: latency: worst {worst} cycles over {measured} views, limit {limit}")
    for line in env.worst_latencies():
        env.log.info(f"stream: latency: {line}")
    save_results(f"latency_{env.max_row_len}_target", {"worst_cycles": worst, "views": measured, "limit": limit})
    assert measured == views + 15
    assert worst <= limit, f"worst latency {worst} cycles"


def ready_figures(source) -> dict:
    """s_axis_tready low cycles and the longest run of them since the source's watch_ready()."""
    return {
        "low_cycles": source.ready_low,
        "longest_run": source.ready_low_longest,
        "longest_run_start": source.ready_low_longest_start,
        "first_low_cycles": source.ready_low_cycles[:5],
        "runs": [length for _, length in source.ready_runs() if length >= REPORTED_RUN][:REPORTED_RUNS],
    }


async def check_ready_run(
    env: PcdEnv, views: int, shorts: int, accepted, cycles: int, parts, limit: int, key: str, guard=None
) -> dict:
    """Finish the run, check the views, the counters and the envelope, and only then hold the
    longest run of s_axis_tready low (over parts, from ready_figures) against limit, so that a
    data, counter, view or protocol fault fails on its own and never as a throughput miss.

    guard, if given, is called after those checks and before the ready check, to confirm that
    the stimulus reached the case that the test is named for."""
    low_share = 1 - env.sink.ready_cycles / max(env.sink.cycles_seen, 1)
    left = np.array(env.sink.cycles, dtype=np.int64)
    accepted = np.array(accepted, dtype=np.int64)
    excess = envelope_excess(accepted)
    backlog = np.arange(1, accepted.size + 1) - np.searchsorted(left, accepted, side="right")
    await finished(env, f"{key}_run")

    # Check VIEW_IN = VIEW_OUT at idle, every view out and the short ones short
    counters = await env.check_counters()
    errors = env.scoreboard.errors
    assert not errors, f"{len(errors)} errors after the counters, first: {errors[0]}"
    assert counters[pm.EV["VIEW_IN"]] == views, f"VIEW_IN {counters[pm.EV['VIEW_IN']]} for {views} views"
    assert counters[pm.EV["VIEW_OUT"]] == views, f"VIEW_OUT {counters[pm.EV['VIEW_OUT']]} for {views} views"
    assert env.scoreboard.views_checked == views, f"{env.scoreboard.views_checked} of {views} views checked"
    assert status_count(env, "SHORT") == shorts, f"{status_count(env, 'SHORT')} short views, sent {shorts}"
    assert excess <= 256 + 1e-6, f"the link left its envelope by {excess - 256:.1f} beats"
    if guard is not None:
        guard()

    worst_part = max(parts, key=lambda part: part["longest_run"])
    worst, measured = env.latency()
    figures = {
        "views": views,
        "beats": int(accepted.size),
        "cycles": cycles,
        "s_axis_tready_low_cycles": sum(part["low_cycles"] for part in parts),
        "s_axis_tready_longest_low_run": worst_part["longest_run"],
        "longest_low_runs": [part["longest_run"] for part in parts],
        "low_runs": [part["runs"] for part in parts],
        "longest_low_run_limit": limit,
        "input_stall_cycles": env.source.stalls,
        "m_axis_tready_low_share": round(low_share, 4),
        "envelope_excess_beats": round(excess, 1),
        "largest_backlog_beats": int(backlog.max()),
        "worst_latency_cycles": worst,
        "latency_views": measured,
    }
    env.log.info(f"stream: {key}: {figures}")
    save_results(key, figures)
    assert worst_part["longest_run"] <= limit, (
        f"s_axis_tready low for {worst_part['longest_run']} cycles in a row from cycle "
        f"{worst_part['longest_run_start']} (limit {limit}), {figures['s_axis_tready_low_cycles']} low cycles "
        f"in all, first {worst_part['first_low_cycles']}"
    )
    return figures


async def run_throughput(env: PcdEnv, sizes, key: str, limit: int = READY_LOW_LIMIT) -> None:
    """Views at the link's worst envelope with m_axis_tready low in 10% of cycles at random."""
    await env.configure(enable=True)
    env.source.watch_ready()
    first = env.cycle
    for number, size in enumerate(sizes):
        counts = pcd_data.random_counts(named(f"{key}_{number}"), size)
        env.send_view(counts)
    beats = sum(sizes) + 2 * len(sizes)
    env.log.info(f"stream: {key}: {len(sizes)} views, {beats} beats at the worst envelope")
    await env.wait_idle()
    env.source.monitor = False
    cycles = env.cycle - first
    accepted = env.source.accept_cycles[-beats:]
    shorts = sum(1 for size in sizes if size < geometry(env))
    await check_ready_run(env, len(sizes), shorts, accepted, cycles, [ready_figures(env.source)], limit, key)


@cocotb.test()
async def stream_throughput(dut):
    """Worst link envelope, m_axis_tready low 10% at random: s_axis_tready high in every cycle."""
    link = LinkModel("worst", seed=named("throughput_link"))
    ready = ReadyPattern("random", seed=named("throughput_ready"), probability=0.1)
    env = await started(dut, link=link, ready=ready)
    pixels = geometry(env)

    # Put a trailer at the end of a full-rate run, so the last row drains while the output
    # backlog of that run is at its largest (at the small size several views share each run)
    if pixels + 2 > RUN_MAX:
        sizes = [(-(pixels + 2) - 2) % RUN_MAX, pixels, pixels]
    else:
        sizes = [pixels] * 12
    await run_throughput(env, sizes, f"throughput_{env.max_row_len}")


@cocotb.test()
async def stream_throughput_tiny_views(dut):
    """Views of 0 and 1 pixels between full views at the worst envelope, output ready low 10%:
    s_axis_tready high in every cycle."""
    link = LinkModel("worst", seed=named("tiny_link"))
    ready = ReadyPattern("random", seed=named("tiny_ready"), probability=0.1)
    env = await started(dut, link=link, ready=ready)
    limit = READY_LOW_LIMIT
    if env.max_row_len > 64:
        # Three rows of MAX_ROW_LEN are enough for a row drain to meet the next view
        await env.configure(num_rows=3)
        limit = SHORT_ROW_TINY_VIEWS_READY_LOW
    pixels = geometry(env)
    sizes = [pixels, 1, pixels, 0, pixels, 1, 0, pixels, pixels // 2, 1, pixels]
    await run_throughput(env, sizes, f"throughput_tiny_{env.max_row_len}", limit)


async def run_short_row_groups(
    env: PcdEnv,
    groups,
    key: str,
    limit: int = SHORT_ROW_TINY_VIEWS_READY_LOW,
    pause_rows: int | None = None,
    guard=None,
) -> None:
    """Groups of views at ROW_LEN 512 and NUM_ROWS 4, each sent by the link model from an idle
    block and a full allowance, with s_axis_tready sampled in every cycle and its longest low
    run held against limit.

    With pause_rows, the link sends the header and that many rows of each group's first view,
    then waits until its allowance is full before the rest of the group. guard, if given, is
    called with the source positions of the groups' first beats after the data checks and
    before the ready check.
    """
    await env.configure(enable=True, num_rows=SHORT_ROW_NUM_ROWS)
    pixels = geometry(env)
    assert env.model.row_len == env.max_row_len == SHORT_ROW_LEN, f"the pattern is set at MAX_ROW_LEN {SHORT_ROW_LEN}"
    first = env.cycle
    starts = []
    accepted = []
    parts = []
    views = 0
    shorts = 0
    for group, sizes in enumerate(groups):
        # Let the link's allowance refill on the idle block, watching input ready all along
        env.source.watch_ready()
        await ClockCycles(env.dut.clk, ENVELOPE_REFILL)
        start = env.source.position
        starts.append(start)
        for number, size in enumerate(sizes):
            counts = pcd_data.random_counts(named(f"{key}_{group}_{number}"), size)
            if number or pause_rows is None:
                env.send_view(counts)
                continue

            # Send the first rows, then hold the link until its allowance is full
            split = 1 + pause_rows * env.model.row_len
            assert size > split - 1, f"a first view of {size} pixels ends before the pause"
            _, (data, user, last) = env.numbered_view(counts)
            env.send(data[:split], user[:split], last[:split])
            env.source.link.pause_until_full()
            env.send(data[split:], user[split:], last[split:])
        beats = sum(sizes) + 2 * len(sizes)
        env.log.info(f"stream: {key}: group {group}, views of {compact_sizes(sizes)} pixels, {beats} beats")
        await env.wait_idle()
        accepted += env.source.accept_cycles[start : start + beats]
        parts.append(ready_figures(env.source))
        env.log.info(f"stream: {key}: group {group}: s_axis_tready {parts[-1]}")
        views += len(sizes)
        shorts += sum(1 for size in sizes if size < pixels)
    env.source.monitor = False
    cycles = env.cycle - first
    check = None if guard is None else lambda: guard(starts)
    await check_ready_run(env, views, shorts, accepted, cycles, parts, limit, key, check)


def compact_sizes(sizes) -> str:
    """View sizes for the log, repeats of one size folded."""
    parts = []
    for size in sizes:
        if parts and parts[-1][0] == size:
            parts[-1][1] += 1
        else:
            parts.append([size, 1])
    return "[" + ", ".join(f"{size}" if count == 1 else f"{size} x {count}" for size, count in parts) + "]"


def drain_start(env: PcdEnv, start: int, sizes, view: int, since: int | None = None) -> dict:
    """Port figures of the drain of view number view in a group whose first beat is the source's
    beat start: the cycles of its trailer's handshakes in and out, the last cycle before the
    trailer (from cycle since, or from the group's first beat) in which a beat waited on
    s_axis_tready low, and whether a beat was accepted in every cycle from that one to the
    trailer."""
    source = env.source
    trailer = start + sum(sizes[: view + 1]) + 2 * (view + 1) - 1
    cycle = source.accept_cycles[trailer]
    number = sum(source.last[: trailer + 1]) - 1
    out = env.sink.trailer_cycles[number] if number < len(env.sink.trailer_cycles) else None
    index = bisect.bisect_left(source.stall_cycles, cycle)
    stall = source.stall_cycles[index - 1] if index else None
    if stall is not None and stall < (source.accept_cycles[start] if since is None else since):
        stall = None
    every_cycle = False
    if stall is not None:
        after = bisect.bisect_right(source.accept_cycles, stall)
        every_cycle = trailer + 1 - after == cycle - stall
    return {
        "trailer_in": cycle,
        "trailer_out": out,
        "last_stall": stall,
        "beat_every_cycle_since": every_cycle,
    }


def short_row_view(last_row: int) -> int:
    """Pixels of a view whose last row holds last_row pixels."""
    return SHORT_ROW_FULL_ROWS * SHORT_ROW_LEN + last_row


@cocotb.test()
async def stream_short_row_then_tiny(dut):
    """A view whose last row has one pixel, a view of one pixel and a full view, output ready:
    s_axis_tready high in every cycle."""
    env = await started(dut, link=LinkModel("greedy", seed=named("short_tiny_link")))
    await run_short_row_groups(env, [(short_row_view(1), 1, SHORT_ROW_FULL_VIEW)], "short_row_then_tiny")


@cocotb.test()
async def stream_short_row_tiny_pairs(dut):
    """Two pairs of a short-last-row view and a view of one pixel, then a full view."""
    env = await started(dut, link=LinkModel("greedy", seed=named("short_pairs_link")))
    groups = [(short_row_view(1), 1, short_row_view(1), 1, SHORT_ROW_FULL_VIEW)]
    await run_short_row_groups(env, groups, "short_row_tiny_pairs")


@cocotb.test()
async def stream_short_row_two_tiny(dut):
    """A short-last-row view, two views of one pixel, then a full view."""
    env = await started(dut, link=LinkModel("greedy", seed=named("short_two_tiny_link")))
    await run_short_row_groups(env, [(short_row_view(1), 1, 1, SHORT_ROW_FULL_VIEW)], "short_row_two_tiny")


@cocotb.test()
async def stream_short_row_tiny_stalls(dut):
    """A short-last-row view, a view shorter than a row and a full view, with the sizes given in
    VHC_PCD_SHORT_ROW (pixels in the last row, pixels in the tiny view) and m_axis_tready low in
    10% of cycles at random."""
    last_row, tiny = (int(part) for part in os.environ["VHC_PCD_SHORT_ROW"].split(","))
    ready = ReadyPattern("random", seed=named("short_stalls_ready"), probability=0.1)
    env = await started(dut, link=LinkModel("greedy", seed=named("short_stalls_link")), ready=ready)
    key = f"short_row_tiny_stalls_{last_row}_{tiny}"
    await run_short_row_groups(env, [(short_row_view(last_row), tiny, SHORT_ROW_FULL_VIEW)], key)


@cocotb.test()
async def stream_short_row_tiny_random(dut):
    """Groups of a short-last-row view, a view shorter than a row and a full view, each size
    drawn at random, with m_axis_tready low in 10% of cycles at random."""
    ready = ReadyPattern("random", seed=named("short_random_ready"), probability=0.1)
    env = await started(dut, link=LinkModel("greedy", seed=named("short_random_link")), ready=ready)
    rng = pcd_data.rng_for(named("short_random_sizes"))
    groups = []
    for _ in range(SHORT_ROW_RANDOM_GROUPS):
        # Draw both sizes log-uniform from 1 to ROW_LEN - 1, so that small ones are common
        last_row, tiny = (int(value) for value in np.exp(rng.uniform(0.0, np.log(SHORT_ROW_LEN - 1), 2)))
        groups.append((short_row_view(last_row), tiny, SHORT_ROW_FULL_VIEW))
    await run_short_row_groups(env, groups, "short_row_tiny_random")


@cocotb.test()
async def stream_short_row_many_tiny(dut):
    """A view whose last row is short, four or more views shorter than a row and a full view,
    from the case named in VHC_PCD_MANY_TINY: s_axis_tready high in every cycle."""
    case = os.environ["VHC_PCD_MANY_TINY"]
    last_row, tiny, stalls = SHORT_ROW_MANY_TINY_CASES[case]
    ready = ReadyPattern("random", seed=named("many_tiny_ready"), probability=0.1) if stalls else None
    env = await started(dut, link=LinkModel("worst", seed=named("many_tiny_link")), ready=ready)
    group = (short_row_view(last_row), *tiny, SHORT_ROW_FULL_VIEW)
    await run_short_row_groups(env, [group], f"short_row_many_tiny_{case}", READY_LOW_LIMIT)


@cocotb.test()
async def stream_short_row_four_tiny(dut):
    """A short-last-row view, four views of one pixel, then a full view, output ready:
    s_axis_tready high in every cycle."""
    env = await started(dut, link=LinkModel("greedy", seed=named("short_four_tiny_link")))
    groups = [(short_row_view(1), 1, 1, 1, 1, SHORT_ROW_FULL_VIEW)]
    await run_short_row_groups(env, groups, "short_row_four_tiny", READY_LOW_LIMIT)


@cocotb.test()
async def stream_drain_with_backlog(dut):
    """A view, four views shorter than a row, a view of one row, four more and a full view,
    from the case named in VHC_PCD_BACKLOG, the link paused before the first view's last row:
    s_axis_tready high in every cycle. Where input ready falls during the first drain, the
    one-row view's drain starts with beats in the input FIFO, which the test confirms from
    the handshakes."""
    case = os.environ["VHC_PCD_BACKLOG"]
    first_view, tiny, stalls = DRAIN_BACKLOG_CASES[case]
    ready = ReadyPattern("random", seed=named("backlog_ready"), probability=0.1) if stalls else None
    env = await started(dut, link=LinkModel("greedy", seed=named("backlog_link")), ready=ready)
    views = (first_view, *(tiny,) * BACKLOG_TINY_VIEWS, BACKLOG_ROW_VIEW, *(tiny,) * BACKLOG_TINY_VIEWS)
    group = (*views, SHORT_ROW_FULL_VIEW)
    key = f"drain_with_backlog_{case}"
    row_view = BACKLOG_TINY_VIEWS + 1

    def backlog(starts) -> None:
        # Both drains, seen from the ports
        first = drain_start(env, starts[0], group, 0)
        second = drain_start(env, starts[0], group, row_view, since=first["trailer_in"])
        env.log.info(f"stream: {key}: first drain from {first}, one-row view's drain from {second}")
        save_results(f"{key}_drains", {"first": first, "one_row_view": second})

        # A stall during the first drain leaves the input FIFO full, and it cannot empty while a
        # beat arrives in every cycle, so the next drain starts with beats in it. With no stall
        # there is no backlog, and the one-row view's drain meets an empty input FIFO.
        if second["last_stall"] is None:
            env.log.info(f"stream: {key}: input ready high in every cycle from the first drain to the one-row view's")
            return
        assert second["beat_every_cycle_since"], (
            f"a cycle without an input beat between the stall at cycle {second['last_stall']} and the one-row "
            f"view's trailer at cycle {second['trailer_in']}, so its drain may start with an empty input FIFO"
        )

    await run_short_row_groups(env, [group], key, READY_LOW_LIMIT, PAUSE_ROWS, backlog)


@cocotb.test()
async def stream_many_views_one_drain(dut):
    """A view, a run of views shorter than a row and a full view, from the case named in
    VHC_PCD_ONE_DRAIN, the link paused before the first view's last row, so the run arrives at
    the full rate during that row's drain: s_axis_tready high in every cycle."""
    case = os.environ["VHC_PCD_ONE_DRAIN"]
    first_view, tiny = ONE_DRAIN_CASES[case]
    env = await started(dut, link=LinkModel("greedy", seed=named("one_drain_link")))
    group = (first_view, *tiny, SHORT_ROW_FULL_VIEW)
    key = f"many_views_one_drain_{case}"

    def drain(starts) -> None:
        figures = drain_start(env, starts[0], group, 0)
        env.log.info(f"stream: {key}: drain from {figures}")
        save_results(f"{key}_drain", figures)

    await run_short_row_groups(env, [group], key, READY_LOW_LIMIT, PAUSE_ROWS, drain)


@cocotb.test()
async def stream_many_views_random(dut):
    """Groups of a view whose last row is short, four to eight views of 0 to 23 pixels and a
    full view, sizes drawn at random, the link paused before the short row, m_axis_tready low
    in 10% of cycles at random: s_axis_tready high in every cycle."""
    ready = ReadyPattern("random", seed=named("one_drain_random_ready"), probability=0.1)
    env = await started(dut, link=LinkModel("greedy", seed=named("one_drain_random_link")), ready=ready)
    rng = pcd_data.rng_for(named("one_drain_random_sizes"))
    groups = []
    for _ in range(ONE_DRAIN_RANDOM_GROUPS):
        # Draw the short row log-uniform from 1 to ROW_LEN - 1, so that small ones are common
        last_row = int(np.exp(rng.uniform(0.0, np.log(SHORT_ROW_LEN - 1))))
        count = int(rng.integers(ONE_DRAIN_RANDOM_VIEWS[0], ONE_DRAIN_RANDOM_VIEWS[1] + 1))
        tiny = rng.integers(0, ONE_DRAIN_RANDOM_PIXELS + 1, count).tolist()
        groups.append((short_row_view(last_row), *tiny, SHORT_ROW_FULL_VIEW))
    await run_short_row_groups(env, groups, "many_views_random", READY_LOW_LIMIT, PAUSE_ROWS)


def longest_run(cycles) -> int:
    """Most beats in consecutive cycles."""
    cycles = np.asarray(cycles, dtype=np.int64)
    if cycles.size == 0:
        return 0
    breaks = np.flatnonzero(np.diff(cycles) != 1)
    edges = np.concatenate([[-1], breaks, [cycles.size - 1]])
    return int(np.diff(edges).max())


@cocotb.test()
async def stream_backlog_payout(dut):
    """View A of two rows at MAX_ROW_LEN, its first row at 0.8 beats a cycle, then one
    full-rate run of A's last row, its trailer and empty views, empty views at 0.8 beats a
    cycle and a full view, m_axis_tready low in 10% of cycles: every view out and
    s_axis_tready high in every cycle, with the largest backlog of the ports reported."""
    link = LinkModel("steady", seed=named("payout_link"))
    ready = ReadyPattern("random", seed=named("payout_ready"), probability=0.1)
    env = await started(dut, link=link, ready=ready)
    await env.configure(enable=True, num_rows=PAYOUT_NUM_ROWS)
    row_len = env.model.row_len
    assert row_len == env.max_row_len == PAYOUT_ROW_LEN, f"the pattern is set at MAX_ROW_LEN {PAYOUT_ROW_LEN}"
    pixels = geometry(env)
    key = "backlog_payout"
    env.source.watch_ready()
    first = env.cycle
    start = env.source.position

    # Send A's header and first row at 0.8 beats a cycle, so the allowance stays full
    _, (data, user, last) = env.numbered_view(pcd_data.random_counts(named("payout_first"), pixels))
    split = 1 + row_len
    env.send(data[:split], user[:split], last[:split])

    # Send the rest as early as the envelope allows: a full-rate run, then 0.8 beats a cycle
    link.pause_until_full()
    link.switch("greedy")
    env.send(data[split:], user[split:], last[split:])
    for number in range(PAYOUT_EMPTY_VIEWS):
        env.send_view(pcd_data.random_counts(named(f"payout_empty_{number}"), 0))
    env.send_view(pcd_data.random_counts(named("payout_last"), pixels))
    sizes = [pixels, *(0,) * PAYOUT_EMPTY_VIEWS, pixels]
    beats = sum(sizes) + 2 * len(sizes)
    env.log.info(f"stream: {key}: views of {compact_sizes(sizes)} pixels, {beats} beats")

    await env.wait_idle()
    env.source.monitor = False
    cycles = env.cycle - first
    accepted = env.source.accept_cycles[start : start + beats]
    plan = np.array(env.source.release[start : start + beats], dtype=np.int64)

    def payout() -> None:
        # Confirm the link's plan: no full-rate run before A's last row, one run of RUN_MAX
        # beats from it, and empty views long after the run
        run = plan[split : split + RUN_MAX]
        last_empty = pixels + 2 + 2 * PAYOUT_EMPTY_VIEWS - 1
        before = longest_run(plan[:split])
        assert before <= 4, f"A's first row arrived in runs of up to {before} beats, not at 0.8 beats a cycle"
        full_rate = longest_run(plan[split:]) == RUN_MAX and run[-1] - run[0] == RUN_MAX - 1
        assert full_rate, f"no full-rate run of {RUN_MAX} beats from A's last row"
        steady = int(plan[last_empty] - run[-1])
        assert steady >= PAYOUT_STEADY_CYCLES, f"empty views for {steady} cycles after the run"

        # Measure the backlog of accepted beats not yet out, from the handshakes
        taken = np.array(accepted, dtype=np.int64)
        left = np.array(env.sink.cycles, dtype=np.int64)
        backlog = np.arange(1, taken.size + 1) - np.searchsorted(left, taken, side="right")
        peak = int(backlog.argmax())
        run_start = int(taken[split])

        def backlog_at(cycle: int) -> int:
            return int(np.searchsorted(taken, cycle, side="right") - np.searchsorted(left, cycle, side="right"))

        figures = {
            "run_start": run_start,
            "empty_views_after_run_cycles": steady,
            "largest_backlog_beats": int(backlog[peak]),
            "largest_backlog_after_run_start_cycles": int(taken[peak]) - run_start,
            "backlog_at_run_end": backlog_at(run_start + RUN_MAX - 1),
            "backlog_at_payout_end": backlog_at(run_start + PAYOUT_CYCLES - 1),
            "payout_cycles": PAYOUT_CYCLES,
        }
        env.log.info(f"stream: {key}: {figures}")
        save_results(f"{key}_backlog", figures)

    await check_ready_run(
        env, len(sizes), PAYOUT_EMPTY_VIEWS, accepted, cycles, [ready_figures(env.source)], READY_LOW_LIMIT, key, payout
    )


# Pairs of a short view of two rows of two and an empty view, at the full rate, fewer views
# than the small build's 8-bit counters hold
SHORT_EMPTY_PAIRS = 120

# Pairs of a view of three pixels (ROW_LEN 2, NUM_ROWS 2) and a view of one pixel, at the full
# rate: as many as the small build's 8-bit VIEW_IN and VIEW_OUT counters hold
ROW_TWO_PAIRS = ((1 << SMALL_PARAMETERS["COUNT_W"]) - 1) // 2


async def run_full_rate_views(env: PcdEnv, sizes, key: str, name: str) -> None:
    """Views at ROW_LEN 2 and NUM_ROWS 2, counts drawn from seeds named after name, in one
    full-rate run from a full allowance with the output ready: s_axis_tready high in every
    cycle and every trailer within ROW_LEN + 64 cycles of its handshake."""
    await env.configure(enable=True, row_len=2, num_rows=2)
    await ClockCycles(env.dut.clk, ENVELOPE_REFILL)
    env.source.watch_ready()
    first = env.cycle
    for number, size in enumerate(sizes):
        env.send_view(pcd_data.random_counts(named(f"{name}_{number}"), size))
    beats = sum(sizes) + 2 * len(sizes)
    env.log.info(f"stream: {key}: {len(sizes)} views, {beats} beats at the full rate")
    await env.wait_idle()
    env.source.monitor = False
    accepted = env.source.accept_cycles[-beats:]
    limit = env.model.row_len + LATENCY_MARGIN
    shorts = sum(1 for size in sizes if size < geometry(env))
    failures = []
    try:
        parts = [ready_figures(env.source)]
        cycles = env.cycle - first
        await check_ready_run(env, len(sizes), shorts, accepted, cycles, parts, READY_LOW_LIMIT, key)
    except AssertionError as failure:
        failures.append(str(failure))
    worst, measured = env.latency()
    env.log.info(f"stream: {key}: worst latency {worst} cycles over {measured} views, limit {limit}")
    if measured != len(sizes):
        failures.append(f"latency measured on {measured} of {len(sizes)} views")
    if worst > limit:
        failures.append(f"worst latency {worst} cycles, limit {limit}")
    assert not failures, "; ".join(failures)


@cocotb.test()
async def stream_short_then_empty(dut):
    """Views of ROW_LEN 2 and NUM_ROWS 2 whose last row has one pixel, each followed by an empty
    view, in one full-rate run with the output ready: s_axis_tready high in every cycle, and
    every trailer within ROW_LEN + 64 cycles of its handshake."""
    env = await started(dut, link=LinkModel("greedy", seed=named("short_empty_link")))
    await run_full_rate_views(env, [3, 0] * SHORT_EMPTY_PAIRS, "short_then_empty", "short_empty")


@cocotb.test()
async def stream_row_two_pairs(dut):
    """Pairs of a view of ROW_LEN 2 and NUM_ROWS 2 whose last row has one pixel and a view of
    one pixel, in one full-rate run with the output ready: s_axis_tready high in every cycle,
    and every trailer within ROW_LEN + 64 cycles of its handshake."""
    env = await started(dut, link=LinkModel("greedy", seed=named("row_two_link")))
    await run_full_rate_views(env, [3, 1] * ROW_TWO_PAIRS, "row_two_pairs", "row_two")


# Pytest entry points


def test_pcd_stream_flux_sweep():
    run_test(PCD_SMALL, MODULE, "stream_flux_sweep", seed=named("pcd_flux_sweep"))


def test_pcd_stream_random_tables():
    run_test(PCD_SMALL, MODULE, "stream_random_tables", seed=named("pcd_random_tables"))


def test_pcd_stream_bad_pixels():
    run_test(PCD_SMALL, MODULE, "stream_bad_pixels", seed=named("pcd_bad_pixels"))


def test_pcd_stream_invalid_causes():
    run_test(PCD_SMALL, MODULE, "stream_invalid_causes", seed=named("pcd_invalid_causes"))


def test_pcd_stream_identity():
    run_test(PCD_SMALL, MODULE, "stream_identity", seed=named("pcd_identity"))


def test_pcd_stream_geometry():
    run_test(PCD_SMALL, MODULE, "stream_geometry", seed=named("pcd_geometry"))


def test_pcd_stream_short_views():
    run_test(PCD_SMALL, MODULE, "stream_short_views", seed=named("pcd_short_views"))


def test_pcd_stream_long_and_unterminated():
    run_test(PCD_SMALL, MODULE, "stream_long_and_unterminated", seed=named("pcd_long_unterminated"))


def test_pcd_stream_crc_and_gaps():
    run_test(PCD_SMALL, MODULE, "stream_crc_and_gaps", seed=named("pcd_crc_gaps"))


def test_pcd_stream_orphans_and_enable():
    run_test(PCD_SMALL, MODULE, "stream_orphans_and_enable", seed=named("pcd_orphans_enable"))


def test_pcd_stream_back_to_back():
    run_test(PCD_SMALL, MODULE, "stream_back_to_back", seed=named("pcd_back_to_back"))


def test_pcd_stream_idle_after_view():
    run_test(PCD_SMALL, MODULE, "stream_idle_after_view", seed=named("pcd_idle_after_view"))


def test_pcd_stream_header_gap():
    run_test(PCD_SMALL, MODULE, "stream_header_gap", seed=named("pcd_header_gap"))


def test_pcd_stream_header_gap_swap():
    run_test(PCD_SMALL, MODULE, "stream_header_gap_swap", seed=named("pcd_header_gap_swap"))


def test_pcd_stream_mixed():
    run_test(PCD_SMALL, MODULE, "stream_mixed", seed=named("pcd_mixed"))


def test_pcd_stream_long_stalls():
    run_test(PCD_SMALL, MODULE, "stream_long_stalls", seed=named("pcd_long_stalls"))


def test_pcd_stream_latency():
    run_test(PCD_SMALL, MODULE, "stream_latency", seed=named("pcd_latency"))


def test_pcd_stream_latency_full():
    run_test(PCD_FULL, MODULE, "stream_latency", seed=named("pcd_latency_full"))


def test_pcd_stream_throughput_small():
    run_test(PCD_SMALL, MODULE, "stream_throughput", seed=named("pcd_throughput_small"))


def test_pcd_stream_throughput():
    run_test(PCD_FULL, MODULE, "stream_throughput", seed=named("pcd_throughput"))


def test_pcd_stream_throughput_tiny_views_small():
    run_test(PCD_SMALL, MODULE, "stream_throughput_tiny_views", seed=named("pcd_throughput_tiny_small"))


def test_pcd_stream_throughput_tiny_views():
    run_test(PCD_FULL, MODULE, "stream_throughput_tiny_views", seed=named("pcd_throughput_tiny"))


def test_pcd_stream_short_row_then_tiny():
    run_test(PCD_FULL, MODULE, "stream_short_row_then_tiny", seed=named("pcd_short_row_then_tiny"))


def test_pcd_stream_short_row_tiny_pairs():
    run_test(PCD_FULL, MODULE, "stream_short_row_tiny_pairs", seed=named("pcd_short_row_tiny_pairs"))


def test_pcd_stream_short_row_two_tiny():
    run_test(PCD_FULL, MODULE, "stream_short_row_two_tiny", seed=named("pcd_short_row_two_tiny"))


@pytest.mark.parametrize("last_row,tiny", SHORT_ROW_SIZES, ids=[f"{row}-{tiny}" for row, tiny in SHORT_ROW_SIZES])
def test_pcd_stream_short_row_tiny_stalls(last_row, tiny):
    run_test(
        PCD_FULL,
        MODULE,
        "stream_short_row_tiny_stalls",
        seed=named(f"pcd_short_row_tiny_stalls_{last_row}_{tiny}"),
        extra_env={"VHC_PCD_SHORT_ROW": f"{last_row},{tiny}"},
    )


def test_pcd_stream_short_row_tiny_random():
    run_test(PCD_FULL, MODULE, "stream_short_row_tiny_random", seed=named("pcd_short_row_tiny_random"))


@pytest.mark.parametrize("case", list(SHORT_ROW_MANY_TINY_CASES))
def test_pcd_stream_short_row_many_tiny(case):
    run_test(
        PCD_FULL,
        MODULE,
        "stream_short_row_many_tiny",
        seed=named(f"pcd_short_row_many_tiny_{case}"),
        extra_env={"VHC_PCD_MANY_TINY": case},
    )


def test_pcd_stream_short_row_four_tiny():
    run_test(PCD_FULL, MODULE, "stream_short_row_four_tiny", seed=named("pcd_short_row_four_tiny"))


@pytest.mark.parametrize("case", list(DRAIN_BACKLOG_CASES))
def test_pcd_stream_drain_with_backlog(case):
    run_test(
        PCD_FULL,
        MODULE,
        "stream_drain_with_backlog",
        seed=named(f"pcd_drain_with_backlog_{case}"),
        extra_env={"VHC_PCD_BACKLOG": case},
    )


@pytest.mark.parametrize("case", list(ONE_DRAIN_CASES))
def test_pcd_stream_many_views_one_drain(case):
    run_test(
        PCD_FULL,
        MODULE,
        "stream_many_views_one_drain",
        seed=named(f"pcd_many_views_one_drain_{case}"),
        extra_env={"VHC_PCD_ONE_DRAIN": case},
    )


def test_pcd_stream_many_views_random():
    run_test(PCD_FULL, MODULE, "stream_many_views_random", seed=named("pcd_many_views_random"))


def test_pcd_stream_short_then_empty():
    run_test(PCD_SMALL, MODULE, "stream_short_then_empty", seed=named("pcd_short_then_empty"))


def test_pcd_stream_row_two_pairs():
    run_test(PCD_SMALL, MODULE, "stream_row_two_pairs", seed=named("pcd_row_two_pairs"))


@pytest.mark.parametrize("seed", PAYOUT_SEEDS)
def test_pcd_stream_backlog_payout(seed):
    run_test(PCD_FULL, MODULE, "stream_backlog_payout", seed=named(f"pcd_backlog_payout_{seed}"))
