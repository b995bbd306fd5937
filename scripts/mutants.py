#!/usr/bin/env python3
"""Mutant draw and run."""

from __future__ import annotations

import argparse
import concurrent.futures
import hashlib
import os
import random
import re
import shutil
import subprocess
import sys
import time
from collections import Counter
from pathlib import Path

REPO_DIR = Path(__file__).resolve().parents[1]
RTL_DIR = REPO_DIR / "rtl"
TABLE = REPO_DIR / "dv" / "mutants.tsv"
ENABLED = REPO_DIR / "dv" / "mutants_enabled.txt"
WORK_DIR = REPO_DIR / "build" / "mutants"
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
FAILED_NAME = "build.failed"
LINE_GONE = "line-gone"
EQUIVALENT = "equivalent"
WAIVED = "waived"
MAX_WAIVED = 2
COMPRESSOR_PREFIX = "pc_"

TABLE_HEADER = """\
# Mutants: deliberate one-line faults in the RTL, each applied by scripts/mutants.py to a copy of
# rtl/ and run against the test named in its row, which must then fail. The design itself is never
# changed. Rows are appended by "mutants.py draw" and are not edited afterwards, except to fill in
# the test column. A row whose line no longer exists gets "line-gone" as its test. A mutant that no
# test can catch gets "equivalent: <eqy file>" when eqy proves it equivalent (make mutant-proofs),
# or "waived: <reason>", at most twice among the calibration engine's units and twice among the
# compressor's (pc_) units.
"""

DATA_NAME = re.compile(r"(data|value|sum|product|result|word|entries|memory)", re.IGNORECASE)
CONTROL_NAME = re.compile(
    r"(valid|ready|enable|_en\b|^en_|state|full|empty|count|index|ptr|select|fire|busy|start|done|"
    r"last|first|pending|owner|swap|armed|error|flag|request|grant|ack|write|read|hit|stall|bypass|"
    r"\bwe\b|\bre\b|\bce\b)",
    re.IGNORECASE,
)
SKIP_LINE = re.compile(
    r"^\s*(//|/\*|\*|`|module\b|endmodule\b|import\b|package\b|endpackage\b|typedef\b|localparam\b|"
    r"parameter\b|input\b|output\b|inout\b|logic\b|bit\b|int\b|wire\b|reg\b|genvar\b|always|initial\b|"
    r"function\b|endfunction\b|task\b|endtask\b|generate\b|endgenerate\b|for\s*\(|\.|\)|end\b(?!\s+else\s+if)|"
    r"else\s*(begin)?\s*$|begin\b|endcase\b|unique\b|priority\b|case\b|\$)"
)
ASSIGNMENT = re.compile(r"^(?P<head>\s*(assign\s+)?)(?P<lhs>[A-Za-z_][\w.\[\]:+\-\s']*?)\s*(?P<op><=|=)\s*(?P<rhs>.+?);\s*(//.*)?$")
CONDITION = re.compile(r"^(?P<head>\s*(end\s+)?(else\s+)?if\s*)\(")
CASE_ITEM = re.compile(r"^(?P<head>\s*[\w'.]+(\s*,\s*[\w'.]+)*\s*:\s*)(?P<stmt>[A-Za-z_].*)$")
GENERATE_LABEL = re.compile(r"begin\s*:\s*g_\w+")
SIZED = re.compile(r"(?<![\w'])(?P<size>\d+)'(?P<base>[sS]?[bBoOdDhH])(?P<digits>[0-9a-fA-F_]+)\b")
FILL = re.compile(r"(?<![\w\d])'(?P<bit>[01])\b")
DECIMAL = re.compile(r"(?<![\w'.$])(?P<value>\d+)(?![\w'.])")
OPERATORS = [
    "invert condition",
    "swap == and !=",
    "swap < and <=",
    "swap + and -",
    "swap & and |",
    "constant off by one",
    "drop a term",
    "stuck enable",
]


# Table


def read_table() -> list[dict[str, str]]:
    if not TABLE.is_file():
        raise SystemExit(f"mutants: {TABLE.relative_to(REPO_DIR)} not found")
    rows = []
    header_seen = False
    for number, raw in enumerate(TABLE.read_text().splitlines(), start=1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if not header_seen:
            if fields != COLUMNS:
                raise SystemExit(f"mutants: table line {number}: header must be {' '.join(COLUMNS)}")
            header_seen = True
            continue
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"mutants: table line {number}: expected {len(COLUMNS)} columns, got {len(fields)}")
        rows.append(dict(zip(COLUMNS, fields)))
    if not header_seen:
        raise SystemExit("mutants: table has no header row")
    return rows


