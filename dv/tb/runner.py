"""Verilator builds and cocotb runs for the testbench."""

from __future__ import annotations

import fcntl
import hashlib
import json
import os
import re
import shutil
import subprocess
from dataclasses import dataclass, field
from pathlib import Path

from cocotb_tools import runner as cocotb_runner
from cocotb_tools.check_results import get_results

REPO_DIR = Path(__file__).resolve().parents[2]
DEFAULT_RTL_DIR = REPO_DIR / "rtl"
WAIVER_FILE = REPO_DIR / "scripts" / "verilator.vlt"
STAMP_NAME = "vhc_build.stamp"
FAILED_NAME = "build.failed"

# Keep C++ compiles small, since several builds can run at once under pytest-xdist
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("VHC_BUILD_JOBS", "2"))


class BuildError(RuntimeError):
    """A configuration did not build."""


def rtl_dir() -> Path:
    """RTL tree to build from; the mutant runner points this at a mutated copy."""
    return Path(os.environ.get("VHC_RTL_DIR", DEFAULT_RTL_DIR)).resolve()


def coverage_enabled() -> bool:
    """Line, branch and cover-point counting, on for the shipped RTL unless VHC_COVERAGE is 0.

    A mutated copy (VHC_RTL_DIR) always builds without it, so mutant runs do not pay for it.
    """
    if rtl_dir() != DEFAULT_RTL_DIR.resolve():
        return False
    return os.environ.get("VHC_COVERAGE", "1") != "0"


def sim_root() -> Path:
    """Folder that holds one build folder per configuration."""
    if "VHC_SIM_DIR" in os.environ:
        return Path(os.environ["VHC_SIM_DIR"]).resolve()
    if rtl_dir() != DEFAULT_RTL_DIR.resolve():
        return rtl_dir().parent / "sim"
    return REPO_DIR / "build" / "sim"


def seed_value(seed_name: str) -> int:
    """Turn a readable seed name into a positive 31-bit seed."""
    digest = hashlib.sha256(seed_name.encode()).digest()
    return int.from_bytes(digest[:4], "little") & 0x7FFFFFFF or 1


def resolve_entry(entry: str) -> Path:
    """Map a path from a file list (relative to the repository) onto the RTL tree in use."""
    if entry.startswith("rtl/"):
        return rtl_dir() / entry[len("rtl/") :]
    return REPO_DIR / entry


def read_filelist(list_path: Path) -> list[Path]:
    """Read a .f file of plain paths, failing on any missing file."""
    if not list_path.is_file():
        raise BuildError(f"file list {list_path} not found")
    paths = []
    for raw in list_path.read_text().splitlines():
        entry = raw.split("//", 1)[0].strip()
        if not entry:
            continue
        if entry.startswith(("-", "+")):
            raise BuildError(f"{list_path}: options are not supported in file lists: {entry}")
        paths.append(resolve_entry(entry))
    missing = [str(path) for path in paths if not path.is_file()]
    if missing:
        raise BuildError(f"{list_path} names missing files: {', '.join(missing)}")
    return paths


