#!/usr/bin/env python3
"""Gate-level simulation of the layout netlists in Icarus Verilog."""

from __future__ import annotations

import argparse
import json
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

GL_DIR = Path(__file__).resolve().parent
DV_DIR = GL_DIR.parent
REPO_DIR = DV_DIR.parent
for folder in (DV_DIR, GL_DIR):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from cocotb_tools import runner as cocotb_runner  # noqa: E402
from cocotb_tools.check_results import get_results  # noqa: E402

from tb.runner import seed_value  # noqa: E402

MODEL_FILES = sorted(GL_DIR.glob("fake*.sv"))
MODEL_ERROR = "gl_model error"
TEST_VERDICT = re.compile(r"\*\* (gl_(?:pc_)?checks\.\w+) +(PASS|FAIL)")
EXCEPTION = re.compile(r"^\s*(\w+(?:Error|Exception): .*)$")
ENGINE_BUILDS = ("se", "de")
BUILDS = ENGINE_BUILDS + ("pc",)

# Test module and checks of each build
TEST_MODULES = {"se": "gl_checks", "de": "gl_checks", "pc": "gl_pc_checks"}
CHECKS = {
    "gl_checks": ("reset_from_x", "stream_tables"),
    "gl_pc_checks": ("reset_from_x", "stream_views"),
}

# The compressor's layout keeps the top level's default parameters
PC_TOP = "vhc_pc_top"
PC_PARAMETERS = {"MAX_ROW_LEN": 256, "COUNT_W": 32}

# Units of the top level that can be laid out alone, and those without a set parameter
UNITS = ("ingest", "correct", "badchan", "egress", "table_mgr", "capture", "tracker", "ctrl")
SHARED_UNITS = ("badchan", "egress")
PORT_MISMATCH = re.compile(r"Port \d+ \(\w+\) of \w+ expects \d+ bit\(s\), given \d+")

RAM_CHECK = GL_DIR / "ram_models_tb.sv"
RAM_WRAPPERS = (REPO_DIR / "rtl" / "vhc_ram_sp.sv", REPO_DIR / "rtl" / "vhc_ram_1r1w.sv")

# Wrapper shapes that reach every macro: depth, width, one-read one-write
RAM_SHAPES = (
    (256, 32, 0),
    (4096, 39, 0),
    (512, 100, 0),
    (64, 100, 1),
    (1024, 39, 1),
)

# Compressor wrapper shapes on macros: the row buffer and an output FIFO bank
PC_RAM_SHAPES = (
    (256, 24, 1),
    (64, 64, 1),
)
KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1"}
BUFFER_CELL = re.compile(r"^(BUF|HB)\w*_ASAP7_75t_R$")
INSTANCE = re.compile(r"^[ \t]*([A-Za-z_][\w$]*)[ \t]+(\\\S+|[A-Za-z_][\w$]*)\s*\((.*?)\);", re.M | re.S)
PIN = re.compile(r"\.(\w+)\s*\(\s*(\\\S+\s|[^()]*?)\s*\)")


class GateLevelError(RuntimeError):
    """A gate-level run could not be set up."""


def netlist_path(folder: Path, design: str, stage: str) -> Path:
    return folder / "results" / "asap7" / design / "base" / f"{stage}.v"


def top_module(build: str) -> str:
    return PC_TOP if build == "pc" else f"vhc_{build}"


def find_netlists(pnr_dir: Path, build: str, stage: str) -> dict[str, Path]:
    """The routed top level with the final netlists of its hardened units.

    The top level's netlist instantiates each unit as a block, whose own netlist sits in the
    block's folder of the same layout, as the flow names it after the top level and the unit.
    The compressor is laid out flat, so its top level is its only netlist.
    """
    folder = pnr_dir / build
    if build == "pc":
        top = netlist_path(folder, PC_TOP, stage)
        if not top.is_file():
            raise GateLevelError(f"pc: no {stage}.v of {PC_TOP} at {top}; run make pnr first or point GL_PNR_DIR elsewhere")
        return {build: top}
    top = netlist_path(folder, f"vhc_{build}", stage)
    if not top.is_file():
        raise GateLevelError(f"{build}: no {stage}.v of the top level at {top}; run make pnr first or point GL_PNR_DIR elsewhere")
    netlists = {build: top}
    missing = []
    for unit in UNITS:
        found = netlist_path(folder, f"vhc_{build}_vhc_{unit}", stage)
        if found.is_file():
            netlists[unit] = found
        else:
            missing.append(unit)
    if missing:
        raise GateLevelError(f"{build}: no {stage}.v under {folder} for the units {', '.join(missing)}")
    return netlists