def append_rows(rows: list[dict[str, str]]) -> None:
    if not TABLE.is_file():
        TABLE.write_text(TABLE_HEADER + "\t".join(COLUMNS) + "\n")
    with TABLE.open("a") as handle:
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


# Expression scanning


def masked(text: str) -> str:
    """Blank out bracketed selects and strings so that operators inside them are never touched."""
    out = list(text)
    depth = 0
    in_string = False
    for index, char in enumerate(text):
        if char == '"':
            in_string = not in_string
            out[index] = " "
        elif in_string:
            out[index] = " "
        elif char == "[":
            depth += 1
            out[index] = " "
        elif char == "]":
            depth -= 1
            out[index] = " "
        elif depth > 0:
            out[index] = " "
    return "".join(out)


def operand_before(text: str, index: int) -> bool:
    before = text[:index].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]'")


def binary_sites(text: str, symbols: tuple[str, ...]) -> list[tuple[int, str]]:
    """Positions of binary operators among symbols, outside selects and strings."""
    mask = masked(text)
    sites = []
    index = 0
    while index < len(mask):
        matched = None
        for symbol in sorted(symbols, key=len, reverse=True):
            if mask.startswith(symbol, index):
                matched = symbol
                break
        if matched is None:
            index += 1
            continue
        end = index + len(matched)
        following = mask[end : end + 1]
        preceding = mask[index - 1 : index] if index else ""
        compound = preceding in "<>=!&|+-*" or following in "=>&|+-:*<"
        if matched in ("==", "!="):
            compound = preceding in "=!" or following == "="
        if matched in ("<=", ">="):
            compound = preceding in "<>=" or following in "=>"
        if not compound and operand_before(mask, index):
            sites.append((index, matched))
        index = end
    return sites


def top_level_terms(text: str) -> list[tuple[int, int]]:
    """Split an expression at binary operators of paren depth zero; returns operand spans."""
    mask = masked(text)
    depth = 0
    cuts = []
    index = 0
    while index < len(mask):
        char = mask[index]
        if char in "({":
            depth += 1
        elif char in ")}":
            depth -= 1
        elif depth == 0 and char == "?":
            return []
        elif depth == 0:
            for symbol in ("&&", "||", "&", "|", "^", "+", "-"):
                if mask.startswith(symbol, index):
                    following = mask[index + len(symbol) : index + len(symbol) + 1]
                    if following not in "=&|>:" and operand_before(mask, index):
                        cuts.append((index, index + len(symbol)))
                        index += len(symbol) - 1
                    break
        index += 1
    if not cuts:
        return []
    spans = []
    start = 0
    for cut_start, cut_end in cuts:
        spans.append((start, cut_start))
        start = cut_end
    spans.append((start, len(text)))
    return spans


def has_signal(term: str) -> bool:
    stripped = SIZED.sub("", FILL.sub("", term))
    return bool(re.search(r"[A-Za-z_]", stripped))


def ternary_select(text: str) -> int | None:
    """Position of the top-level ? of a conditional expression."""
    mask = masked(text)
    depth = 0
    for index, char in enumerate(mask):
        if char in "({":
            depth += 1
        elif char in ")}":
            depth -= 1
        elif char == "?" and depth == 0:
            return index
    return None


def is_boolean(text: str) -> bool:
    mask = masked(text)
    return bool(re.search(r"&&|\|\||==|!=|(?<![<>])[<>](?![<>])|^\s*!", mask))


def literal_sites(text: str) -> list[tuple[int, int, str]]:
    """Constants outside selects, each with its replacement one off."""
    mask = masked(text)
    sites = []
    taken = set()
    for match in SIZED.finditer(mask):
        size = int(match.group("size"))
        base = match.group("base")
        digits = match.group("digits").replace("_", "")
        radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base[-1].lower()]
        try:
            value = int(digits, radix)
        except ValueError:
            continue
        new_value = (value + 1) % (1 << size) if size < 64 else value + 1
        formatted = {2: format(new_value, "b"), 8: format(new_value, "o"), 10: str(new_value), 16: format(new_value, "x")}[radix]
        sites.append((match.start(), match.end(), f"{size}'{base}{formatted}"))
        taken.update(range(match.start(), match.end()))
    for match in FILL.finditer(mask):
        if match.start() in taken:
            continue
        sites.append((match.start(), match.end(), "'1" if match.group("bit") == "0" else "'0"))
        taken.update(range(match.start(), match.end()))
    for match in DECIMAL.finditer(mask):
        if match.start() in taken:
            continue
        sites.append((match.start(), match.end(), str(int(match.group("value")) + 1)))
    return sorted(sites)


