#!/usr/bin/env python3
"""Coverage report of the test suite."""

from __future__ import annotations

import argparse
import os
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from dataclasses import dataclass
from pathlib import Path

REPO_DIR = Path(__file__).resolve().parents[1]
RTL_DIR = REPO_DIR / "rtl"
CHECKER_DIR = RTL_DIR / "chk"
EXCLUSION_FILE = REPO_DIR / "dv" / "coverage_exclusions.txt"
OUTPUT_DIR = Path(os.environ.get("VHC_COVERAGE_DIR", REPO_DIR / "build" / "coverage")).resolve()
DATA_NAME = "coverage.dat"
TARGET_PERCENT = 90.0

# The RAM simulation models stand in for the ASAP7 macros and are not shipped logic
MODEL_FILES = ("vhc_ram_sp.sv", "vhc_ram_1r1w.sv")

# Verilator point kinds that are arms of a decision
BRANCH_COMMENTS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}

# Name prefixes of the cover-point checkers of the projection compressor and of the engine
COVER_STEMS = ("vhc_pc_cover_", "vhc_cover_")
COVER_PREFIXES = tuple(f"rtl/chk/{stem}" for stem in COVER_STEMS)

# The compressor's assertion checkers, whose cover properties count as well
CHECKER_COVER_GLOB = "vhc_pc_*_chk.sv"

# Checker covers that no input can reach, each with its reason
UNREACHABLE_COVERS = {
    ("rtl/chk/vhc_pc_egress_chk.sv", "banks_full_cover"): (
        "The output holds at most PC_CREDITS = 88 words, skid and read pipeline included, "
        "so the 128-word banks never fill."
    ),
    ("rtl/chk/vhc_pc_egress_chk.sv", "skid_held_cover"): (
        "A second skid word needs the banks short of room or two cycles of two or more words. "
        "The banks keep at least 40 entries free, and only a trailer item makes more than one "
        "word while every trailer item is followed by a header item of one word."
    ),
}

# Each block must reach the target on its own; shared library modules count with the engine
BLOCKS = (("calibration engine", lambda name: not name.startswith(("vhc_pc_", "vhc_pcd_"))),
          ("projection compressor", lambda name: name.startswith("vhc_pc_")),
          ("photon-counting engine", lambda name: name.startswith("vhc_pcd_")))

COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b", re.MULTILINE)
DATA_LINE = re.compile(r"^C '(.*)' (\d+)$")


class CoverageError(RuntimeError):
    """Coverage could not be measured."""


@dataclass(frozen=True)
class Point:
    file: str
    line: int
    column: int
    kind: str
    comment: str
    spans: tuple[int, ...]


@dataclass(frozen=True)
class Exclusion:
    file: str
    line: int
    comment: str | None
    reason: str


def log(message: str) -> None:
    print(f"coverage: {message}", flush=True)


def sim_root() -> Path:
    """Build folder of make test, the same rule as the testbench runner."""
    if "VHC_SIM_DIR" in os.environ:
        return Path(os.environ["VHC_SIM_DIR"]).resolve()
    return REPO_DIR / "build" / "sim"


def data_files(root: Path) -> list[Path]:
    return sorted(root.glob(f"*/runs/*/{DATA_NAME}"))


def newest_input() -> tuple[float, Path]:
    """Newest source of the measured models: RTL, checkers, file lists and waivers."""
    inputs = list(RTL_DIR.rglob("*.sv")) + list(RTL_DIR.glob("*.f"))
    inputs.append(REPO_DIR / "scripts" / "verilator.vlt")
    newest = max(inputs, key=lambda path: path.stat().st_mtime)
    return newest.stat().st_mtime, newest


def run_suite(root: Path) -> int:
    """Run make test after removing data of older runs, so that no stale run is merged."""
    for path in data_files(root):
        path.unlink()
    log("running make test to collect coverage data")
    result = subprocess.run(["make", "test"], cwd=REPO_DIR)
    log(f"make test finished with exit status {result.returncode}")
    return result.returncode


def parse_key(key: str) -> dict[str, str]:
    fields = {}
    for item in key.split("\x01")[1:]:
        name, separator, value = item.partition("\x02")
        if not separator:
            raise CoverageError(f"unparsed coverage key field {item!r}")
        fields[name] = value
    return fields


