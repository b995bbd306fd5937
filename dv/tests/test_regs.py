"""Register map tests."""

from __future__ import annotations

import random
import re
import subprocess
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from model import vhc_model as vm
from tb.env import VhcEnv
from tb.runner import REPO_DIR, SimConfig, run_test

MODULE = Path(__file__).stem
HEADER = REPO_DIR / "include" / "vhc_regs.h"
SE_SMALL = SimConfig(build="se", num_conv=4)
DE_SMALL = SimConfig(build="de", num_conv=4)
IRQ_LATENCY = 2

# Register map as the specification's register table gives it


@dataclass(frozen=True)
class Register:
    name: str
    offset: int
    kind: str
    fields: dict = field(default_factory=dict)
    reset: int | None = 0

    @property
    def mask(self) -> int:
        bits = 0
        for high, low in self.fields.values():
            bits |= ((1 << (high - low + 1)) - 1) << low
        return bits


def _fields(*items):
    return {name: span for name, span in items}


REGISTERS = (
    Register("ID", 0x000, "RO", _fields((None, (31, 0))), 0x56484301),
    Register("BUILD", 0x004, "RO", _fields(("NUM_SETS", (1, 0)), ("NUM_CONV", (25, 16))), None),
    Register(
        "CTRL",
        0x008,
        "RW",
        _fields(("ENABLE", (0, 0)), ("TRACK_ENABLE", (1, 1)), ("INTERP_ENABLE", (2, 2))),
        0x4,
    ),
    Register(
        "STATUS",
        0x00C,
        "RO",
        _fields(
            ("VIEW_OPEN", (0, 0)),
            ("CAPTURE_ACTIVE", (1, 1)),
            ("TRACKER_BUSY", (2, 2)),
            ("INPUT_EMPTY", (3, 3)),
            ("OUTPUT_EMPTY", (4, 4)),
            ("SWAP_PENDING", (5, 5)),
        ),
        0x18,
    ),
    Register("SWAP", 0x010, "W1", _fields((None, (4, 0)))),
    Register("COMPLETE", 0x014, "W1", _fields((None, (4, 0)))),
    Register("TABLE_ACTIVE", 0x018, "RO", _fields((None, (4, 0)))),
    Register("TABLE_VALID", 0x01C, "RO", _fields((None, (5, 0)))),
    Register("TABLE_OWNER", 0x020, "RO", _fields(("owned", (4, 0)), ("locked", (12, 8)))),
    Register("SAT_LEVEL", 0x024, "RW", _fields((None, (19, 0))), 0xFFFFF),
    Register("STUCK_VIEWS", 0x028, "RW", _fields((None, (4, 0))), 16),
    Register("GAIN_MIN", 0x02C, "RW", _fields((None, (23, 0))), 0x100000),
    Register("GAIN_MAX", 0x030, "RW", _fields((None, (23, 0))), 0xFFFFFF),
    Register("CAP_CFG", 0x040, "RW", _fields(("MODE", (1, 0)), ("SET", (4, 4))), 0),
    Register("CAP_FRAMES", 0x044, "RW", _fields(("N", (10, 0))), 256),
    Register("CAP_CMD", 0x048, "W1", _fields(("ARM", (0, 0)), ("ABORT", (1, 1)))),
    Register(
        "CAP_STATUS",
        0x04C,
        "RO",
        _fields(("STATE", (2, 0)), ("RESULT", (7, 4)), ("accepted", (26, 16))),
    ),
    Register("CAP_DISCARDED", 0x050, "RO", _fields((None, (10, 0)))),
    Register("CAP_DISCARD_LIMIT", 0x054, "RW", _fields((None, (10, 0))), 64),
    Register("DARK_DISTANCE", 0x058, "RW", _fields((None, (16, 0))), 0x1000),
    Register("LEAK_THRESHOLD", 0x05C, "RW", _fields((None, (16, 0))), 0x400),
    Register("LEAK_COUNT", 0x060, "RW", _fields((None, (10, 0))), 0),
    Register("REJECT_LIMIT", 0x064, "RW", _fields((None, (5, 0))), 32),
    Register("FLAT_TARGET", 0x068, "RW", _fields((None, (19, 0))), 0x80000),
    Register("FLAT_MIN", 0x06C, "RW", _fields((None, (19, 0))), 0x100),
    Register("TRK_CFG", 0x080, "RW", _fields(("SHIFT", (3, 0)), ("INTERVAL", (15, 8))), 0x0102),
    Register("TRK_OFS_LIMIT", 0x084, "RW", _fields((None, (19, 0))), 0x1000),
    Register("TRK_INJ_LIMIT", 0x088, "RW", _fields((None, (19, 0))), 0x1000),
    Register("TRK_OFS_STEP", 0x08C, "RW", _fields((None, (15, 0))), 0x10),
    Register("TRK_GAIN_STEP", 0x090, "RW", _fields((None, (23, 0))), 0x4000),
    Register("TRK_GAIN_MIN", 0x094, "RW", _fields((None, (23, 0))), 0x780000),
    Register("TRK_GAIN_MAX", 0x098, "RW", _fields((None, (23, 0))), 0x880000),
    Register("TRK_INJ_TARGET", 0x09C, "RW", _fields((None, (19, 0))), 0x40000),
    Register("TRK_INJ_RECIP", 0x0A0, "RW", _fields((None, (31, 0))), 0x20000000),
    Register("TRK_STATUS", 0x0A4, "RO", _fields(("WALKING", (0, 0)), ("SWAP_PENDING", (1, 1)))),
    Register("IRQ_STATUS", 0x100, "W1C", _fields((None, (31, 0)))),
    Register("IRQ_ENABLE", 0x104, "RW", _fields((None, (31, 0))), 0),
)
COUNT_BASE = 0x200
COUNTERS = tuple(Register(f"COUNT_{index}", COUNT_BASE + 4 * index, "WC", _fields((None, (31, 0)))) for index in range(32))
ALL_REGISTERS = REGISTERS + COUNTERS
BY_NAME = {register.name: register for register in ALL_REGISTERS}
DEFINED = {register.offset for register in ALL_REGISTERS}