# Fault operators


def mutate_region(region: str, operator: str, rand: random.Random, condition: bool) -> str | None:
    """Apply one operator to an expression; None when it does not apply."""
    select = ternary_select(region)
    if operator == "invert condition":
        if select is not None:
            return f"!({region[:select].strip()}) {region[select:].lstrip()}"
        if condition or is_boolean(region):
            return f"!({region.strip()})"
        return None
    if operator == "stuck enable":
        if select is not None:
            return f"{rand.choice(['1', '0'])} {region[select:].lstrip()}"
        if condition or is_boolean(region):
            return rand.choice(["1'b1", "1'b0"])
        return None
    if operator == "drop a term":
        spans = top_level_terms(region)
        if len(spans) < 2:
            return None
        terms = [region[start:end].strip() for start, end in spans]

        # Keep a signal in what is left, because a lone constant changes the width
        choices = [
            index
            for index in range(len(terms))
            if any(has_signal(term) for position, term in enumerate(terms) if position != index)
        ]
        if not choices:
            return None
        drop = rand.choice(choices)
        kept = [term for index, term in enumerate(terms) if index != drop]
        operators = []
        mask = masked(region)
        for index in range(len(spans) - 1):
            operators.append(mask[spans[index][1] : spans[index + 1][0]].strip())
        del operators[drop - 1 if drop > 0 else 0]
        rebuilt = kept[0]
        for symbol, term in zip(operators, kept[1:]):
            rebuilt += f" {symbol} {term}"
        return rebuilt
    if operator == "constant off by one":
        sites = literal_sites(region)
        if not sites:
            return None
        start, end, replacement = rand.choice(sites)
        return region[:start] + replacement + region[end:]
    swaps = {
        "swap == and !=": {"==": "!=", "!=": "=="},
        "swap < and <=": {"<": "<=", "<=": "<", ">": ">=", ">=": ">"},
        "swap + and -": {"+": "-", "-": "+"},
        "swap & and |": {"&&": "||", "||": "&&", "&": "|", "|": "&"},
    }[operator]
    sites = binary_sites(region, tuple(swaps))
    if not sites:
        return None
    index, symbol = rand.choice(sites)
    return region[:index] + swaps[symbol] + region[index + len(symbol) :]


def split_line(text: str) -> tuple[str, str, str, bool, str] | None:
    """Split a logic line into prefix, expression, suffix, whether it is a condition, and its target."""
    condition = CONDITION.match(text)
    if condition:
        start = condition.end()
        depth = 1
        for index in range(start, len(text)):
            if text[index] == "(":
                depth += 1
            elif text[index] == ")":
                depth -= 1
                if depth == 0:
                    return text[: start - 1] + "(", text[start:index], text[index:], True, ""
        return None
    case_item = CASE_ITEM.match(text)
    if case_item and not ASSIGNMENT.match(text):
        inner = split_line(case_item.group("stmt"))
        if inner is None:
            return None
        prefix, region, suffix, is_condition, target = inner
        return case_item.group("head") + prefix, region, suffix, is_condition, target
    assignment = ASSIGNMENT.match(text)
    if assignment:
        prefix_end = assignment.start("rhs")
        return text[:prefix_end], assignment.group("rhs"), text[assignment.end("rhs") :], False, assignment.group("lhs")
    return None


def line_kind(parts: tuple[str, str, str, bool, str]) -> str:
    """Conditions and enables are control, and so is a target named like one, unless it names a datum."""
    _, _, _, is_condition, target = parts
    if is_condition:
        return "control"
    name = target.split("[", 1)[0].split(":")[-1].split(".")[-1].strip()
    if DATA_NAME.search(name):
        return "data"
    return "control" if CONTROL_NAME.search(name) else "data"


