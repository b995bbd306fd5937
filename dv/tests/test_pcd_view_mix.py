"""Photon-counting engine random view mix at the link envelope."""

from __future__ import annotations

import bisect
import json
import os
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from tb.pcd_env import CLOCK_NS, RUN_MAX, LinkModel, PcdEnv, ReadyPattern
from test_pcd_stream import (
    DEAD_TIME_MEAN,
    FULL_SCALE_COUNT,
    PCD_FULL,
    READY_LOW_LIMIT,
    check_ready_run,
    named,
    random_tables,
    ready_figures,
    started,
)
from tb.runner import run_test
from tests.cases import pcd_data

MODULE = Path(__file__).stem
SEQUENCE_FILE = "pcd_view_mix_sequence.json"
FIGURES_FILE = "pcd_view_mix_figures.json"

# Row lengths, m_axis_tready (always high, low in 10% of cycles, or either per burst) and
# bursts of each case
VARIANTS = {
    "row_512": {"row_lens": (512,), "ready": "always", "bursts": 100},
    "row_512_stalls": {"row_lens": (512,), "ready": "random", "bursts": 100},
    "narrow_rows": {"row_lens": (200, 201, 511), "ready": "either", "bursts": 100},
}
OUTPUT_LOW_SHARE = 0.1

# Burst shapes: segments per burst, rows per view, the longest run of views shorter than a row
SEGMENTS_MAX = 6
NUM_ROWS_CHOICES = (1, 2, 3, 3, 4, 4, 4, 6, 8)
FEW_ROWS_MAX = 3
TINY_RUN_MAX = 300
SEGMENT_KINDS = ("full", "short_row", "few_rows", "tiny_run")
SEGMENT_WEIGHTS = (0.2, 0.25, 0.15, 0.4)

# Idle link between bursts: a short gap keeps the link model and part of its allowance, a
# refill gap of at least 320 cycles gives back the whole allowance, so the geometry, the link
# model and the output pattern can change there
SHORT_GAP_MAX = 300
REFILL_GAP_MIN = 400
REFILL_GAP_MAX = 1500
REFILL_SHARE = 0.4
RUN_MIN = 64

# Views listed around the longest s_axis_tready low run, and before every run
CONTEXT_AFTER = 2
RECENT_ROWS = 2
RECENT_SPARE = 64
RECENT_MAX = 40


def log_uniform(rng: np.random.Generator, low: int, high: int) -> int:
    """An integer from low to high with a log-uniform draw, so small values are common."""
    if high <= low:
        return low
    return min(int(np.exp(rng.uniform(np.log(low), np.log(high + 1)))), high)


def tiny_size(rng: np.random.Generator, row_len: int) -> int:
    """Pixels of a view shorter than a row: empty, one pixel, or log-uniform up to ROW_LEN - 1."""
    draw = rng.random()
    if draw < 0.25:
        return 0
    if draw < 0.5 or row_len <= 2:
        return 1
    return log_uniform(rng, 2, row_len - 1)


def draw_segment(rng: np.random.Generator, row_len: int, num_rows: int) -> tuple[str, list[int]]:
    """One segment of a burst: a full view, a view with a short last row, a view of one or a few
    rows, or a run of 1 to TINY_RUN_MAX views shorter than a row."""
    kind = str(rng.choice(SEGMENT_KINDS, p=SEGMENT_WEIGHTS))
    pixels = row_len * num_rows
    if kind == "few_rows" and num_rows < 2:
        kind = "full"
    if kind == "full":
        return kind, [pixels]
    if kind == "short_row":
        return kind, [(num_rows - 1) * row_len + log_uniform(rng, 1, row_len - 1)]
    if kind == "few_rows":
        rows = int(rng.integers(1, min(FEW_ROWS_MAX, num_rows - 1) + 1))
        extra = 0 if rng.random() < 0.3 else log_uniform(rng, 1, row_len - 1)
        return kind, [rows * row_len + extra]
    return kind, [tiny_size(rng, row_len) for _ in range(log_uniform(rng, 1, TINY_RUN_MAX))]