EVENTS = (
    "CRC_ERR", "GAP", "MISSING", "SHORT", "LONG", "NO_TRAILER", "ORPHAN", "TAG_ERR",
    "SAT", "STUCK", "KV_SEQ", "VIEW_DROPPED", "GAIN_CLAMP", "AXI_ERROR", "AXI_GAIN_BAD", "CMD_REFUSED",
    "DARK_OUTLIER", "LEAK_FRAME", "FRAME_DISCARD", "REJECT_LIMIT", "FLAT_LOW", "FLAT_CLAMP", "FLAT_STICKY", "CAP_ERROR",
    "ARM_REFUSED", "TRK_FROZEN", "TRK_SKIP_CONV", "INTERP_FAIL", "CAP_DONE", "TRK_SWAP", "VIEW_OUT", "VIEW_IN",
)  # fmt: skip
EVENT = {name: index for index, name in enumerate(EVENTS)}

TABLE_BITS = {"DARK_SET0": 0, "FLAT_SET0": 1, "DARK_SET1": 2, "FLAT_SET1": 3, "SLICE": 4}

# STATUS bits that show the FIFOs empty; the register table gives STATUS a reset value of 0
# while these bits describe FIFOs that reset leaves empty, so they are checked by meaning
STATUS_EMPTY_BITS = 0x18


def build_value(num_sets: int, num_conv: int) -> int:
    return num_sets | num_conv << 16


def rw_value(register: Register, data: int) -> int:
    """What an RW register reads after a write of data."""
    value = data & register.mask
    if register.name == "TRK_CFG":
        interval = value >> 8 & 0xFF
        if interval % 2 == 0:
            interval += 1
        value = (value & 0xF) | interval << 8
    return value


def reset_value(register: Register, env: VhcEnv) -> int:
    if register.name == "BUILD":
        return build_value(env.num_sets, env.num_conv)
    if register.name == "STATUS":
        return STATUS_EMPTY_BITS
    return register.reset


# Header parsing

DEFINE = re.compile(r"^\s*#\s*define\s+(VHC_\w+)(\(?)\s*(.*?)\s*(?:/\*.*\*/)?\s*$")
NUMBER = re.compile(r"^\(?\s*(0[xX][0-9a-fA-F]+|\d+)\s*([uU]?[lL]{0,2}|[lL]{1,2}[uU]?)\s*\)?$")


def parse_header(path: Path = HEADER) -> tuple[dict, list]:
    """Integer object-like macros of the header, and the names of the function-like ones."""
    if not path.is_file():
        raise AssertionError(f"register header {path} not found")
    values = {}
    functions = []
    text = path.read_text()
    # Join continued lines
    text = re.sub(r"\\\n", " ", text)
    for line in text.splitlines():
        match = DEFINE.match(line)
        if not match:
            continue
        name, paren, body = match.groups()
        if paren:
            functions.append(name)
            continue
        if name.endswith("_H") and not body:
            continue
        number = NUMBER.match(body)
        if not number:
            raise AssertionError(f"header: cannot read the value of {name}: {body!r}")
        values[name] = int(number.group(1), 0)
    return values, functions