def faults(text: str, rand: random.Random) -> list[tuple[str, str]]:
    """Every operator that applies to a line, with the line it produces."""
    if SKIP_LINE.match(text) or "rst_n" in text or "$" in text or "\t" in text:
        return []

    # Generate conditions only choose structure, and a fault there rarely builds
    if GENERATE_LABEL.search(text):
        return []
    parts = split_line(text)
    if parts is None:
        return []
    prefix, region, suffix, is_condition, _ = parts
    results = []
    for operator in OPERATORS:
        mutated = mutate_region(region, operator, random.Random(f"{rand.random()}"), is_condition)
        if mutated is None or mutated.strip() == region.strip():
            continue
        results.append((operator, f"{prefix}{mutated}{suffix}"))
    return results


# Draw


def unit_files(unit: str) -> list[Path]:
    stem = unit if unit.startswith("vhc_") else f"vhc_{unit}"
    files = sorted(path for path in RTL_DIR.glob(f"{stem}*.sv") if path.is_file())
    if not files:
        raise SystemExit(f"mutants: no RTL file matches rtl/{stem}*.sv")
    return files


def preprocessed(path: Path):
    """Lines with a flag that is false inside `ifdef regions a simulation build leaves out."""
    stack: list[bool] = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        directive = re.match(r"^\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", text)
        if directive:
            keyword, name = directive.groups()
            if keyword == "ifdef":
                stack.append(False)
            elif keyword == "ifndef":
                stack.append(True)
            elif keyword in ("else", "elsif") and stack:
                stack[-1] = not stack[-1] if keyword == "else" else False
            elif keyword == "endif" and stack:
                stack.pop()
            yield number, text, False
            continue
        yield number, text, all(stack)


def random_source(seed: str) -> Path:
    """A file of bytes derived from the seed, for shuf --random-source."""
    WORK_DIR.mkdir(parents=True, exist_ok=True)
    path = WORK_DIR / f"random-{hashlib.sha256(seed.encode()).hexdigest()[:16]}.bin"
    block = hashlib.sha256(seed.encode()).digest()
    chunks = []
    for _ in range(1 << 15):
        block = hashlib.sha256(block).digest()
        chunks.append(block)
    path.write_bytes(b"".join(chunks))
    return path


def shuffle_pick(candidates: list[str], count: int, source: Path) -> list[str]:
    if count == 0:
        return []
    if len(candidates) < count:
        raise SystemExit(f"mutants: asked for {count} lines but only {len(candidates)} candidates remain")
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(candidates) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


def draw(args: argparse.Namespace) -> int:
    existing = read_table() if TABLE.is_file() else []
    used = {(row["file"], row["line"]) for row in existing}
    seed = args.seed or f"mutants-{args.unit}"
    print(f"mutants: drawing {args.count} lines of unit {args.unit} ({args.control} control), seed {seed}")

    pools: dict[str, list[str]] = {"control": [], "data": []}
    options: dict[str, list[tuple[str, str]]] = {}
    for path in unit_files(args.unit):
        relative = path.relative_to(REPO_DIR).as_posix()
        for number, text, active in preprocessed(path):
            if not active or (relative, str(number)) in used:
                continue
            found = faults(text, random.Random(f"{seed}:{relative}:{number}"))
            if not found:
                continue
            key = f"{relative}:{number}"
            options[key] = found
            pools[line_kind(split_line(text))].append(key)
    print(f"mutants: {len(pools['control'])} control and {len(pools['data'])} data lines to draw from")

    source = random_source(seed)
    picked = [("control", key) for key in shuffle_pick(pools["control"], args.control, source)]
    picked += [("data", key) for key in shuffle_pick(pools["data"], args.count - args.control, source)]

    next_id = 1 + max((int(row["id"].lstrip("M")) for row in existing), default=0)
    rows = []
    for kind, key in picked:
        file_name, number = key.rsplit(":", 1)
        text = (REPO_DIR / file_name).read_text().splitlines()[int(number) - 1]
        operator, new_text = random.Random(f"{seed}:{key}").choice(options[key])
        row = {
            "id": f"M{next_id:03d}",
            "unit": args.unit,
            "file": file_name,
            "line": number,
            "kind": kind,
            "old": text.strip(),
            "new": new_text.strip(),
            "test": "",
        }
        rows.append(row)
        print(f"  {row['id']} {key} {kind} ({operator}): {row['old']}  ->  {row['new']}")
        next_id += 1
    append_rows(rows)
    print(f"mutants: appended {len(rows)} rows to {TABLE.relative_to(REPO_DIR)}; fill in their test column")
    return 0