@dataclass(frozen=True)
class SimConfig:
    """One Verilator build.

    A top-level configuration takes build (se or de) and num_conv and reads rtl/vhc_<build>.f.
    The projection compressor is the build pc: it reads rtl/vhc_pc.f with top vhc_pc_top and the
    checkers of rtl/chk_pc.f, and takes no num_conv. The photon-counting engine is the build pcd
    in the same way: rtl/vhc_pcd.f, top vhc_pcd_top, checkers rtl/chk_pcd.f, and the parameters
    MAX_ROW_LEN, MAX_PIXELS and COUNT_W.
    A unit configuration names its top and its RTL files (relative to rtl/) instead, and can
    name the checker files (relative to rtl/chk/) it needs in place of the whole rtl/chk.f.
    """

    build: str = "se"
    num_conv: int = 4
    defines: dict[str, str] = field(default_factory=dict)
    parameters: dict[str, object] = field(default_factory=dict)
    name: str | None = None
    top: str | None = None
    rtl_files: tuple[str, ...] | None = None
    tb_files: tuple[str, ...] = ()
    checkers: bool | tuple[str, ...] = True
    waves: bool = False

    @property
    def compressor(self) -> bool:
        return self.build == "pc"

    @property
    def companion(self) -> bool:
        """A companion block (pc or pcd): its own top, checkers and parameters, no num_conv."""
        return self.build in ("pc", "pcd")

    @property
    def toplevel(self) -> str:
        if self.top:
            return self.top
        return f"vhc_{self.build}_top" if self.companion else f"vhc_{self.build}"

    @property
    def config_name(self) -> str:
        if self.name:
            return self.name
        if self.companion:
            parts = [self.build] + [f"{key}{value}".lower() for key, value in sorted(self.parameters.items())]
        else:
            parts = [self.build, f"c{self.num_conv}"]
        parts += [f"{key}{value}".lower() for key, value in sorted(self.defines.items())]
        if not self.checkers:
            parts.append("nochk")
        return re.sub(r"[^A-Za-z0-9_]+", "_", "_".join(parts))

    def all_parameters(self) -> dict[str, object]:
        params = dict(self.parameters)
        if self.rtl_files is None and not self.companion:
            params.setdefault("NUM_CONV", self.num_conv)
        return params

    def sources(self) -> list[Path]:
        if self.rtl_files is None:
            design = read_filelist(rtl_dir() / f"vhc_{self.build}.f")
        else:
            design = [rtl_dir() / name for name in self.rtl_files]
        if isinstance(self.checkers, tuple):
            checkers = [rtl_dir() / "chk" / name for name in self.checkers]
        elif self.checkers:
            checkers = read_filelist(rtl_dir() / (f"chk_{self.build}.f" if self.companion else "chk.f"))
        else:
            checkers = []
        testbench = [REPO_DIR / name for name in self.tb_files]
        missing = [str(path) for path in design + checkers + testbench if not path.is_file()]
        if missing:
            raise BuildError(f"{self.config_name}: missing sources: {', '.join(missing)}")
        return design + checkers + testbench

    def build_args(self) -> list[str]:
        args = ["--x-assign", "unique", "--x-initial", "unique", "--no-timing"]
        if self.checkers:
            args.append("--assert")

        # Count lines, branches and cover points
        # The counters in an always_comb block keep Verilator from splitting it, so the table
        # bank's arbitration shows as a loop (UNOPTFLAT). Yosys checks for real loops in elab.
        if coverage_enabled():
            args += ["--coverage-line", "--coverage-user", "-Wno-UNOPTFLAT"]

        # Set the C++ optimization level from VHC_CXX_OPT
        # Mutant runs ask for -O0, because their model builds cost more than the slower simulation.
        level = os.environ.get("VHC_CXX_OPT", "")
        if level:
            if not re.fullmatch(r"-O[0-3sg]", level):
                raise BuildError(f"VHC_CXX_OPT must be -O0 to -O3, -Os or -Og, not {level}")
            args += ["-CFLAGS", level]
        return args


def _verilator_version() -> str:
    result = subprocess.run(["verilator", "--version"], capture_output=True, text=True, check=True)
    return result.stdout.strip()


def _stamp(config: SimConfig, sources: list[Path]) -> str:
    """Hash of everything that decides the build, so a changed source or option rebuilds."""
    digest = hashlib.sha256()
    description = {
        "verilator": _verilator_version(),
        "top": config.toplevel,
        "args": config.build_args(),
        "defines": config.defines,
        "parameters": {key: str(value) for key, value in config.all_parameters().items()},
        "waves": config.waves or os.environ.get("WAVES", ""),
        "sources": [str(path) for path in sources],
    }
    digest.update(json.dumps(description, sort_keys=True).encode())
    for path in sources + [WAIVER_FILE]:
        digest.update(path.read_bytes())
    return digest.hexdigest()