def draw_link(rng: np.random.Generator) -> dict:
    """A link model at the envelope's worst: full-rate runs of 1,280 beats or of a random length,
    or every beat as early as the envelope allows."""
    draw = rng.random()
    if draw < 0.5:
        return {"mode": "worst", "run": RUN_MAX}
    if draw < 0.75:
        return {"mode": "worst", "run": int(rng.integers(RUN_MIN, RUN_MAX + 1))}
    return {"mode": "greedy", "run": RUN_MAX}


def draw_sequence(name: str, row_lens, ready: str, bursts: int, max_pixels: int) -> list[dict]:
    """Bursts of views, each with the gap before it, its geometry, link model and output ready."""
    rng = pcd_data.rng_for(name)
    sequence = []
    row_len = num_rows = None
    link = output = None
    for number in range(bursts):
        refill = number == 0 or rng.random() < REFILL_SHARE
        if refill:
            gap = int(rng.integers(REFILL_GAP_MIN, REFILL_GAP_MAX + 1))
            row_len = int(rng.choice(row_lens))
            num_rows = int(rng.choice([rows for rows in NUM_ROWS_CHOICES if rows * row_len <= max_pixels]))
            link = draw_link(rng)
            output = ready if ready != "either" else str(rng.choice(["always", "random"]))
        else:
            gap = int(rng.integers(0, SHORT_GAP_MAX + 1))
        segments = [draw_segment(rng, row_len, num_rows) for _ in range(int(rng.integers(1, SEGMENTS_MAX + 1)))]
        sequence.append(
            {
                "gap": gap,
                "refill": refill,
                "row_len": row_len,
                "num_rows": num_rows,
                "link": link,
                "ready": output,
                "segments": segments,
            }
        )
    return sequence


def describe_sizes(sizes, row_len: int, num_rows: int) -> str:
    """View sizes in pixels, each run of views shorter than a row folded into one entry."""
    parts = []
    tiny = []
    for size in list(sizes) + [None]:
        if size is not None and size < row_len:
            tiny.append(size)
            continue
        if tiny:
            empty = tiny.count(0)
            single = tiny.count(1)
            parts.append(f"{len(tiny)} tiny ({empty} empty, {single} of 1, largest {max(tiny)})")
            tiny = []
        if size is not None:
            rows, column = divmod(size, row_len)
            parts.append("full" if size == row_len * num_rows else f"{size} ({rows} rows + {column})")
    return ", ".join(parts)


def run_context(env: PcdEnv, start: int, length: int) -> dict:
    """The views around a run of s_axis_tready low: those whose trailers came before the run,
    back to the last view of a row or more of the same geometry, and the first views whose
    headers came after it."""
    views = [view for view in env.model.views if view.close_cycle is not None]
    before = [index for index, view in enumerate(views) if view.close_cycle < start]
    if not before:
        return {}
    last = before[-1]
    shape = (views[last].row_len, views[last].num_rows)
    first = last
    while first > 0 and views[first].pixels < shape[0]:
        if (views[first - 1].row_len, views[first - 1].num_rows) != shape:
            break
        first -= 1
    after = [index for index, view in enumerate(views) if view.header_cycle > start + length]
    stop = after[CONTEXT_AFTER - 1] if len(after) >= CONTEXT_AFTER else len(views) - 1
    return {
        "first_view": first,
        "views": [
            {"pixels": view.pixels, "header": view.header_cycle, "trailer": view.close_cycle}
            for view in views[first : stop + 1]
        ],
        "row_len": shape[0],
        "num_rows": shape[1],
        "before": describe_sizes([view.pixels for view in views[first : last + 1]], *shape),
        "during_and_after": describe_sizes([view.pixels for view in views[last + 1 : stop + 1]], *shape),
    }


class ReadyRuns:
    """Every run of s_axis_tready low, as (first cycle, length), from the signal's changes.

    Cycles count as the source counts them, so the lengths and first cycles match its own
    figures.
    """

    def __init__(self, env: PcdEnv):
        self.env = env
        self.runs = []
        self.offset = None
        self.fell = None

    async def start(self) -> None:
        await RisingEdge(self.env.dut.clk)
        await ReadOnly()
        self.offset = self.env.cycle - round(get_sim_time("ns")) // CLOCK_NS
        cocotb.start_soon(self._watch())

    def now(self) -> int:
        return round(get_sim_time("ns")) // CLOCK_NS + self.offset

    async def _watch(self) -> None:
        signal = self.env.dut.s_axis_tready
        if not int(signal.value):
            self.fell = self.now()
        while True:
            await signal.value_change
            if int(signal.value):
                if self.fell is not None:
                    self.runs.append((self.fell, self.now() - self.fell))
                self.fell = None
            else:
                self.fell = self.now()