# Run


def block_of(unit: str) -> str:
    """The block a unit belongs to, since each block may waive its own two rows."""
    return "compressor" if unit.startswith(COMPRESSOR_PREFIX) else "calibration engine"


def enabled_units() -> list[str]:
    if not ENABLED.is_file():
        raise SystemExit(f"mutants: {ENABLED.relative_to(REPO_DIR)} not found")
    units = []
    for raw in ENABLED.read_text().splitlines():
        entry = raw.split("#", 1)[0].strip()
        if entry:
            units.append(entry)
    return units


def usable_cpus() -> int:
    """CPUs this process may run on, so that a run under taskset sizes itself to its share."""
    try:
        return max(1, len(os.sched_getaffinity(0)))
    except AttributeError:
        return max(1, os.cpu_count() or 1)


def pytest_command(test: str) -> list[str]:
    return [sys.executable, "-m", "pytest", "-p", "no:cacheprovider", "-q", "-x", test]


def run_pytest(test: str, env_extra: dict[str, str], log: Path, timeout: int) -> tuple[str, int]:
    env = dict(os.environ)
    env.update(env_extra)
    log.parent.mkdir(parents=True, exist_ok=True)
    with log.open("w") as handle:
        try:
            result = subprocess.run(
                pytest_command(test), cwd=REPO_DIR, env=env, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout
            )
        except subprocess.TimeoutExpired:
            return "timeout", -1
    return "done", result.returncode


def build_env(rtl_copy: Path, sim_dir: Path, settings: argparse.Namespace) -> dict[str, str]:
    """Environment of one test run on a copy of rtl/, built the same way for the baseline and every mutant."""
    return {
        "VHC_RTL_DIR": str(rtl_copy),
        "VHC_SIM_DIR": str(sim_dir),
        "VHC_CXX_OPT": settings.cxx_opt,
        "VHC_BUILD_JOBS": str(settings.build_jobs),
    }


def baseline(test: str, settings: argparse.Namespace) -> tuple[str, bool, float]:
    """The named test must pass on an unchanged copy of rtl/, or its kills mean nothing."""
    start = time.monotonic()
    work = WORK_DIR / "baseline"
    log = work / (re.sub(r"[^\w.-]+", "_", test) + ".log")
    status, code = run_pytest(test, build_env(work / "rtl", work / "sim", settings), log, settings.timeout)
    return test, status == "done" and code == 0, time.monotonic() - start


def locate(lines: list[str], row: dict[str, str]) -> int | None:
    """Line number of the row's old text: its own line, or the nearest line it has moved to.

    Lines are compared with their spacing collapsed, because reformatting realigns them.
    """
    def same(text: str) -> bool:
        return " ".join(text.split()) == " ".join(row["old"].split())

    number = int(row["line"])
    if number <= len(lines) and same(lines[number - 1]):
        return number
    matches = [index + 1 for index, line in enumerate(lines) if same(line)]
    if not matches:
        return None
    moved = min(matches, key=lambda candidate: abs(candidate - number))
    print(f"  {row['id']} {row['file']}: line {number} has moved to {moved}")
    return moved


def apply_fault(target: Path, row: dict[str, str]) -> bool:
    """Replace the row's old line in a copied file by its new text, keeping the indent."""
    lines = target.read_text().split("\n")
    number = locate(lines, row)
    if number is None:
        return False
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    target.write_text("\n".join(lines))
    return True


def run_row(row: dict[str, str], settings: argparse.Namespace) -> tuple[dict[str, str], str, float]:
    start = time.monotonic()
    work = WORK_DIR / row["id"]
    if work.exists():
        shutil.rmtree(work)
    rtl_copy = work / "rtl"
    shutil.copytree(RTL_DIR, rtl_copy)

    # Check the line is still there
    relative = Path(row["file"])
    if relative.parts[0] != "rtl":
        return row, f"bad file column {row['file']}", 0.0
    target = rtl_copy.joinpath(*relative.parts[1:])
    if not target.is_file():
        return row, "line gone (file missing)", 0.0
    if not apply_fault(target, row):
        return row, "line gone", 0.0

    # Only a test failure kills, never a build error or the wall-clock limit
    sim_dir = work / "sim"
    status, code = run_pytest(row["test"], build_env(rtl_copy, sim_dir, settings), work / "pytest.log", settings.timeout)
    build_failed = any(sim_dir.glob(f"*/{FAILED_NAME}"))
    if build_failed:
        verdict = "build error"
    elif status == "timeout":
        verdict = "wall-clock time-out, no kill"
    elif code == 0:
        verdict = "survived"
    elif code == 1:
        verdict = "killed"
    else:
        verdict = f"error (pytest exit {code})"
    if not settings.keep and verdict.startswith("killed"):
        shutil.rmtree(sim_dir, ignore_errors=True)
    return row, verdict, time.monotonic() - start