def cell_models() -> list[Path]:
    """The ASAP7 standard-cell models of the flow: the RVT files and the empty physical cells."""
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        raise GateLevelError("FLOW_HOME is not set, so the ASAP7 cell models cannot be found")
    stdcell = Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(stdcell.glob("*RVT*.v"))
    empty = stdcell / "empty.v"
    if not models or not empty.is_file():
        raise GateLevelError(f"no ASAP7 RVT cell models or empty.v in {stdcell}")
    return models + [empty]


def defined_modules(paths) -> set[str]:
    names = set()
    for path in paths:
        names.update(re.findall(r"^\s*module\s+(\w+)", path.read_text(errors="replace"), re.M))
    return names


def prepare_netlist(
    source: Path, top: str, target: Path, models: list[Path], parameters: dict | None = None, blocks: frozenset = frozenset()
) -> dict:
    """Check that every cell has a model and give the flops an ideal clock; returns a summary.

    Zero-delay simulation would race wherever a clock-tree buffer chain is longer than the
    data path between two flops, so every buffer driven from clk is bypassed and its loads
    are connected to clk. Clock timing is the static timing run's job.

    A unit netlist gets the parameters that the top level passes to it, with a check at time
    zero that they have the values the netlist was built with. The top level's netlist
    instantiates the hardened units, named in blocks, whose clock pins are clock loads too.
    """
    text = source.read_text(errors="replace")
    if not re.search(rf"^\s*module\s+{top}\b", text, re.M):
        raise GateLevelError(f"{source} has no module {top}")

    # Collect instances and their pin connections
    instances = []
    for match in INSTANCE.finditer(text):
        cell, name, body = match.groups()
        if cell in KEYWORDS:
            continue
        pins = {pin: net.strip() for pin, net in PIN.findall(body)}
        instances.append((match, cell, name, pins))

    # Require a model for every cell type
    known = defined_modules(models + MODEL_FILES) | blocks
    cells = {}
    for _, cell, _, _ in instances:
        cells[cell] = cells.get(cell, 0) + 1
    missing = sorted(cell for cell in cells if cell not in known)
    if missing:
        raise GateLevelError(f"{source}: no simulation model for cells {', '.join(missing)}")

    # Follow the clock through buffers
    clock_nets = {"clk"}
    bypassed = set()
    grown = True
    while grown:
        grown = False
        for index, (_, cell, _, pins) in enumerate(instances):
            if index in bypassed or not BUFFER_CELL.match(cell):
                continue
            if pins.get("A") in clock_nets and "Y" in pins:
                clock_nets.add(pins["Y"])
                bypassed.add(index)
                grown = True

    # Rewrite the netlist with the clock loads on clk and the clock buffers removed
    pieces = []
    position = 0
    clock_loads = 0
    other_loads = []
    for index, (match, cell, name, pins) in enumerate(instances):
        pieces.append(text[position : match.start()])
        position = match.end()
        if index in bypassed:
            continue
        statement = match.group(0)
        if any(net in clock_nets for net in pins.values()):
            clock_loads += 1
            # Dummy loads that balance the clock tree have their input on it and nothing else
            functional = any(net not in clock_nets for net in pins.values())
            if functional and not cell.startswith(("DFF", "fakeram", "fakeregfile")) and cell not in blocks:
                other_loads.append(f"{cell} {name}")

            def on_clock(pin_match):
                net = pin_match.group(2).strip()
                return f".{pin_match.group(1)}(clk)" if net in clock_nets else pin_match.group(0)

            statement = PIN.sub(on_clock, statement)
        pieces.append(statement)
    pieces.append(text[position:])
    netlist = "".join(pieces)

    # Accept the top level's parameters and check their values
    if parameters:
        declared = ", ".join(f"parameter int unsigned {name} = {value}" for name, value in parameters.items())
        netlist, count = re.subn(rf"^(\s*module\s+{top})\s*\(", rf"\1 #({declared}) (", netlist, count=1, flags=re.M)
        if count != 1:
            raise GateLevelError(f"{source}: cannot add parameters to the header of {top}")
        differs = " || ".join(f"{name} != {value}" for name, value in parameters.items())
        built = ", ".join(f"{name} {value}" for name, value in parameters.items())
        check = f"  initial if ({differs}) $fatal(1, \"{top}: netlist built with {built}\");\n"
        end = netlist.index("endmodule", netlist.index(f"module {top}"))
        netlist = netlist[:end] + check + netlist[end:]
    target.parent.mkdir(parents=True, exist_ok=True)
    target.write_text(netlist)

    sequential = sum(count for cell, count in cells.items() if cell.startswith("DFF"))
    unreset = [pins for _, cell, _, pins in instances if cell.startswith("DFF") and "ASR" not in cell]
    unreset_outputs = [pins.get("Q") or pins.get("QN") for pins in unreset]
    macros = {cell: count for cell, count in cells.items() if cell.startswith("fake") or cell in blocks}
    physical = {cell: count for cell, count in cells.items() if cell.startswith(("TAP", "FILL", "DECAP"))}
    return {
        "instances": len(instances),
        "sequential": sequential,
        "macros": macros,
        "physical": physical,
        "clock_buffers": len(bypassed),
        "clock_loads": clock_loads,
        "other_clock_loads": other_loads,
        "unreset_outputs": unreset_outputs,
    }