def parse_spans(text: str | None, line: int) -> tuple[int, ...]:
    if not text:
        return (line,)
    lines = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return tuple(lines)


def read_data(path: Path) -> list[tuple[dict[str, str], int]]:
    records = []
    for number, raw in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not raw or raw.startswith("#"):
            continue
        match = DATA_LINE.match(raw)
        if not match:
            raise CoverageError(f"{path}:{number}: unparsed line {raw[:80]!r}")
        records.append((parse_key(match.group(1)), int(match.group(2))))
    return records


def relative_source(name: str) -> str | None:
    """Repository path of a source named in the data, or None for sources outside the repository."""
    path = Path(name)
    if not path.is_absolute():
        path = REPO_DIR / path
    try:
        return path.resolve().relative_to(REPO_DIR).as_posix()
    except ValueError:
        return None


def in_scope(source: str) -> bool:
    """Shipped RTL only: rtl/*.sv less the RAM models, without the checkers below rtl/chk/."""
    path = Path(source)
    return path.parent == Path("rtl") and path.suffix == ".sv" and path.name not in MODEL_FILES


def read_exclusions() -> list[Exclusion]:
    """Each line names file:line, optionally a point kind, the text on that line and a reason."""
    if not EXCLUSION_FILE.is_file():
        raise CoverageError(f"exclusion file {EXCLUSION_FILE.relative_to(REPO_DIR)} not found")
    exclusions = []
    for number, raw in enumerate(EXCLUSION_FILE.read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in raw.split(" | ")]
        where = f"{EXCLUSION_FILE.name}:{number}"
        if len(parts) != 3 or not all(parts):
            raise CoverageError(f"{where}: expected 'file:line [kind] | text | reason'")
        location, text, reason = parts
        place, _, comment = location.partition(" ")
        file, _, line_text = place.partition(":")
        if not line_text.isdigit():
            raise CoverageError(f"{where}: no line number in {location!r}")
        line = int(line_text)
        source = REPO_DIR / file
        if not source.is_file():
            raise CoverageError(f"{where}: {file} does not exist")
        lines = source.read_text().splitlines()
        if line > len(lines) or text not in lines[line - 1]:
            raise CoverageError(f"{where}: {file}:{line} no longer reads {text!r}, so the exclusion is stale")
        if comment and comment not in BRANCH_COMMENTS | {"block"}:
            raise CoverageError(f"{where}: unknown point kind {comment!r}")
        exclusions.append(Exclusion(file, line, comment or None, reason))
    return exclusions


def cover_files() -> list[Path]:
    """The cover-point checkers and the compressor's assertion checkers."""
    files = sorted(path for stem in COVER_STEMS for path in CHECKER_DIR.glob(f"{stem}*.sv"))
    if not files:
        raise CoverageError(f"no cover-point checkers ({', '.join(f'rtl/chk/{stem}*.sv' for stem in COVER_STEMS)}) found")
    checkers = sorted(CHECKER_DIR.glob(CHECKER_COVER_GLOB))
    if not checkers:
        raise CoverageError(f"no compressor checkers (rtl/chk/{CHECKER_COVER_GLOB}) found")
    return files + checkers


def cover_labels() -> dict[tuple[str, str], int]:
    """Every cover property written in the counted checkers, each counted from zero."""
    labels = {}
    for path in cover_files():
        file = path.relative_to(REPO_DIR).as_posix()
        for label in COVER_LABEL.findall(path.read_text()):
            if (file, label) in labels:
                raise CoverageError(f"cover label {label} appears twice in {file}")
            labels[(file, label)] = 0
    return labels


def cover_name(file: str, label: str) -> str:
    """Report name of a cover: the cover module's stem, or the checker's name without vhc_."""
    name = Path(file).stem
    stem = next((name.removeprefix(prefix) for prefix in COVER_STEMS if name.startswith(prefix)), None)
    return f"{stem if stem is not None else name.removeprefix('vhc_')}.{label}"


def shown(path: Path) -> str:
    """A path relative to the repository where it lies inside it."""
    return path.relative_to(REPO_DIR).as_posix() if path.is_relative_to(REPO_DIR) else str(path)