def run(args: argparse.Namespace) -> int:
    started = time.monotonic()
    rows = read_table()
    units = enabled_units()
    if args.unit:
        units = [unit for unit in units if unit == args.unit]
        if not units:
            print(f"mutants: unit {args.unit} is not enabled in {ENABLED.relative_to(REPO_DIR)}")
            return 1
    if not units:
        print(f"mutants: no unit enabled in {ENABLED.relative_to(REPO_DIR)}, nothing to run")
        return 0
    if not re.fullmatch(r"-O[0-3sg]", args.cxx_opt):
        print(f"mutants: --cxx-opt must be one of -O0 to -O3, -Os or -Og, not {args.cxx_opt}")
        return 1

    selected = [row for row in rows if row["unit"] in units]
    failures = []
    for unit in units:
        if not any(row["unit"] == unit for row in selected):
            failures.append(f"unit {unit} is enabled but has no rows")
    missing_test = [row for row in selected if not row["test"].strip()]
    for row in missing_test:
        failures.append(f"{row['id']} has no test")
    gone = [row for row in selected if row["test"].strip() == LINE_GONE]
    for row in gone:
        print(f"  {row['id']} {row['file']}:{row['line']} marked line gone")

    # Rows settled without a test run: proved equivalent, or waived with a reason
    settled = []
    for row in selected:
        kind, _, note = row["test"].partition(":")
        if kind == EQUIVALENT:
            proof = REPO_DIR / note.strip().split()[0] if note.strip() else None
            if proof is None or not proof.is_file():
                failures.append(f"{row['id']} claims equivalence but names no proof file")
            print(f"  {row['id']} {row['file']}:{row['line']} proved equivalent by {note.strip()}")
            settled.append(row)
        elif kind == WAIVED:
            if not note.strip():
                failures.append(f"{row['id']} is waived without a reason")
            print(f"  {row['id']} {row['file']}:{row['line']} waived: {note.strip()}")
            settled.append(row)
    waived = Counter(block_of(row["unit"]) for row in rows if row["test"].partition(":")[0] == WAIVED)
    for block, count in sorted(waived.items()):
        if count > MAX_WAIVED:
            failures.append(f"{count} rows of the {block} are waived, at most {MAX_WAIVED} may be")
    runnable = [row for row in selected if row not in missing_test and row not in gone and row not in settled]

    # Size the runs to the CPUs, one compile job each unless CPUs are left over
    cpus = usable_cpus()
    args.jobs = args.jobs or cpus
    args.build_jobs = max(1, cpus // args.jobs)
    print(
        f"mutants: {len(runnable)} mutants of {', '.join(units)} on {cpus} CPUs, {args.jobs} runs at a time, "
        f"{args.build_jobs} compile job(s) each, models built with {args.cxx_opt}"
    )

    # Copy the unchanged RTL for the baseline, which is built exactly like the mutants
    baseline_dir = WORK_DIR / "baseline"
    if baseline_dir.exists():
        shutil.rmtree(baseline_dir)
    shutil.copytree(RTL_DIR, baseline_dir / "rtl")

    # Run the baselines and the mutants in one pool, baselines first
    tests = sorted({row["test"] for row in runnable})
    print(f"mutants: checking that {len(tests)} tests pass on the unchanged RTL while the mutants run")
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(baseline, test, args) for test in tests]
        futures += [pool.submit(run_row, row, args) for row in runnable]
        clean = {}
        verdicts = []
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            if isinstance(result[0], str):
                test, passed, seconds = result
                clean[test] = passed
                print(f"  baseline {test}: {'passed' if passed else 'FAILED'} ({seconds:.0f} s)")
                continue
            row, verdict, seconds = result
            verdicts.append((row, verdict))
            print(f"  {row['id']} {row['unit']} {row['file']}:{row['line']} {row['kind']}: {verdict} ({seconds:.0f} s)")

    # Count a kill only where the test passes on the unchanged RTL
    for test, passed in sorted(clean.items()):
        if not passed:
            failures.append(f"{test} fails on the unchanged RTL (log in build/mutants/baseline)")
    counts: dict[str, int] = {}
    for row, verdict in verdicts:
        if verdict == "killed" and not clean[row["test"]]:
            verdict = "killed, not counted because the test fails on the unchanged RTL"
        counts[verdict] = counts.get(verdict, 0) + 1
        if verdict != "killed":
            failures.append(f"{row['id']} {verdict} (log in build/mutants/{row['id']})")

    summary = ", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items())) or "none run"
    print(f"mutants: {summary} in {time.monotonic() - started:.0f} s")
    for failure in failures:
        print(f"mutants: FAIL {failure}")
    return 1 if failures else 0


