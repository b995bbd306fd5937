#!/usr/bin/env python3
"""Formal proof runner."""

from __future__ import annotations

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

from mutants import usable_cpus

REPO_DIR = Path(__file__).resolve().parents[1]
PROOF_DIR = REPO_DIR / "dv" / "formal"
WORK_DIR = REPO_DIR / "build" / "formal"
TOOLS = ["sby", "yosys", "yosys-abc", "yosys-smtbmc"]
DEFAULT_TIMEOUT = 900
STEP_SUFFIX = "_step"
SECTION = re.compile(r"^\s*\[(?P<name>[^\]]+)\]\s*$")


def read_options(sby_file: Path) -> dict[str, str]:
    """Return the [options] entries of one .sby file."""
    options = {}
    section = ""
    for line in sby_file.read_text().splitlines():
        match = SECTION.match(line)
        if match:
            section = match.group("name").strip()
            continue
        words = line.split("#", 1)[0].split()
        if section == "options" and len(words) >= 2:
            options[words[0]] = words[1]
    return options


def describe(name: str, options: dict[str, str]) -> tuple[str, str]:
    """Return the mode and the depth column of one proof."""
    mode = options.get("mode", "bmc")
    if mode == "prove":
        return mode, "unbounded"

    # A proof NAME_step.sby is the induction step of NAME.sby, which is then its base case
    if name.endswith(STEP_SUFFIX) and (PROOF_DIR / f"{name[: -len(STEP_SUFFIX)]}.sby").is_file():
        return "step", "induction"
    if (PROOF_DIR / f"{name}{STEP_SUFFIX}.sby").is_file():
        return "base", f"depth {options.get('depth', '20')}"
    return mode, f"depth {options.get('depth', '20')}"


def read_status(work: Path) -> str:
    """Return the status word that sby wrote, or ERROR when it wrote none."""
    status_file = work / "status"
    if not status_file.is_file():
        return "ERROR"
    words = status_file.read_text().split()
    if not words:
        return "ERROR"

    # Report an undecided proof as a failure, because it proves nothing
    status = words[0]
    if status == "UNKNOWN":
        return "FAIL"
    return status


def run_proof(sby_file: Path, timeout: float) -> dict[str, object]:
    """Run one proof in its own work folder and return its result."""
    name = sby_file.stem
    work = WORK_DIR / name
    mode, depth = describe(name, read_options(sby_file))
    if work.exists():
        shutil.rmtree(work)
    WORK_DIR.mkdir(parents=True, exist_ok=True)

    # Keep TMPDIR short and TERM set, because ABC can hang otherwise
    env = dict(os.environ)
    env["TMPDIR"] = "/tmp"
    env.setdefault("TERM", "dumb")

    # Run from the proof's folder so that its [files] paths resolve there
    start = time.monotonic()
    log_path = WORK_DIR / f"{name}.log"
    with open(log_path, "w") as log:
        process = subprocess.Popen(
            ["sby", "-f", "-d", str(work), sby_file.name],
            cwd=sby_file.parent,
            env=env,
            stdout=log,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            process.wait(timeout=timeout)
            status = read_status(work)
            if process.returncode != 0 and status == "PASS":
                status = "ERROR"
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = "TIMEOUT"
    seconds = time.monotonic() - start
    return {"name": name, "status": status, "mode": mode, "depth": depth, "seconds": seconds, "log": log_path}


def main() -> int:
    parser = argparse.ArgumentParser(description="Run every SymbiYosys proof under dv/formal.")
    parser.add_argument("names", nargs="*", help="proof names to run (default: all)")
    parser.add_argument("--jobs", type=int, default=usable_cpus(), help="proofs run in parallel")
    parser.add_argument(
        "--timeout",
        type=float,
        default=float(os.environ.get("VHC_FORMAL_TIMEOUT", DEFAULT_TIMEOUT)),
        help="seconds before a proof is stopped and counted as TIMEOUT",
    )
    args = parser.parse_args()

    # Check the tools
    missing = [tool for tool in TOOLS if shutil.which(tool) is None]
    if missing:
        print(f"formal: ERROR missing tools: {' '.join(missing)}", flush=True)
        return 1

    # Find the proofs
    proofs = sorted(PROOF_DIR.glob("*.sby"))
    if args.names:
        wanted = set(args.names)
        unknown = wanted - {proof.stem for proof in proofs}
        if unknown:
            print(f"formal: ERROR unknown proofs: {' '.join(sorted(unknown))}", flush=True)
            return 1
        proofs = [proof for proof in proofs if proof.stem in wanted]
    if not proofs:
        print("formal: ERROR no .sby files found in dv/formal", flush=True)
        return 1

    # Run the proofs and report each as it finishes
    jobs = max(1, min(args.jobs, len(proofs)))
    print(f"formal: running {len(proofs)} proofs, {jobs} at a time, timeout {args.timeout:.0f} s", flush=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_proof, proof, args.timeout) for proof in proofs]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            results.append(result)
            print(
                f"{result['name']:<28} {result['status']:<8} {result['mode']:<6} {result['depth']:<10} "
                f"{result['seconds']:7.1f} s",
                flush=True,
            )
            if result["status"] != "PASS":
                print(f"    log: {result['log']}", flush=True)

    # Summarize, naming the proofs that base and step make unbounded
    failed = [result["name"] for result in results if result["status"] != "PASS"]
    passed = {result["name"] for result in results if result["status"] == "PASS"}
    for result in sorted(results, key=lambda item: item["name"]):
        if result["mode"] == "step":
            base = result["name"][: -len(STEP_SUFFIX)]
            verdict = "unbounded by induction" if {base, result["name"]} <= passed else "not proved"
            print(f"formal: {base}: {verdict} (base case {base}, step {result['name']})", flush=True)
    print(f"formal: {len(results) - len(failed)} of {len(results)} proofs passed", flush=True)
    if failed:
        print(f"formal: not passed: {' '.join(sorted(failed))}", flush=True)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