def describe_run(env: PcdEnv, start: int, length: int, closes: list[int]) -> dict:
    """A run of s_axis_tready low with the views before it: the last view of a row or more whose
    trailer came before the run, how many views shorter than a row followed it, and every view
    whose trailer came from two rows and 64 cycles before the run to its end, as (pixels,
    trailer cycle less the run's first cycle)."""
    views = env.model.views
    last = bisect.bisect_left(closes, start) - 1
    if last < 0:
        return {"start": start, "length": length}
    row_len = views[last].row_len
    big = last
    while big > 0 and views[big].pixels < row_len and views[big - 1].row_len == row_len:
        big -= 1
    first = bisect.bisect_left(closes, start - RECENT_ROWS * row_len - RECENT_SPARE)
    stop = bisect.bisect_right(closes, start + length)
    return {
        "start": start,
        "length": length,
        "view": last,
        "row_len": row_len,
        "num_rows": views[last].num_rows,
        "row_view": big,
        "row_view_pixels": views[big].pixels,
        "cycles_after_row_view": start - views[big].close_cycle,
        "shorter_than_row_after_it": last - big,
        "recent": [(views[index].pixels, closes[index] - start) for index in range(first, stop)][-RECENT_MAX:],
    }


def write_json(name: str, value) -> None:
    (Path.cwd() / name).write_text(json.dumps(value, indent=1) + "\n")


async def wait_link_idle(env: PcdEnv) -> None:
    """Wait until every queued input beat has been accepted, then move the link model's clock
    past the cycles its beats were stalled.

    The source delays every later beat by each stall, which would otherwise also delay the
    next burst by every stall so far. Moving the link's history later by the stalls keeps it
    at or after the real one, so the envelope still holds for the beats that follow.
    """
    while env.source.pending:
        await ClockCycles(env.dut.clk, 16)
    env.source.carry_stalls()
    env.check()