def prove(args: argparse.Namespace) -> int:
    """Run the eqy proof of every row marked equivalent, on a gold and a mutated copy of rtl/."""
    rows = [row for row in read_table() if row["test"].partition(":")[0] == EQUIVALENT]
    if args.id:
        rows = [row for row in rows if row["id"] == args.id]
    if not rows:
        print("mutants: no row is marked equivalent")
        return 1 if args.id else 0
    jobs = args.jobs or usable_cpus()
    failures = []
    for row in rows:
        proof = REPO_DIR / row["test"].partition(":")[2].strip()
        work = WORK_DIR / "proofs" / row["id"]
        if work.exists():
            shutil.rmtree(work)
        shutil.copytree(RTL_DIR, work / "gold")
        shutil.copytree(RTL_DIR, work / "gate")
        target = work / "gate" / Path(row["file"]).relative_to("rtl")
        if not apply_fault(target, row):
            failures.append(f"{row['id']}: line gone")
            continue
        shutil.copy(proof, work / proof.name)
        print(f"mutants: proving {row['id']} equivalent with {proof.relative_to(REPO_DIR)}, {jobs} partitions at a time")
        start = time.monotonic()
        log = work / "eqy.log"
        with log.open("w") as handle:
            result = subprocess.run(
                ["eqy", "-f", proof.name, "-d", "run", "-j", str(jobs)],
                cwd=work,
                stdout=handle,
                stderr=subprocess.STDOUT,
                check=False,
            )
        proved = result.returncode == 0 and "Successfully proved designs equivalent" in log.read_text()
        seconds = time.monotonic() - start
        print(
            f"  {row['id']}: {'proved equivalent' if proved else 'NOT proved'} in {seconds:.0f} s "
            f"(log in {log.relative_to(REPO_DIR)})"
        )
        if not proved:
            failures.append(f"{row['id']} not proved")
    for failure in failures:
        print(f"mutants: FAIL {failure}")
    return 1 if failures else 0


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="append newly drawn mutants of one unit to the table")
    draw_parser.add_argument("unit", help="unit name, matching rtl/vhc_<unit>*.sv")
    draw_parser.add_argument("count", type=int, help="number of lines to draw")
    draw_parser.add_argument("--control", type=int, required=True, help="how many of them in control logic")
    draw_parser.add_argument("--seed", help="seed name (default mutants-<unit>)")

    run_parser = commands.add_parser("run", help="apply each mutant of the enabled units and run its test")
    run_parser.add_argument("--unit", help="run one enabled unit only")
    run_parser.add_argument("--jobs", type=int, default=0, help="runs at a time (default one per usable CPU)")
    run_parser.add_argument(
        "--cxx-opt",
        default="-O0",
        type=lambda level: level if level.startswith("-") else f"-{level}",
        help="C++ optimization level of the mutant builds, such as O0 or Os",
    )
    run_parser.add_argument("--timeout", type=int, default=1800, help="seconds per test run")
    run_parser.add_argument("--keep", action="store_true", help="keep the build folders of killed mutants")

    prove_parser = commands.add_parser("prove", help="run the equivalence proofs of rows marked equivalent")
    prove_parser.add_argument("--id", help="one row only")
    prove_parser.add_argument("--jobs", type=int, default=0, help="partitions proved at a time (default one per usable CPU)")

    args = parser.parse_args()
    if args.command == "prove":
        return prove(args)
    if args.command == "draw":
        if not 0 <= args.control <= args.count:
            parser.error("--control must lie between 0 and COUNT")
        return draw(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