def header_problems(values: dict) -> list[str]:
    """Every difference between the header and the specification's register table."""
    problems = []

    def expect(name, want):
        if name not in values:
            problems.append(f"{name} missing")
        elif values[name] != want:
            problems.append(f"{name} is {values[name]:#x}, the specification gives {want:#x}")

    # Offsets, resets and fields
    for register in REGISTERS:
        prefix = f"VHC_{register.name}_"
        expect(prefix + "OFFSET", register.offset)
        if register.reset is not None:
            expect(prefix + "RESET", register.reset)
        named = {name: span for name, span in register.fields.items() if name and name.isupper()}
        for name, (high, low) in named.items():
            expect(f"{prefix}{name}_MASK", ((1 << (high - low + 1)) - 1) << low)
            expect(f"{prefix}{name}_SHIFT", low)
        masks = [
            value
            for key, value in values.items()
            if key.startswith(prefix) and key.endswith("MASK") and not _belongs_elsewhere(key, register.name)
        ]
        union = 0
        for mask in masks:
            union |= mask
        # The ID register is one constant and needs no field mask
        if register.name != "ID" and union != register.mask:
            problems.append(f"{register.name}: header field masks cover {union:#x}, the specification {register.mask:#x}")
    for counter in COUNTERS:
        expect(f"VHC_{counter.name}_OFFSET", counter.offset)
    if "VHC_COUNT_BASE_OFFSET" in values:
        expect("VHC_COUNT_BASE_OFFSET", COUNT_BASE)
    expect("VHC_COUNT_STRIDE", 4)
    expect("VHC_COUNT_RESET", 0)

    # No register that the specification does not have
    known = {f"VHC_{register.name}_OFFSET" for register in ALL_REGISTERS} | {"VHC_COUNT_BASE_OFFSET"}
    for key in values:
        if key.endswith("_OFFSET") and key not in known:
            problems.append(f"{key} names no register of the specification")

    # Events
    expect("VHC_NUM_EVENTS", 32)
    for index, name in enumerate(EVENTS):
        expect(f"VHC_EVT_{name}", index)
    extra = [key for key in values if key.startswith("VHC_EVT_") and key[len("VHC_EVT_") :] not in EVENT]
    problems += [f"{key} is not an event of the specification" for key in extra]

    # Table bit vector, address map, entry layouts and identity values
    for name, bit in TABLE_BITS.items():
        expect(f"VHC_TBL_BIT_{name}", bit)
    expect("VHC_TBL_ENTRY_BYTES", 8)
    expect("VHC_TBL_REGION_SHIFT", 20)
    expect("VHC_TBL_REGION_MASK", 0x700000)
    expect("VHC_TBL_SET_SHIFT", 19)
    expect("VHC_TBL_SET_MASK", 0x80000)
    expect("VHC_TBL_BANK_SHIFT", 18)
    expect("VHC_TBL_BANK_MASK", 0x40000)
    expect("VHC_TBL_INDEX_SHIFT", 3)
    expect("VHC_TBL_INDEX_MASK", 0x3FFF8)
    expect("VHC_TBL_REGION_DARK", 0)
    expect("VHC_TBL_REGION_FLAT", 1)
    expect("VHC_TBL_REGION_SLICE", 2)
    expect("VHC_TBL_REGION_CONV_ENABLE", 3)
    expect("VHC_DARK_ENTRY_O_SHIFT", 0)
    expect("VHC_DARK_ENTRY_O_MASK", 0xFFFFFF)
    expect("VHC_FLAT_ENTRY_G_SHIFT", 0)
    expect("VHC_FLAT_ENTRY_G_MASK", 0xFFFFFF)
    expect("VHC_FLAT_ENTRY_B_SHIFT", 31)
    expect("VHC_FLAT_ENTRY_B_MASK", 1 << 31)
    expect("VHC_SLICE_ENTRY_O_SHIFT", 0)
    expect("VHC_SLICE_ENTRY_O_MASK", 0xFFFF)
    expect("VHC_SLICE_ENTRY_G_SHIFT", 32)
    expect("VHC_SLICE_ENTRY_G_MASK", 0xFFFFFF << 32)
    expect("VHC_IDENTITY_O", 0)
    expect("VHC_IDENTITY_G", 1 << 22)
    expect("VHC_IDENTITY_SLICE_O", 0)
    expect("VHC_IDENTITY_SLICE_G", 1 << 23)

    # Enumerated field values
    enumerations = {
        "VHC_CAP_MODE_": {"DARK_MEAN": 0, "DARK_MIN": 1, "FLAT": 2},
        "VHC_CAP_STATE_": {"IDLE": 0, "ARMED": 1, "PASS": 2, "DONE": 3, "FAILED": 4},
        "VHC_CAP_RESULT_": {
            "NONE": 0, "OK": 1, "NO_PRIOR": 2, "BUSY": 3, "BAD_CONFIG": 4, "DISCARD_LIMIT": 5, "ABORTED": 6,
        },
    }  # fmt: skip
    for prefix, members in enumerations.items():
        for name, value in members.items():
            expect(prefix + name, value)
        extra = [key for key in values if key.startswith(prefix) and key[len(prefix) :] not in members]
        problems += [f"{key} is not a value of the specification" for key in extra]
    return problems


def _belongs_elsewhere(key: str, register_name: str) -> bool:
    """True when a define under VHC_<register>_ is really a longer register's (none today)."""
    return any(
        other.name != register_name
        and other.name.startswith(register_name + "_")
        and key.startswith(f"VHC_{other.name}_")
        for other in REGISTERS
    )


# Plain tests of the header


def test_header_against_spec():
    values, _ = parse_header()
    print(f"header: {len(values)} integer macros read")
    problems = header_problems(values)
    for problem in problems:
        print(f"header: {problem}")
    assert not problems, f"{len(problems)} differences between the header and the specification"