def progress_text(line: str) -> str | None:
    """The part of a simulation log line worth echoing, if any."""
    if "gl: " in line:
        return line[line.index("gl: ") + len("gl: ") :].strip()
    if "env: " in line:
        return line[line.index("env: ") :].strip()
    if MODEL_ERROR in line:
        return line.strip()
    verdict = TEST_VERDICT.search(line)
    if verdict:
        return f"{verdict.group(1)} {verdict.group(2)}"
    exception = EXCEPTION.match(line)
    if exception:
        return exception.group(1).strip()
    return None


def follow_log(path: Path, build: str, stop: threading.Event) -> None:
    """Echo the progress lines of a simulation log while it runs."""
    pending = ""
    log = None
    while True:
        finished = stop.wait(2.0)
        if log is None and path.is_file():
            log = open(path, errors="replace")
        if log is not None:
            pending += log.read()
            lines = pending.split("\n")
            pending = "" if finished else lines.pop()
            for line in lines:
                text = progress_text(line)
                if text:
                    print(f"gl: {build}: {text}", flush=True)
        if finished:
            if log is not None:
                log.close()
            return


def run_build(build: str, netlists: dict[str, Path], work_dir: Path, num_conv: int, waves: bool) -> list[str]:
    """Build the netlists of one build and run the checks on them; returns the failures."""
    top = top_module(build)
    test_module = TEST_MODULES[build]
    checks = CHECKS[test_module]
    build_dir = work_dir / build
    models = cell_models()
    start = time.monotonic()

    # Prepare each netlist
    prepared = []
    blocks = frozenset(f"vhc_{design}" for design in netlists if design != build)
    for design, netlist in netlists.items():
        module = top if design == build else f"vhc_{design}"
        print(f"gl: {build}: reading {netlist}", flush=True)
        target = build_dir / "netlists" / f"{module}.v"
        unit_parameters = None
        if design in UNITS and design not in SHARED_UNITS:
            unit_parameters = {"NUM_SETS": 2 if build == "de" else 1, "NUM_CONV": num_conv}
        summary = prepare_netlist(netlist, module, target, models, unit_parameters, blocks if design == build else frozenset())
        prepared.append(target)
        print(
            f"gl: {build}: {module}: {summary['instances']} cells, {summary['sequential']} flops, "
            f"macros {json.dumps(summary['macros'])}, physical cells {json.dumps(summary['physical'])}, "
            f"{summary['clock_buffers']} clock buffers bypassed, {summary['clock_loads']} clock loads on clk",
            flush=True,
        )
        if summary["other_clock_loads"]:
            loads = summary["other_clock_loads"]
            raise GateLevelError(f"{module}: clock reaches cells that are not flops or macros: {', '.join(loads[:10])}")

        # List the flops without reset, which the compressor's stream test starts from random values
        if build == "pc":
            outputs = [net for net in summary["unreset_outputs"] if net]
            unreset_list = build_dir / "unreset_flops.txt"
            unreset_list.write_text("".join(f"{net}\n" for net in outputs))
            print(f"gl: {build}: {len(outputs)} flops without reset listed in {unreset_list}", flush=True)
    if blocks:
        print(f"gl: {build}: {len(blocks)} unit netlists wired by the top level's netlist", flush=True)

    # Compile with the cell and macro models
    log_path = build_dir / "build.log"
    print(f"gl: {build}: compiling in Icarus Verilog (log {log_path})", flush=True)
    runner = cocotb_runner.get_runner("icarus")
    try:
        runner.build(
            sources=[*prepared, *models, *MODEL_FILES],
            hdl_toplevel=top,
            parameters={},
            build_dir=build_dir / "sim",
            always=True,
            timescale=("1ns", "1ps"),
            waves=waves,
            log_file=log_path,
        )
    except (Exception, SystemExit) as error:
        raise GateLevelError(f"{build}: Icarus Verilog build failed ({error}), log {log_path}") from None
    print(f"gl: {build}: compiled in {time.monotonic() - start:.0f} s", flush=True)

    # Refuse ports whose widths differ between the top level and a unit netlist
    log_lines = log_path.read_text(errors="replace").splitlines()
    mismatches = [line.strip() for line in log_lines if PORT_MISMATCH.search(line)]
    if mismatches:
        raise GateLevelError(f"{build}: port widths differ, first: {mismatches[0]} (log {log_path})")

    # Run the checks in one simulation, the reset check first so that it starts from X
    failures = []
    seed = f"gl_{build}"
    test_dir = build_dir / "run"
    test_dir.mkdir(parents=True, exist_ok=True)
    sim_log = test_dir / "sim.log"
    print(f"gl: {build}: simulating (log {sim_log})", flush=True)
    start = time.monotonic()
    parameters = PC_PARAMETERS if build == "pc" else {"NUM_CONV": num_conv}
    env = {
        "VHC_SEED_NAME": seed,
        "VHC_PARAMS": json.dumps({name: str(value) for name, value in parameters.items()}),
        "VHC_CONFIG": f"gl_{build}",
    }
    if build == "pc":
        env["VHC_GL_UNRESET_FLOPS"] = str(build_dir / "unreset_flops.txt")
    num_tests, num_failed = 0, 0
    stop = threading.Event()
    follower = threading.Thread(target=follow_log, args=(sim_log, build, stop), daemon=True)
    follower.start()
    try:
        results = runner.test(
            test_module=test_module,
            hdl_toplevel=top,
            hdl_toplevel_lang="verilog",
            seed=seed_value(seed),
            build_dir=build_dir / "sim",
            test_dir=test_dir,
            extra_env=env,
            waves=waves,
            results_xml=str(test_dir / "results.xml"),
            log_file=sim_log,
        )
        num_tests, num_failed = get_results(results)
    except (Exception, SystemExit) as error:
        failures.append(f"{build}: simulation did not complete ({error})")
    finally:
        stop.set()
        follower.join()
    seconds = time.monotonic() - start

    # Count model errors, which the simulator alone does not fail on
    log_text = sim_log.read_text(errors="replace") if sim_log.is_file() else ""
    model_errors = sum(MODEL_ERROR in line for line in log_text.splitlines())
    if model_errors:
        failures.append(f"{build}: {model_errors} macro model errors")
    if num_tests < len(checks) and not failures:
        failures.append(f"{build}: {num_tests} of {len(checks)} tests ran")
    if num_failed:
        failures.append(f"{build}: {num_failed} of {num_tests} tests failed")
    verdict = "FAILED" if failures else "passed"
    print(f"gl: {build}: {verdict} in {seconds:.0f} s of simulation", flush=True)
    return failures