@cocotb.test()
async def stream_view_mix(dut):
    """Random bursts of full views, views with a short last row, views of a few rows and runs of
    views shorter than a row, at the link's worst envelope with idle gaps between bursts, for
    the case in VHC_PCD_VIEW_MIX: every beat, view and counter checked, and s_axis_tready high
    in every cycle. VHC_PCD_VIEW_MIX_BURSTS and VHC_PCD_VIEW_MIX_ROW_LENS (a comma list) change
    the case's number of bursts and row lengths for a sweep over many seeds, and
    VHC_PCD_VIEW_MIX_SEQUENCE names a sequence file that a run wrote, to send its bursts again."""
    case = os.environ["VHC_PCD_VIEW_MIX"]
    variant = VARIANTS[case]
    bursts = int(os.environ.get("VHC_PCD_VIEW_MIX_BURSTS", variant["bursts"]))
    row_lens = variant["row_lens"]
    if "VHC_PCD_VIEW_MIX_ROW_LENS" in os.environ:
        row_lens = tuple(int(part) for part in os.environ["VHC_PCD_VIEW_MIX_ROW_LENS"].split(","))
    env = await started(dut, link=LinkModel("worst", seed=named("link_0")))
    if "VHC_PCD_VIEW_MIX_SEQUENCE" in os.environ:
        sequence = json.loads(Path(os.environ["VHC_PCD_VIEW_MIX_SEQUENCE"]).read_text())["bursts"]
    else:
        sequence = draw_sequence(named("sequence"), row_lens, variant["ready"], bursts, env.max_pixels)
    write_json(SEQUENCE_FILE, {"case": case, "seed": os.environ.get("VHC_SEED_NAME"), "bursts": sequence})

    # Load a random table set with bad pixels, so repairs meet the ends of short views, over
    # the pixels of the largest view drawn
    await env.configure(enable=True, rate_scale=pcd_data.rate_scale_for(DEAD_TIME_MEAN, FULL_SCALE_COUNT))
    tables = random_tables(env, named("tables"), table_id=0x3D00)
    await env.load(tables, pixels=max(NUM_ROWS_CHOICES) * env.max_row_len)

    runs = ReadyRuns(env)
    await runs.start()
    first = env.cycle
    views = shorts = 0
    parts = []
    records = []
    for number, burst in enumerate(sequence):
        # Leave the link idle for the burst's gap, changing the settings on a refill
        await wait_link_idle(env)
        if burst["refill"]:
            await env.configure(row_len=burst["row_len"], num_rows=burst["num_rows"])
            link = burst["link"]
            env.set_link(LinkModel(link["mode"], seed=named(f"link_{number}"), run=link["run"]))
            if burst["ready"] == "random":
                env.set_ready(ReadyPattern("random", seed=named(f"ready_{number}"), probability=OUTPUT_LOW_SHARE))
            else:
                env.set_ready(ReadyPattern("always"))
        await ClockCycles(dut.clk, burst["gap"])

        # Start the burst's ready figures once any run of s_axis_tready low has ended
        while env.source.ready_low_run:
            await ClockCycles(dut.clk, 1)
        if number:
            parts.append(ready_figures(env.source))
            records[-1].update(parts[-1])
        env.source.watch_ready()

        # Queue the burst's views back to back
        sizes = [size for _, segment in burst["segments"] for size in segment]
        for index, size in enumerate(sizes):
            env.send_view(pcd_data.random_counts(named(f"view_{number}_{index}"), size))
        pixels = burst["row_len"] * burst["num_rows"]
        views += len(sizes)
        shorts += sum(1 for size in sizes if size < pixels)
        records.append({"burst": number, "start_cycle": env.cycle, "views": len(sizes)})
        env.log.info(
            f"view mix: burst {number} at cycle {env.cycle}: {burst['row_len']} x {burst['num_rows']}, "
            f"gap {burst['gap']}, link {burst['link']['mode']} {burst['link']['run']}, output {burst['ready']}, "
            f"{describe_sizes(sizes, burst['row_len'], burst['num_rows'])}"
        )
        if number % 8 == 7:
            env.log.info(f"view mix: {env.scoreboard.views_checked} of {views} views checked so far")

    await wait_link_idle(env)
    await env.wait_idle()
    parts.append(ready_figures(env.source))
    records[-1].update(parts[-1])
    env.source.monitor = False
    cycles = env.cycle - first

    # Record every run of s_axis_tready low, with the views before it, ahead of the checks
    worst = max(records, key=lambda record: record["longest_run"])
    context = run_context(env, worst["longest_run_start"], worst["longest_run"]) if worst["longest_run"] else {}
    closes = [view.close_cycle for view in env.model.views]
    low_runs = [describe_run(env, start, length, closes) for start, length in runs.runs if start >= first]
    figures = {
        "case": case,
        "views": views,
        "cycles": cycles,
        "longest_low_run": worst["longest_run"],
        "longest_low_run_burst": worst["burst"],
        "longest_low_run_start": worst["longest_run_start"],
        "low_cycles": sum(record["low_cycles"] for record in records),
        "bursts_with_low_runs": sum(1 for record in records if record["longest_run"]),
        "worst_context": context,
        "low_runs": low_runs,
        "longest_low_run_seen_by_changes": max((run["length"] for run in low_runs), default=0),
        "bursts": [{key: value for key, value in record.items() if key != "first_low_cycles"} for record in records],
    }
    write_json(FIGURES_FILE, figures)
    env.log.info(
        f"view mix: {case}: {views} views in {cycles} cycles, longest s_axis_tready low run {worst['longest_run']} "
        f"cycles in burst {worst['burst']} from cycle {worst['longest_run_start']}, "
        f"{figures['bursts_with_low_runs']} of {len(records)} bursts with a low run"
    )
    if context:
        env.log.info(
            f"view mix: views before the longest run: {context['before']}; during and after it: "
            f"{context['during_and_after']}"
        )
    accepted = env.source.accept_cycles
    await check_ready_run(env, views, shorts, accepted, cycles, parts, READY_LOW_LIMIT, f"view_mix_{case}")


@pytest.mark.parametrize("case", list(VARIANTS))
def test_pcd_view_mix(case):
    seed = named(f"pcd_view_mix_{case}")
    run_test(PCD_FULL, MODULE, "stream_view_mix", seed=seed, extra_env={"VHC_PCD_VIEW_MIX": case})