def test_header_compiles(tmp_path):
    """The C compiler must see exactly the values the parser read, and the address macros must agree."""
    values, functions = parse_header()
    for needed in ("VHC_COUNT_OFFSET", "VHC_TBL_ADDR", "VHC_TBL_SLICE_INDEX"):
        assert needed in functions, f"header has no {needed} macro"
    lines = ["#include <stdio.h>", f'#include "{HEADER}"', "int main(void) {"]
    for name in values:
        lines.append(f'  printf("%s %llu\\n", "{name}", (unsigned long long)({name}));')
    rng = random.Random("header_macros")
    calls = []
    for event in range(32):
        calls.append((f"VHC_COUNT_OFFSET({event})", COUNT_BASE + 4 * event))
    for _ in range(32):
        region, set_index, bank, index = rng.randrange(4), rng.randrange(2), rng.randrange(2), rng.randrange(1 << 15)
        calls.append(
            (f"VHC_TBL_ADDR({region}, {set_index}, {bank}, {index})", vm.table_address(region, set_index, bank, index))
        )
    for conv, slice_index in ((0, 0), (3, 7), (511, 5)):
        calls.append((f"VHC_TBL_SLICE_INDEX({conv}, {slice_index})", 8 * conv + slice_index))
    for conv in (0, 63, 64, 511):
        calls.append((f"VHC_TBL_CONV_ENABLE_WORD({conv})", conv // 64))
        calls.append((f"VHC_TBL_CONV_ENABLE_BIT({conv})", conv % 64))
    for number, (call, _) in enumerate(calls):
        lines.append(f'  printf("call{number} %llu\\n", (unsigned long long)({call}));')
    lines += ["  return 0;", "}"]
    source = tmp_path / "header_check.c"
    source.write_text("\n".join(lines) + "\n")
    binary = tmp_path / "header_check"
    compiled = subprocess.run(
        ["cc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic", "-o", str(binary), str(source)],
        capture_output=True,
        text=True,
    )
    assert compiled.returncode == 0, f"header does not compile cleanly:\n{compiled.stderr}"
    output = subprocess.run([str(binary)], capture_output=True, text=True, check=True).stdout.split("\n")
    seen = dict(line.split() for line in output if line)
    for name, value in values.items():
        assert int(seen[name]) == value, f"{name}: C gives {seen[name]}, parsed {value:#x}"
    for number, (call, want) in enumerate(calls):
        got = int(seen[f"call{number}"])
        assert got == want, f"{call} = {got:#x}, the specification gives {want:#x}"
    print(f"header: {len(values)} macros and {len(calls)} macro calls agree with the C compiler")


# Simulation helpers


async def started(dut) -> VhcEnv:
    env = VhcEnv(dut)
    await env.start()
    env.log.info(f"regs: {env.build.upper()} with {env.num_conv} converters, seed {env.seed}")
    return env


def check(env: VhcEnv, condition: bool, message: str) -> None:
    if not condition:
        env.scoreboard.error(message)


async def read_all(env: VhcEnv) -> dict:
    values = {}
    for register in ALL_REGISTERS:
        data, error = await env.apb.read(register.offset)
        check(env, not error, f"{register.name}: pslverr on a read")
        values[register.name] = data
    return values


async def irq_level(env: VhcEnv) -> int:
    await ClockCycles(env.dut.clk, IRQ_LATENCY)
    await ReadOnly()
    value = int(env.dut.irq.value)
    await RisingEdge(env.dut.clk)
    return value


def finish_checks(env: VhcEnv) -> None:
    errors = env.scoreboard.errors
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# Reset values


@cocotb.test()
async def reset_values(dut):
    """Every register after reset, and irq low."""
    env = await started(dut)
    values = await read_all(env)
    for register in ALL_REGISTERS:
        want = reset_value(register, env)
        got = values[register.name]
        check(env, got == want, f"{register.name} resets to {got:#010x}, expected {want:#010x}")
    check(env, int(dut.irq.value) == 0, "irq high after reset")
    env.log.info(f"regs: {len(ALL_REGISTERS)} registers read after reset")
    finish_checks(env)


@cocotb.test()
async def header_against_rtl(dut):
    """Offsets and reset values of the C header read back from the block after reset."""
    env = await started(dut)
    values, _ = parse_header()
    compared = 0
    for register in REGISTERS:
        base = f"VHC_{register.name}"
        offset = values.get(base + "_OFFSET")
        if offset is None:
            check(env, False, f"{base}: header gives no offset")
            continue
        data, error = await env.apb.read(offset)
        check(env, not error, f"{base} at {offset:#05x}: pslverr")
        if base == "VHC_BUILD":
            want = (env.num_sets << values["VHC_BUILD_NUM_SETS_SHIFT"]) | (
                env.num_conv << values["VHC_BUILD_NUM_CONV_SHIFT"]
            )
        elif base + "_RESET" in values:
            want = values[base + "_RESET"]
        else:
            check(env, False, f"{base}: header gives no reset value")
            continue
        check(env, data == want, f"{base}: block reads {data:#010x} after reset, header gives {want:#010x}")
        compared += 1
    for event in range(values["VHC_NUM_EVENTS"]):
        offset = values.get(f"VHC_COUNT_{event}_OFFSET")
        if offset is None:
            check(env, False, f"VHC_COUNT_{event}: header gives no offset")
            continue
        data, error = await env.apb.read(offset)
        check(env, not error and data == values["VHC_COUNT_RESET"], f"counter {event} at {offset:#05x}: {data}/{error}")
        compared += 1
    env.log.info(f"regs: {compared} header registers compared with the block")
    check(env, compared == len(ALL_REGISTERS), f"{compared} registers compared, the map has {len(ALL_REGISTERS)}")
    finish_checks(env)


def header_fields(values: dict, register: Register) -> dict:
    """Fields the header gives for one register: name (empty for the whole register) to (mask, shift)."""
    prefix = f"VHC_{register.name}_"
    fields = {}
    for key, mask in values.items():
        if not (key.startswith(prefix) and key.endswith("_MASK")) or _belongs_elsewhere(key, register.name):
            continue
        name = key[len(prefix) : -len("_MASK")]
        shift_key = f"{prefix}{name}_SHIFT" if name else f"{prefix}SHIFT"
        fields[name] = (mask, values.get(shift_key))
    return fields


def stored_value(register: Register, data: int, union: int) -> int:
    """What an RW register reads after a write of data, with the header's field masks."""
    value = data & union
    if register.name == "TRK_CFG":
        interval = value >> 8 & 0xFF
        value = (value & ~0xFF00) | (interval + 1 - interval % 2) << 8
    return value


@cocotb.test()
async def header_fields_rtl(dut):
    """Every field mask and shift of the C header against the block: RW fields read back, other registers keep to their fields."""
    env = await started(dut)
    values, _ = parse_header()
    checked = 0

    # Set as many status bits as cheaply possible: every table complete and swapped, events raised
    tables = 0x13 if env.num_sets == 1 else 0x1F
    for set_index in range(env.num_sets):
        await env.axi_write(vm.table_address(vm.REGION_SLICE, set_index, 1, 0), [1 << 55])
    await env.write(BY_NAME["COMPLETE"].offset, tables)
    await env.write(BY_NAME["SWAP"].offset, tables)
    env.model.settle()
    await env.axi_read(0x700000, 1)
    env.send(vm.loose_beats([1]))
    await env.wait_idle()

    registers = list(REGISTERS) + [Register("COUNT", COUNT_BASE + 4 * index, "RC") for index in range(32)]
    for register in registers:
        fields = header_fields(values, register)
        if not fields:
            check(env, False, f"{register.name}: the header gives no field mask")
            continue
        union = 0
        for name, (mask, shift) in fields.items():
            lowest = (mask & -mask).bit_length() - 1
            contiguous = ((mask >> lowest) + 1) & (mask >> lowest) == 0
            check(env, shift == lowest and contiguous, f"{register.name}.{name or '(all)'}: mask {mask:#x} with shift {shift}")
            union |= mask
        offset = register.offset
        if register.kind == "RW":
            for data in (0xFFFFFFFF, 0):
                await env.apb.write(offset, data)
                got, _ = await env.apb.read(offset)
                want = stored_value(register, data, union)
                check(env, got == want, f"{register.name}: wrote {data:#010x}, read {got:#010x}, header fields give {want:#010x}")
            for name, (mask, _) in fields.items():
                await env.apb.write(offset, mask)
                got, _ = await env.apb.read(offset)
                want = stored_value(register, mask, union)
                check(env, got == want, f"{register.name}.{name or '(all)'}: wrote its mask {mask:#010x}, read {got:#010x}")
                checked += 1
            await env.write(offset, values.get(f"VHC_{register.name}_RESET", register.reset or 0))
        else:
            got, _ = await env.apb.read(offset)
            check(env, not got & ~union, f"{register.name}: reads {got:#010x}, outside the header fields {union:#010x}")
            checked += len(fields)

    # BUILD through the header fields
    build, _ = await env.apb.read(BY_NAME["BUILD"].offset)
    sets = (build & values["VHC_BUILD_NUM_SETS_MASK"]) >> values["VHC_BUILD_NUM_SETS_SHIFT"]
    conv = (build & values["VHC_BUILD_NUM_CONV_MASK"]) >> values["VHC_BUILD_NUM_CONV_SHIFT"]
    check(env, (sets, conv) == (env.num_sets, env.num_conv), f"BUILD through the header: {sets} sets, {conv} converters")
    env.log.info(f"regs: {checked} header fields of {len(registers)} registers checked against the block")
    await env.finish()


# Access types


@cocotb.test()
async def read_write_fields(dut):
    """RW registers keep exactly their fields; TRK_CFG stores an even interval as the next odd one."""
    env = await started(dut)
    rng = random.Random(env.seed + "/rw")
    expected = {register.name: register.reset for register in REGISTERS if register.kind == "RW"}
    patterns = [0xFFFFFFFF, 0x00000000, 0xA5A5A5A5, 0x5A5A5A5A] + [rng.getrandbits(32) for _ in range(4)]
    for register in REGISTERS:
        if register.kind != "RW":
            continue
        for data in patterns:
            error = await env.apb.write(register.offset, data)
            check(env, not error, f"{register.name}: pslverr on a full write")
            expected[register.name] = rw_value(register, data)
            got, _ = await env.apb.read(register.offset)
            check(env, got == expected[register.name], f"{register.name}: wrote {data:#010x}, read {got:#010x}, expected {expected[register.name]:#010x}")

    # Interval rule of TRK_CFG
    trk = BY_NAME["TRK_CFG"]
    for interval, stored in ((0, 1), (1, 1), (2, 3), (3, 3), (100, 101), (254, 255), (255, 255)):
        await env.apb.write(trk.offset, interval << 8 | 0x5)
        got, _ = await env.apb.read(trk.offset)
        check(env, got == (stored << 8 | 0x5), f"TRK_CFG interval {interval}: read {got:#06x}, expected {stored << 8 | 0x5:#06x}")
        expected["TRK_CFG"] = stored << 8 | 0x5

    # Writes to one register leave the others alone
    for name, want in expected.items():
        got, _ = await env.apb.read(BY_NAME[name].offset)
        check(env, got == want, f"{name}: {got:#010x} after writes to other registers, expected {want:#010x}")

    # Low address bits are ignored
    ctrl = BY_NAME["CTRL"]
    for low in (1, 2, 3):
        await env.apb.write(ctrl.offset | low, low)
        got, _ = await env.apb.read(ctrl.offset)
        check(env, got == low, f"CTRL written at {ctrl.offset | low:#05x}: read {got:#x}")
    for low in (1, 2, 3):
        got, error = await env.apb.read(low)
        check(env, got == 0x56484301 and not error, f"ID read at {low:#05x}: {got:#010x}/{error}")
    env.log.info(f"regs: {len(expected)} RW registers checked with {len(patterns)} patterns")
    finish_checks(env)


@cocotb.test()
async def read_only_registers(dut):
    """Writes to RO registers are answered without pslverr and change nothing."""
    env = await started(dut)
    rng = random.Random(env.seed + "/ro")
    before = await read_all(env)
    for register in REGISTERS:
        if register.kind != "RO":
            continue
        for data in (0xFFFFFFFF, rng.getrandbits(32)):
            error = await env.apb.write(register.offset, data)
            check(env, not error, f"{register.name}: pslverr on a write to a read-only register")
    after = await read_all(env)
    for name, value in before.items():
        check(env, after[name] == value, f"{name}: {value:#010x} became {after[name]:#010x} after writes to RO registers")
    finish_checks(env)


@cocotb.test()
async def undefined_addresses(dut):
    """Every word address outside the map: pslverr, read data 0, and a write changes nothing."""
    env = await started(dut)
    rng = random.Random(env.seed + "/undefined")
    before = await read_all(env)
    undefined = [address for address in range(0, 0x1000, 4) if address not in DEFINED]
    for address in undefined:
        data, error = await env.apb.read(address | rng.randrange(4))
        check(env, error and data == 0, f"read of undefined {address:#05x}: {data:#010x}, pslverr {error}")
        error = await env.apb.write(address | rng.randrange(4), rng.getrandbits(32))
        check(env, error, f"write to undefined {address:#05x}: no pslverr")
        error = await env.apb.write(address, 0xFFFFFFFF, strb=rng.randrange(15))
        check(env, error, f"partial write to undefined {address:#05x}: no pslverr")
    after = await read_all(env)
    for name, value in before.items():
        check(env, after[name] == value, f"{name}: {value:#010x} became {after[name]:#010x} after undefined writes")
    env.log.info(f"regs: {len(undefined)} undefined word addresses checked")
    finish_checks(env)


@cocotb.test()
async def partial_strobe(dut):
    """A write with pstrb other than 4'hF gets pslverr and is not performed, whatever the register type."""
    env = await started(dut)
    rng = random.Random(env.seed + "/pstrb")

    # Give the W1C and WC registers something to lose: an ORPHAN event
    env.send(vm.loose_beats([0x123]))
    await env.wait_idle()
    before = await read_all(env)
    check(env, before["IRQ_STATUS"] >> EVENT["ORPHAN"] & 1, "IRQ_STATUS.ORPHAN not set by an orphan beat")
    check(env, before[f"COUNT_{EVENT['ORPHAN']}"] == 1, "COUNT ORPHAN not 1 after one orphan beat")

    strobes = [0x0, 0x1, 0x2, 0x4, 0x8, 0x7, 0xB, 0xD, 0xE, 0x3, 0xC]
    for register in ALL_REGISTERS:
        for strobe in rng.sample(strobes, 3):
            error = await env.apb.write(register.offset, 0xFFFFFFFF, strb=strobe)
            check(env, error, f"{register.name}: no pslverr on a write with pstrb {strobe:#x}")
    after = await read_all(env)
    for name, value in before.items():
        check(env, after[name] == value, f"{name}: {value:#010x} became {after[name]:#010x} after partial writes")
    await env.finish()


# Command registers


@cocotb.test()
async def table_commands(dut):
    """SWAP, COMPLETE and the table status registers while idle, and refusals while the tracker owns the slices."""
    env = await started(dut)
    tables = 0x13 if env.num_sets == 1 else 0x1F
    valid_all = 0x13 if env.num_sets == 1 else 0x3F
    regs = {name: BY_NAME[name].offset for name in ("SWAP", "COMPLETE", "TABLE_ACTIVE", "TABLE_VALID", "TABLE_OWNER", "STATUS", "CTRL")}

    # Writing 0 requests nothing
    await env.write(regs["SWAP"], 0)
    await env.write(regs["COMPLETE"], 0)
    for name in ("SWAP", "COMPLETE", "TABLE_ACTIVE", "TABLE_VALID"):
        got = await env.read(regs[name])
        check(env, got == 0, f"{name} reads {got:#x} after writes of 0")

    # In SE the bits of set 1 are ignored by SWAP and COMPLETE and read 0
    if env.num_sets == 1:
        await env.write(regs["COMPLETE"], 0xC)
        await env.write(regs["SWAP"], 0xC)
        env.model.settle()
        for name in ("SWAP", "COMPLETE", "TABLE_ACTIVE", "TABLE_VALID"):
            got = await env.read(regs[name])
            check(env, got == 0, f"{name} reads {got:#x} after writes of the set 1 bits in SE")

    # A slice half can be marked complete only once written, so write one entry of each set
    for set_index in range(env.num_sets):
        await env.axi_write(vm.table_address(vm.REGION_SLICE, set_index, 1, 0), [1 << 55])

    # Mark every shadow complete, then swap while idle: taken at once
    await env.write(regs["COMPLETE"], tables)
    got = await env.read(regs["COMPLETE"])
    check(env, got == tables, f"COMPLETE reads {got:#x}, expected {tables:#x}")
    await env.write(regs["SWAP"], tables)
    env.model.settle()
    got = await env.read(regs["SWAP"])
    check(env, got == 0, f"SWAP reads {got:#x} right after an idle swap, expected none pending")
    got = await env.read(regs["TABLE_ACTIVE"])
    check(env, got == tables, f"TABLE_ACTIVE reads {got:#x} after the swap, expected {tables:#x}")
    got = await env.read(regs["TABLE_VALID"])
    check(env, got == valid_all, f"TABLE_VALID reads {got:#x} after the swap, expected {valid_all:#x}")
    got = await env.read(regs["COMPLETE"])
    check(env, got == 0, f"COMPLETE reads {got:#x} after the swap (new shadows never completed)")

    # Swap back one table at a time: the old banks were never marked complete again
    for bit in range(5):
        if not tables >> bit & 1:
            continue
        await env.write(regs["SWAP"], 1 << bit)
        env.model.settle()
        active = await env.read(regs["TABLE_ACTIVE"])
        valid = await env.read(regs["TABLE_VALID"])
        check(env, not active >> bit & 1, f"table {bit}: still on bank 1 after a second idle swap")
        valid_bits = (0x30 if env.num_sets == 2 else 0x10) if bit == 4 else 1 << bit
        check(env, not valid & valid_bits, f"table {bit}: TABLE_VALID {valid:#x} on a bank never marked complete")

    # Tracker ownership of the slice shadow, which an AXI write has just made incomplete
    shadow = 1 - env.model.active[vm.TBL_SLICE]
    await env.axi_write(vm.table_address(vm.REGION_SLICE, 0, shadow, 0), [1 << 55])
    got = await env.read(regs["COMPLETE"])
    check(env, not got >> TABLE_BITS["SLICE"] & 1, "slice shadow still complete after an AXI write")
    await env.write(regs["CTRL"], vm.CTRL_TRACK_ENABLE | vm.CTRL_INTERP_ENABLE)
    owner = await env.read(regs["TABLE_OWNER"])
    check(env, owner == 1 << TABLE_BITS["SLICE"], f"TABLE_OWNER {owner:#x} with tracking enabled")
    active = await env.read(regs["TABLE_ACTIVE"])
    await env.write(regs["SWAP"], 1 << TABLE_BITS["SLICE"])
    await env.write(regs["COMPLETE"], 1 << TABLE_BITS["SLICE"])
    got = await env.read(regs["TABLE_ACTIVE"])
    check(env, got == active, "slice swap taken while the tracker owns the shadow")
    got = await env.read(regs["COMPLETE"])
    check(env, not got >> TABLE_BITS["SLICE"] & 1, "slice shadow marked complete while the tracker owns it")
    count, _ = await env.apb.read(COUNT_BASE + 4 * EVENT["CMD_REFUSED"])
    check(env, count == 2, f"CMD_REFUSED counts {count}, expected 2 (one refused SWAP, one refused COMPLETE)")
    await env.write(regs["CTRL"], vm.CTRL_INTERP_ENABLE)
    owner = await env.read(regs["TABLE_OWNER"])
    check(env, owner == 0, f"TABLE_OWNER {owner:#x} after tracking was disabled")
    await env.finish()


@cocotb.test()
async def capture_commands(dut):
    """CAP_CMD reads 0, arm refusals give their reason, an armed capture owns and locks, abort ends it."""
    env = await started(dut)
    cap = {name: BY_NAME[name].offset for name in ("CAP_CFG", "CAP_FRAMES", "CAP_CMD", "CAP_STATUS", "TABLE_OWNER", "STATUS", "SWAP")}
    async def arm(expect_state, expect_result, label):
        await env.write(cap["CAP_CMD"], 1)
        got = await env.read(cap["CAP_CMD"])
        check(env, got == 0, f"{label}: CAP_CMD reads {got:#x}")
        status = await env.read(cap["CAP_STATUS"])
        state, result = status & 7, status >> 4 & 0xF
        check(
            env,
            (state, result) == (expect_state, expect_result),
            f"{label}: CAP_STATUS state {state} result {result}, expected {expect_state} {expect_result}",
        )

    # Refusals: no prior, bad frame counts, a set the build does not have
    await arm(0, 2, "mean dark without a valid dark table")
    await env.write(cap["CAP_CFG"], 2)
    await arm(0, 2, "flat without a valid dark table")
    await env.write(cap["CAP_CFG"], 1)
    for frames in (0, 63, 1025, 2047):
        await env.write(cap["CAP_FRAMES"], frames)
        await arm(0, 4, f"N = {frames}")
    if env.num_sets == 1:
        await env.write(cap["CAP_CFG"], 1 | 1 << 4)
        await env.write(cap["CAP_FRAMES"], 64)
        await arm(0, 4, "set 1 in SE")

    # Arm a minimum-mode dark capture of set 0
    await env.write(cap["CAP_CFG"], 1)
    await env.write(cap["CAP_FRAMES"], 64)
    await arm(1, 0, "minimum dark capture")
    owner = await env.read(cap["TABLE_OWNER"])
    check(env, owner == 0x101, f"TABLE_OWNER {owner:#x} with a dark capture of set 0 armed, expected 0x101")
    status = await env.read(cap["STATUS"])
    check(env, status & 2, f"STATUS {status:#x}: CAPTURE_ACTIVE clear with a capture armed")
    await arm(1, 3, "second arm while armed")

    # A dark swap of the locked set is refused
    await env.write(cap["SWAP"], 1 << TABLE_BITS["DARK_SET0"])
    got = await env.read(cap["SWAP"])
    check(env, got == 0, f"SWAP reads {got:#x} after a refused dark swap")

    # Abort
    await env.write(cap["CAP_CMD"], 2)
    status = await env.read(cap["CAP_STATUS"])
    check(env, status & 7 == 0 and status >> 4 & 0xF == 6, f"CAP_STATUS {status:#x} after abort, expected idle and ABORTED")
    owner = await env.read(cap["TABLE_OWNER"])
    check(env, owner == 0, f"TABLE_OWNER {owner:#x} after abort")
    count, _ = await env.apb.read(COUNT_BASE + 4 * EVENT["ARM_REFUSED"])
    expected = 6 + (1 if env.num_sets == 1 else 0) + 1
    check(env, count == expected, f"ARM_REFUSED counts {count}, expected {expected}")
    await env.finish()


# Events, counters and interrupts


@cocotb.test()
async def irq_and_counters(dut):
    """Events set their status bit and count; W1C clears; irq follows the enables; any write clears a counter."""
    env = await started(dut)
    irq_status = BY_NAME["IRQ_STATUS"].offset
    irq_enable = BY_NAME["IRQ_ENABLE"].offset
    orphan = EVENT["ORPHAN"]
    axi_error = EVENT["AXI_ERROR"]

    async def status():
        return await env.read(irq_status)

    # Orphans: status bit 6 and an exact count, irq low while disabled
    env.send(vm.loose_beats([1, 2, 3, 4, 5]))
    env.send(vm.loose_beats([6], last=True))
    await env.wait_idle()
    got = await status()
    check(env, got == 1 << orphan, f"IRQ_STATUS {got:#010x} after orphan beats, expected only bit {orphan}")
    count, _ = await env.apb.read(COUNT_BASE + 4 * orphan)
    check(env, count == 6, f"ORPHAN counts {count}, expected 6")
    again, _ = await env.apb.read(COUNT_BASE + 4 * orphan)
    check(env, again == count, f"ORPHAN count changed from {count} to {again} on a second read")
    check(env, await irq_level(env) == 0, "irq high with every enable clear")

    # irq follows the enable of a set status bit
    await env.write(irq_enable, 1 << axi_error)
    check(env, await irq_level(env) == 0, "irq high with only a clear status bit enabled")
    await env.write(irq_enable, 1 << orphan)
    check(env, await irq_level(env) == 1, "irq low with a set status bit enabled")
    await env.write(irq_enable, 0)
    check(env, await irq_level(env) == 0, "irq high after the enable was cleared")
    await env.write(irq_enable, 0xFFFFFFFF)
    check(env, await irq_level(env) == 1, "irq low with every enable set")

    # W1C: other bits leave it, its own bit clears it
    await env.write(irq_status, ~(1 << orphan) & 0xFFFFFFFF)
    got = await status()
    check(env, got == 1 << orphan, f"IRQ_STATUS {got:#010x} after clearing the other bits")
    await env.write(irq_status, 1 << orphan)
    got = await status()
    check(env, got == 0, f"IRQ_STATUS {got:#010x} after writing 1 to bit {orphan}")
    check(env, await irq_level(env) == 0, "irq high after the status was cleared")

    # A DECERR beat: AXI_ERROR, counted per beat
    await env.axi_read(0x700000, 3)
    got = await status()
    check(env, got == 1 << axi_error, f"IRQ_STATUS {got:#010x} after DECERR reads, expected only bit {axi_error}")
    check(env, await irq_level(env) == 1, "irq low after an enabled AXI_ERROR")
    count, _ = await env.apb.read(COUNT_BASE + 4 * axi_error)
    check(env, count == 3, f"AXI_ERROR counts {count}, expected 3")

    # Any write clears a counter, a partial one does not
    await env.write(COUNT_BASE + 4 * axi_error, 0x1234, strb=0x3)
    count, _ = await env.apb.read(COUNT_BASE + 4 * axi_error)
    check(env, count == 3, f"AXI_ERROR counts {count} after a partial write, expected 3")
    for data in (0, 0xFFFFFFFF):
        env.send(vm.loose_beats([7]))
        await env.wait_idle()
        await env.write(COUNT_BASE + 4 * orphan, data)
        count, _ = await env.apb.read(COUNT_BASE + 4 * orphan)
        check(env, count == 0, f"ORPHAN counts {count} after a write of {data:#x}")
    await env.write(COUNT_BASE + 4 * axi_error, 0)
    await env.write(irq_status, 0xFFFFFFFF)

    # A clean view and a corrupted one: VIEW_IN, VIEW_OUT and CRC_ERR, all checked against the model
    await env.enable()
    env.send(env.next_view())
    env.send(env.next_view(crc=0xDEADBEEF))
    await env.wait_idle()
    got = await status()
    want = 1 << EVENT["VIEW_IN"] | 1 << EVENT["VIEW_OUT"] | 1 << EVENT["CRC_ERR"]
    check(env, got & want == want, f"IRQ_STATUS {got:#010x} after two views, expected at least {want:#010x}")
    env.log.info("regs: counter saturation at 2^32 - 1 is not reached in simulation and is not tested")
    await env.finish()


# pytest entry points


def _run(config, case, seed):
    run_test(config, MODULE, case, seed=seed)


def test_reset_values_se():
    _run(SE_SMALL, "reset_values", "regs_reset_se")


def test_reset_values_de():
    _run(DE_SMALL, "reset_values", "regs_reset_de")


def test_header_against_rtl_se():
    _run(SE_SMALL, "header_against_rtl", "regs_header_se")


def test_header_against_rtl_de():
    _run(DE_SMALL, "header_against_rtl", "regs_header_de")


def test_header_fields_rtl_se():
    _run(SE_SMALL, "header_fields_rtl", "regs_header_fields_se")


def test_header_fields_rtl_de():
    _run(DE_SMALL, "header_fields_rtl", "regs_header_fields_de")


def test_read_write_fields():
    _run(SE_SMALL, "read_write_fields", "regs_rw_se")


def test_read_only_registers():
    _run(SE_SMALL, "read_only_registers", "regs_ro_se")


def test_undefined_addresses():
    _run(SE_SMALL, "undefined_addresses", "regs_undefined_se")


def test_partial_strobe():
    _run(SE_SMALL, "partial_strobe", "regs_pstrb_se")


def test_table_commands_se():
    _run(SE_SMALL, "table_commands", "regs_tables_se")


def test_table_commands_de():
    _run(DE_SMALL, "table_commands", "regs_tables_de")


def test_capture_commands_se():
    _run(SE_SMALL, "capture_commands", "regs_capture_se")


def test_capture_commands_de():
    _run(DE_SMALL, "capture_commands", "regs_capture_de")


def test_irq_and_counters():
    _run(SE_SMALL, "irq_and_counters", "regs_irq_se")