def check_ram_models(work_dir: Path, shapes) -> list[str]:
    """Run the RAM wrappers on the macro models against a plain memory, one shape at a time."""
    failures = []
    folder = work_dir / "ram_models"
    folder.mkdir(parents=True, exist_ok=True)
    for depth, width, two_port in shapes:
        binary = folder / f"ram_{depth}x{width}_{two_port}.vvp"
        parameters = [f"-Pram_models_tb.DEPTH={depth}", f"-Pram_models_tb.WIDTH={width}"]
        parameters.append(f"-Pram_models_tb.TWO_PORT={two_port}")
        compile_command = ["iverilog", "-g2012", "-DVHC_SYNTH_MACROS", "-s", "ram_models_tb", *parameters]
        compile_command += ["-o", str(binary), str(RAM_CHECK), *map(str, RAM_WRAPPERS), *map(str, MODEL_FILES)]
        built = subprocess.run(compile_command, capture_output=True, text=True)
        if built.returncode != 0:
            failures.append(f"RAM model check {depth} x {width} did not compile: {built.stderr.strip()[-500:]}")
            continue
        result = subprocess.run(["vvp", "-n", str(binary)], capture_output=True, text=True)
        lines = [line for line in result.stdout.splitlines() if line.startswith("ram_models_tb:")]
        for line in lines:
            print(f"gl: {line}", flush=True)
        if result.returncode != 0 or not lines or not lines[-1].endswith(", PASS"):
            failures.append(f"RAM model check {depth} x {width} failed")
    return failures