def percent(hit: int, total: int) -> float:
    return 100.0 * hit / total if total else 100.0


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--no-run", action="store_true", help="report the data as it is, never run make test")
    args = parser.parse_args()

    problems = []
    root = sim_root()
    OUTPUT_DIR.mkdir(parents=True, exist_ok=True)
    tool = shutil.which("verilator_coverage")
    if not tool:
        raise CoverageError("verilator_coverage not found on PATH")

    # Collect data, running the suite when it is missing or older than its sources
    files = data_files(root)
    newest_time, newest_path = newest_input()
    stale = [path for path in files if path.stat().st_mtime < newest_time]
    if not files or stale:
        if args.no_run:
            raise CoverageError(f"coverage data in {root} is missing or older than {newest_path}")
        reason = "missing" if not files else f"older than {newest_path.relative_to(REPO_DIR)}"
        log(f"coverage data in {root} is {reason}")
        if run_suite(root) != 0:
            problems.append("make test failed")
        files = data_files(root)
        if not files:
            raise CoverageError(f"make test wrote no {DATA_NAME} under {root}")
    log(f"merging {len(files)} data files from {root}")

    # Merge with the Verilator tool, then keep its lcov and annotated outputs for reading holes
    merged = OUTPUT_DIR / "merged.dat"
    subprocess.run([tool, "--write", str(merged), *map(str, files)], check=True, stdout=subprocess.DEVNULL)
    subprocess.run([tool, "--write-info", str(OUTPUT_DIR / "merged.info"), str(merged)], check=True,
                   stdout=subprocess.DEVNULL)
    annotate_dir = OUTPUT_DIR / "annotate"
    shutil.rmtree(annotate_dir, ignore_errors=True)
    subprocess.run([tool, "--annotate", str(annotate_dir), "--annotate-points", "--annotate-all",
                    str(merged)], check=True, stdout=subprocess.DEVNULL)

    # Sum each point over instances and builds
    points: dict[Point, int] = defaultdict(int)
    covers = cover_labels()
    cover_sources = {file for file, _ in covers}
    for fields, count in read_data(merged):
        kind = fields.get("t", "")
        source = relative_source(fields.get("f", ""))
        if source is None:
            continue
        if kind == "user" and (source.startswith(COVER_PREFIXES) or source in cover_sources):
            key = (source, fields.get("o", ""))
            if key not in covers:
                raise CoverageError(f"cover point {key[1]} in {source} is not a labelled cover property")
            covers[key] += count
            continue
        if kind not in ("line", "branch") or not in_scope(source):
            continue
        line = int(fields["l"])
        point = Point(source, line, int(fields.get("n", 0)), kind, fields.get("o", ""),
                      parse_spans(fields.get("S"), line))
        points[point] += count

    # Apply exclusions
    exclusions = read_exclusions()
    unused = set(exclusions)
    excluded_lines = set()
    kept: dict[Point, int] = {}
    for point, count in points.items():
        match = [rule for rule in exclusions if rule.file == point.file and rule.line == point.line
                 and rule.comment in (None, point.comment)]
        if match:
            unused.difference_update(match)
            if all(rule.comment is None for rule in match):
                excluded_lines.add((point.file, point.line))
            continue
        kept[point] = count
    for rule in sorted(unused, key=lambda item: (item.file, item.line)):
        problems.append(f"exclusion {rule.file}:{rule.line} matches no coverage point")

    # Count lines and branches per file
    line_counts: dict[tuple[str, int], int] = {}
    branches: dict[str, list[int]] = defaultdict(lambda: [0, 0])
    for point, count in kept.items():
        for line in point.spans:
            if (point.file, line) not in excluded_lines:
                line_counts[(point.file, line)] = max(line_counts.get((point.file, line), 0), count)
        if point.kind == "branch" or point.comment in BRANCH_COMMENTS:
            branches[point.file][0] += count > 0
            branches[point.file][1] += 1
    lines: dict[str, list[int]] = defaultdict(lambda: [0, 0])
    for (file, _), count in line_counts.items():
        lines[file][0] += count > 0
        lines[file][1] += 1

    # Report per file and in total
    report = [f"{'unit':34} {'lines':>16} {'branches':>16}"]
    total_lines = [0, 0]
    total_branches = [0, 0]
    for file in sorted(set(lines) | set(branches)):
        line_hit, line_total = lines[file]
        branch_hit, branch_total = branches[file]
        total_lines = [total_lines[0] + line_hit, total_lines[1] + line_total]
        total_branches = [total_branches[0] + branch_hit, total_branches[1] + branch_total]
        report.append(f"{Path(file).name:34} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
                      f" {branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
    line_percent = percent(*total_lines)
    branch_percent = percent(*total_branches)
    report.append(f"{'total':34} {total_lines[0]:5}/{total_lines[1]:<5} {line_percent:5.1f}%"
                  f" {total_branches[0]:5}/{total_branches[1]:<5} {branch_percent:5.1f}%")
    if not points:
        problems.append("no line or branch point of the shipped RTL in the data")

    # Hold each block to the target on its own
    for block, member in BLOCKS:
        names = [file for file in set(lines) | set(branches) if member(Path(file).name)]
        if not names:
            problems.append(f"no line or branch point of the {block} in the data")
            continue
        block_lines = [sum(lines[file][0] for file in names), sum(lines[file][1] for file in names)]
        block_branches = [sum(branches[file][0] for file in names), sum(branches[file][1] for file in names)]
        block_line_percent = percent(*block_lines)
        block_branch_percent = percent(*block_branches)
        report.append(f"{block:34} {block_lines[0]:5}/{block_lines[1]:<5} {block_line_percent:5.1f}%"
                      f" {block_branches[0]:5}/{block_branches[1]:<5} {block_branch_percent:5.1f}%")
        if block_line_percent < TARGET_PERCENT:
            problems.append(f"{block}: line coverage {block_line_percent:.1f}% is below {TARGET_PERCENT:.0f}%")
        if block_branch_percent < TARGET_PERCENT:
            problems.append(f"{block}: branch coverage {block_branch_percent:.1f}% is below {TARGET_PERCENT:.0f}%")

    report += ["", "excluded (file:line, kind, reason):"]
    report += [f"  {rule.file}:{rule.line} {rule.comment or 'all'}: {rule.reason}" for rule in exclusions]
    report += ["", "not covered (file:line kind):"]
    for point in sorted(kept, key=lambda item: (item.file, item.line, item.column)):
        if kept[point] == 0:
            report.append(f"  {point.file}:{point.line} {point.comment or point.kind}")

    # Report every cover point with its count over the suite
    # An unreachable cover that is hit fails too, because its reason is then wrong.
    for key in sorted(set(UNREACHABLE_COVERS) - set(covers)):
        problems.append(f"unreachable cover {key[1]} ({key[0]}) is not a cover property there")
    report += ["", f"{'cover point':52} {'hits':>10}"]
    for (file, label), count in sorted(covers.items()):
        excluded = (file, label) in UNREACHABLE_COVERS
        report.append(f"{cover_name(file, label):52} {count:10}{'  unreachable' if excluded else ''}")
        if excluded and count:
            problems.append(f"cover point {label} ({file}) is listed as unreachable but was hit {count} times")
        elif not excluded and count == 0:
            problems.append(f"cover point {label} ({file}) was never hit")
    report += ["", "unreachable cover points (cover, reason):"]
    report += [f"  {cover_name(file, label)}: {reason}" for (file, label), reason in sorted(UNREACHABLE_COVERS.items())]
    counted = [count for key, count in covers.items() if key not in UNREACHABLE_COVERS]
    report.append(f"cover points hit: {sum(count > 0 for count in counted)} of {len(counted)}, "
                  f"{len(UNREACHABLE_COVERS)} unreachable not counted")

    text = "\n".join(report) + "\n"
    (OUTPUT_DIR / "report.txt").write_text(text)
    print(text, end="")
    log(f"annotated sources in {shown(annotate_dir)}, report in {shown(OUTPUT_DIR / 'report.txt')}")
    for problem in problems:
        log(f"FAILED {problem}")
    if problems:
        return 1
    log(f"passed: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, every cover point hit")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, subprocess.CalledProcessError, OSError) as error:
        log(f"FAILED {error}")
        sys.exit(1)