def build(config: SimConfig) -> Path:
    """Build a configuration once; later calls and other pytest workers reuse it."""
    build_dir = sim_root() / config.config_name
    build_dir.mkdir(parents=True, exist_ok=True)
    lock_path = sim_root() / f"{config.config_name}.lock"

    with open(lock_path, "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp_path = build_dir / STAMP_NAME
        failed_path = build_dir / FAILED_NAME
        try:
            sources = config.sources()
            stamp = _stamp(config, sources)
        except BuildError as error:
            failed_path.write_text(f"no sources\n{error}")
            raise

        binary = build_dir / config.toplevel
        if stamp_path.is_file() and stamp_path.read_text() == stamp and binary.is_file():
            print(f"runner: {config.config_name} is up to date")
            return build_dir

        # Report a failed build of the same sources without trying again
        if failed_path.is_file():
            recorded_stamp, _, message = failed_path.read_text().partition("\n")
            if recorded_stamp == stamp:
                raise BuildError(message)

        stamp_path.unlink(missing_ok=True)
        failed_path.unlink(missing_ok=True)
        log_path = build_dir / "build.log"
        print(f"runner: building {config.config_name} (top {config.toplevel}, log {log_path})")
        runner = cocotb_runner.get_runner("verilator")
        try:
            runner.build(
                sources=[cocotb_runner.VerilatorControlFile(WAIVER_FILE), *sources],
                hdl_toplevel=config.toplevel,
                build_args=config.build_args(),
                defines=config.defines,
                parameters=config.all_parameters(),
                build_dir=build_dir,
                always=True,
                timescale=("1ns", "1ps"),
                waves=config.waves,
                log_file=log_path,
            )
        except (Exception, SystemExit):
            tail = log_path.read_text(errors="replace").splitlines()[-60:] if log_path.is_file() else []
            message = f"{config.config_name} failed to build (log {log_path}):\n" + "\n".join(tail)
            failed_path.write_text(f"{stamp}\n{message}")
            raise BuildError(message) from None
        stamp_path.write_text(stamp)
        return build_dir


def run_test(
    config: SimConfig,
    module: str,
    testcase: str | None = None,
    seed: str = "default",
    plusargs: tuple[str, ...] = (),
    extra_env: dict[str, str] | None = None,
) -> None:
    """Run cocotb tests of one module on a configuration, failing the calling pytest test on error."""
    build_dir = build(config)
    run_name = re.sub(r"[^A-Za-z0-9_.-]+", "_", f"{module}.{testcase or 'all'}.{seed}")
    test_dir = build_dir / "runs" / run_name
    if test_dir.exists():
        shutil.rmtree(test_dir)
    test_dir.mkdir(parents=True)

    value = seed_value(seed)
    env = {
        "VHC_SEED": str(value),
        "VHC_SEED_NAME": seed,
        "VHC_PARAMS": json.dumps({key: str(val) for key, val in config.all_parameters().items()}),
        "VHC_CONFIG": config.config_name,
    }
    env.update(extra_env or {})

    print(f"runner: {config.config_name}: {module} {testcase or '(all)'} seed {seed} = {value}")
    runner = cocotb_runner.get_runner("verilator")
    try:
        results = runner.test(
            test_module=module,
            hdl_toplevel=config.toplevel,
            hdl_toplevel_lang="verilog",
            testcase=testcase,
            seed=value,
            build_dir=build_dir,
            test_dir=test_dir,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{value}", *plusargs],
            extra_env=env,
            waves=config.waves,
            results_xml=str(test_dir / "results.xml"),
        )
    except (SystemExit, RuntimeError) as error:
        raise AssertionError(
            f"{config.config_name}: {module} {testcase or ''} failed ({error}), run folder {test_dir}"
        ) from None

    # A filter that matched nothing is a failure, not a pass
    num_tests, num_failed = get_results(results)
    if num_tests == 0:
        raise AssertionError(f"{config.config_name}: no cocotb test matched {module} {testcase}")
    if num_failed:
        raise AssertionError(f"{config.config_name}: {num_failed} of {num_tests} cocotb tests failed")