def run_guarded(*args) -> list[str]:
    """Run one build, turning a setup error into a failure."""
    try:
        return run_build(*args)
    except GateLevelError as error:
        print(f"gl: {error}", flush=True)
        return [str(error)]


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--builds", nargs="+", default=list(ENGINE_BUILDS), choices=BUILDS)
    parser.add_argument("--pnr-dir", type=Path, default=REPO_DIR / "build" / "pnr", help="layout build folder")
    parser.add_argument("--stage", default="6_final", help="netlist name in the results folder, without .v")
    parser.add_argument("--netlist", type=Path, help="netlist of a whole build, in place of the layout folder")
    parser.add_argument("--num-conv", type=int, default=16, help="NUM_CONV the engine's netlists were built with")
    parser.add_argument("--work-dir", type=Path, default=REPO_DIR / "build" / "gl")
    parser.add_argument("--jobs", type=int, default=2, help="builds simulated at once")
    parser.add_argument("--waves", action="store_true")
    args = parser.parse_args()
    if args.netlist and len(args.builds) != 1:
        parser.error("--netlist needs exactly one build")
    if args.netlist and not args.netlist.is_file():
        parser.error(f"--netlist {args.netlist} not found")

    # Check the simulator
    for tool in ("iverilog", "vvp"):
        if shutil.which(tool) is None:
            print(f"gl: {tool} not found on PATH", flush=True)
            return 1

    # Check the macro models behind the RAM wrappers
    started = time.monotonic()
    work_dir = args.work_dir.resolve()
    print("gl: checking the macro models through the RAM wrappers", flush=True)
    shapes = RAM_SHAPES + (PC_RAM_SHAPES if "pc" in args.builds else ())
    failures = check_ram_models(work_dir, shapes)

    # Find the netlists
    found = {}
    for build in args.builds:
        try:
            if args.netlist:
                found[build] = {build: args.netlist}
            else:
                found[build] = find_netlists(args.pnr_dir.resolve(), build, args.stage)
        except GateLevelError as error:
            failures.append(str(error))
            print(f"gl: {error}", flush=True)

    # Simulate the builds side by side
    with ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        jobs = {
            build: pool.submit(run_guarded, build, netlists, work_dir, args.num_conv, args.waves)
            for build, netlists in found.items()
        }
        for build, job in jobs.items():
            failures += job.result()

    minutes = (time.monotonic() - started) / 60
    if failures:
        print(f"gl: {len(failures)} failures in {minutes:.1f} min:", flush=True)
        for failure in failures:
            print(f"gl:   {failure}", flush=True)
        return 1
    print(f"gl: every check passed for {' and '.join(args.builds)} in {minutes:.1f} min", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
