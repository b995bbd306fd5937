"""Compressor register map, events and counters."""

from __future__ import annotations

import random
from dataclasses import dataclass
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge

from tb import pc_env as pe
from tb.pc_env import PcEnv
from tb.runner import SimConfig, run_test
from tests.cases import pc_data

MODULE = Path(__file__).stem
PC = SimConfig(build="pc")

# Narrow counters make saturation reachable, and the smallest row buffer moves the ROW_LEN limit
PC_NARROW = SimConfig(build="pc", name="pc_count8_row128", parameters={"COUNT_W": 8, "MAX_ROW_LEN": 128})
IRQ_SETTLE_CYCLES = 8
MEETING_OFFSETS = (-2, -1, 0, 1, 2)
SATURATION_EVENTS = 300
EVENT_LEAD_CYCLES = 4
EVENT_WAIT_CYCLES = 400
LONG_WAIT_CYCLES = 70_000
WORD_HOLD_CYCLES = 200


@dataclass(frozen=True)
class Register:
    name: str
    offset: int
    kind: str
    mask: int
    reset: int | None


REGISTERS = (
    Register("ID", pe.REG_ID, "RO", 0xFFFFFFFF, pe.ID_VALUE),
    Register("BUILD", pe.REG_BUILD, "RO", 0x003F0FFF, None),
    Register("CTRL", pe.REG_CTRL, "RW", 0x3, 0),
    Register("ROW_LEN", pe.REG_ROW_LEN, "RW", 0xFFF, pe.ROW_LEN_RESET),
    Register("STATUS", pe.REG_STATUS, "RO", 0xF, pe.STATUS_OUTPUT_EMPTY | pe.STATUS_IDLE),
    Register("IRQ_STATUS", pe.REG_IRQ_STATUS, "W1C", 0xFFF, 0),
    Register("IRQ_ENABLE", pe.REG_IRQ_ENABLE, "RW", 0xFFF, 0),
)
COUNTERS = tuple(
    Register(f"COUNT_{index}", pe.REG_COUNT_BASE + 4 * index, "WC", 0xFFFFFFFF, 0) for index in range(pe.NUM_EVENTS)
)
ALL_REGISTERS = REGISTERS + COUNTERS
BY_NAME = {register.name: register for register in ALL_REGISTERS}
DEFINED = {register.offset for register in ALL_REGISTERS}


def build_value(env: PcEnv) -> int:
    return env.max_row_len | env.params["COUNT_W"] << 16


def reset_value(env: PcEnv, register: Register) -> int:
    return build_value(env) if register.name == "BUILD" else register.reset


# Helpers


async def started(dut, **options) -> PcEnv:
    env = PcEnv(dut, **options)
    await env.start()
    env.log.info(f"regs: COUNT_W {env.params['COUNT_W']}, MAX_ROW_LEN {env.max_row_len}, seed {env.seed}")
    return env


def check(env: PcEnv, condition, message: str) -> None:
    if not condition:
        env.scoreboard.error(message)


def finish_checks(env: PcEnv) -> None:
    errors = env.scoreboard.errors
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


async def read_all(env: PcEnv) -> dict:
    values = {}
    for register in ALL_REGISTERS:
        data, error = await env.apb.read(register.offset)
        check(env, not error, f"{register.name}: pslverr on a read")
        values[register.name] = data
    return values


async def mid_cycle(env: PcEnv, cycle: int) -> None:
    """Wait for the falling edge inside the given cycle."""
    while True:
        await FallingEdge(env.dut.clk)
        if env.cycle >= cycle:
            return


async def irq_after(env: PcEnv, cycles: int = IRQ_SETTLE_CYCLES) -> int:
    await ClockCycles(env.dut.clk, cycles)
    await FallingEdge(env.dut.clk)
    return int(env.dut.irq.value)


def record_accepts(env: PcEnv) -> None:
    """Keep the handshake cycle and kind of every accepted beat in env.accept_cycles and env.accept_kinds."""
    env.accept_cycles = []
    env.accept_kinds = []
    if getattr(env, "recording_accepts", False):
        return
    env.recording_accepts = True
    accept = env.source.on_accept

    def on_accept(data, user, last, cycle):
        env.accept_cycles.append(cycle)
        env.accept_kinds.append("header" if user else "trailer" if last else "sample")
        accept(data, user, last, cycle)

    env.source.on_accept = on_accept


def orphans(count: int):
    """Sample beats outside any view."""
    data = np.arange(count, dtype=np.int64) + 0x100
    return data, np.zeros(count, dtype=bool), np.zeros(count, dtype=bool)


# Reset values and access types


@cocotb.test()
async def reset_values(dut):
    """Every register after reset, BUILD from the parameters, irq low."""
    env = await started(dut)
    values = await read_all(env)
    for register in ALL_REGISTERS:
        want = reset_value(env, register)
        check(env, values[register.name] == want, f"{register.name} resets to {values[register.name]:#010x}, expected {want:#010x}")
    build = values["BUILD"]
    env.log.info(f"regs: BUILD {build:#010x}: MAX_ROW_LEN {build & 0xFFF}, COUNT_W {build >> 16 & 0x3F}")
    check(env, int(dut.irq.value) == 0, "irq high after reset")
    env.log.info(f"regs: {len(ALL_REGISTERS)} registers read after reset")
    finish_checks(env)


@cocotb.test()
async def read_write_fields(dut):
    """RW registers keep exactly their fields, ROW_LEN takes every legal value, low address bits are ignored."""
    env = await started(dut)
    rng = random.Random(env.seed + "/rw")
    patterns = [0xFFFFFFFF, 0, 0xA5A5A5A5, 0x5A5A5A5A] + [rng.getrandbits(32) for _ in range(6)]
    expected = {}
    for name in ("CTRL", "IRQ_ENABLE"):
        register = BY_NAME[name]
        for data in patterns:
            await env.write(register.offset, data)
            got = await env.read(register.offset)
            expected[name] = data & register.mask
            check(env, got == expected[name], f"{name}: wrote {data:#010x}, read {got:#010x}, expected {expected[name]:#010x}")

    # ROW_LEN: both ends and random values of the legal range
    legal = [2, 3, env.max_row_len - 1, env.max_row_len] + [rng.randrange(2, env.max_row_len + 1) for _ in range(6)]
    for value in legal:
        await env.write(pe.REG_ROW_LEN, value)
        got = await env.read(pe.REG_ROW_LEN)
        check(env, got == value, f"ROW_LEN: wrote {value}, read {got}")
    expected["ROW_LEN"] = legal[-1]

    # Writes to one register leave the others alone
    for name, want in expected.items():
        got = await env.read(BY_NAME[name].offset)
        check(env, got == want, f"{name}: {got:#010x} after writes to other registers, expected {want:#010x}")

    # Low address bits are ignored
    for low in (1, 2, 3):
        await env.write(pe.REG_IRQ_ENABLE | low, 0x100 | low)
        got = await env.read(pe.REG_IRQ_ENABLE)
        check(env, got == 0x100 | low, f"IRQ_ENABLE written at {pe.REG_IRQ_ENABLE | low:#05x}: read {got:#x}")
        got = await env.read(pe.REG_ID | low)
        check(env, got == pe.ID_VALUE, f"ID read at {low:#05x}: {got:#010x}")
    await env.write(pe.REG_CTRL, 0)
    env.log.info(f"regs: CTRL and IRQ_ENABLE with {len(patterns)} patterns, ROW_LEN with {len(legal)} legal values")
    finish_checks(env)


@cocotb.test()
async def row_len_limits(dut):
    """ROW_LEN outside 2 to MAX_ROW_LEN is refused with pslverr and the old value kept, also for the next view."""
    env = await started(dut)
    await env.configure(enable=True)
    kept = 37
    await env.write(pe.REG_ROW_LEN, kept)
    refused = [0, 1, env.max_row_len + 1, 0x1000, 0xFFFFFFFF, 0x1000 | kept, 0x80000000 | kept, 0xFFF]
    for value in refused:
        error = await env.write(pe.REG_ROW_LEN, value)
        check(env, error, f"ROW_LEN {value:#x} not refused")
        got = await env.read(pe.REG_ROW_LEN)
        check(env, got == kept, f"ROW_LEN reads {got} after a refused write of {value:#x}, expected {kept}")

    # A partial write is refused even with a legal value
    error = await env.write(pe.REG_ROW_LEN, 64, strb=0x1)
    check(env, error, "ROW_LEN: partial write of 64 not refused")
    check(env, await env.read(pe.REG_ROW_LEN) == kept, "ROW_LEN changed by a partial write")

    # The next view is coded with the kept value
    samples = pc_data.phantom(f"{env.seed}/row_len", 3 * kept + 5, kept)
    env.send_view(env.next_header(), samples, 0x600D)
    await env.wait_idle()
    row_lens = [packet.row_len for packet in env.scoreboard.decoded]
    check(env, row_lens == [kept], f"packet ROW_LEN fields {row_lens}, expected [{kept}]")

    # Both ends are accepted
    for value in (2, env.max_row_len):
        error = await env.write(pe.REG_ROW_LEN, value)
        check(env, not error, f"ROW_LEN {value} refused")
        env.send_view(env.next_header(), pc_data.phantom(f"{env.seed}/row_len{value}", 2 * value + 3, value), 0x600D)
    env.log.info(f"regs: {len(refused)} refused ROW_LEN values, ends 2 and {env.max_row_len} accepted")
    await env.finish()


@cocotb.test()
async def read_only_registers(dut):
    """Writes to ID, BUILD and STATUS get no error and change nothing."""
    env = await started(dut)
    rng = random.Random(env.seed + "/ro")
    before = await read_all(env)
    for register in REGISTERS:
        if register.kind != "RO":
            continue
        for data in (0xFFFFFFFF, 0, rng.getrandbits(32)):
            error = await env.write(register.offset, data)
            check(env, not error, f"{register.name}: pslverr on a write")
    after = await read_all(env)
    for name, value in before.items():
        check(env, after[name] == value, f"{name}: {value:#010x} became {after[name]:#010x} after writes to RO registers")
    finish_checks(env)


@cocotb.test()
async def undefined_addresses(dut):
    """Every word address outside the map: pslverr, read data 0, and a write changes nothing."""
    env = await started(dut)
    rng = random.Random(env.seed + "/undefined")
    await env.write(pe.REG_IRQ_ENABLE, 0x5A5)
    await env.write(pe.REG_ROW_LEN, 99)
    before = await read_all(env)
    undefined = [address for address in range(0, 0x1000, 4) if address not in DEFINED]
    for address in undefined:
        data, error = await env.apb.read(address | rng.randrange(4))
        check(env, error and data == 0, f"read of undefined {address:#05x}: {data:#010x}, pslverr {error}")
        await env.write(address | rng.randrange(4), rng.getrandbits(32))
    after = await read_all(env)
    for name, value in before.items():
        check(env, after[name] == value, f"{name}: {value:#010x} became {after[name]:#010x} after undefined writes")
    env.log.info(f"regs: {len(undefined)} undefined word addresses read and written")
    finish_checks(env)


@cocotb.test()
async def partial_strobe(dut):
    """A write with pstrb other than 4'hF gets pslverr and is not performed, for every register."""
    env = await started(dut)
    rng = random.Random(env.seed + "/pstrb")

    # Give the W1C and WC registers something to lose
    data, user, last = orphans(3)
    env.send(data, user, last)
    await env.wait_idle()
    await env.write(pe.REG_IRQ_ENABLE, 0x0F0)
    before = await read_all(env)
    check(env, before["IRQ_STATUS"] == 1 << pe.EV["ORPHAN"], f"IRQ_STATUS {before['IRQ_STATUS']:#x} after orphans")
    strobes = [0x0, 0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x7, 0xB, 0xD, 0xE]
    for register in ALL_REGISTERS:
        for strobe in rng.sample(strobes, 4):
            await env.write(register.offset, 0xFFFFFFFF, strb=strobe)
            await env.write(register.offset, 0, strb=strobe)
    after = await read_all(env)
    for name, value in before.items():
        check(env, after[name] == value, f"{name}: {value:#010x} became {after[name]:#010x} after partial writes")
    await env.finish()


# Status


@cocotb.test()
async def status_bits(dut):
    """VIEW_OPEN, DROPPING, OUTPUT_EMPTY and IDLE through a compressed view, a held output and a dropped view."""
    env = await started(dut)
    idle = pe.STATUS_OUTPUT_EMPTY | pe.STATUS_IDLE
    await env.configure(enable=True)

    async def status_is(want, when):
        got = await env.read(pe.REG_STATUS)
        check(env, got == want, f"STATUS {got:#x} {when}, expected {want:#x}")

    # A compressed view left open
    samples = pc_data.phantom(f"{env.seed}/status", 32)
    data, user, last = pe.view_beats(env.next_header(), samples, None)
    env.send(data, user, last)
    await ClockCycles(dut.clk, 200)
    await status_is(pe.STATUS_VIEW_OPEN | idle, "with a compressed view open")

    # Close it with the output held: words wait in the output buffer
    env.sink.hold(env.cycle + 400)
    env.send([0x7777], [0], [1])
    await ClockCycles(dut.clk, 100)
    await status_is(0, "with a closed view's words waiting for the output")
    await env.wait_idle()
    await status_is(idle, "after the packet left")

    # A dropped view
    await env.configure(enable=False)
    data, user, last = pe.view_beats(env.next_header(), samples[:5], None)
    env.send(data, user, last)
    await env.wait_idle()
    await status_is(pe.STATUS_VIEW_OPEN | pe.STATUS_DROPPING | idle, "with a dropped view open")
    env.send([0x8888], [0], [1])
    await env.wait_idle()
    await status_is(idle, "after the dropped view closed")
    await env.finish()


@cocotb.test()
async def status_idle_waits_for_block(dut):
    """IDLE stays low while an open view's last block waits for its trailer, with the output buffer empty."""
    env = await started(dut)
    await env.configure(enable=True)

    # The first 16 samples leave as a full block, the last 5 wait for the view to close
    samples = pc_data.phantom(f"{env.seed}/waiting", pc_data.BLOCK_LEN + 5)
    data, user, last = pe.view_beats(env.next_header(), samples, None)
    env.send(data, user, last)
    await ClockCycles(dut.clk, 200)
    got = await env.read(pe.REG_STATUS)
    want = pe.STATUS_VIEW_OPEN | pe.STATUS_OUTPUT_EMPTY
    check(env, got == want, f"STATUS {got:#x} with a short block waiting, expected {want:#x}")

    # The trailer lets the block go
    env.send([0x9999], [0], [1])
    await env.wait_idle()
    got = await env.read(pe.REG_STATUS)
    want = pe.STATUS_OUTPUT_EMPTY | pe.STATUS_IDLE
    check(env, got == want, f"STATUS {got:#x} after the trailer, expected {want:#x}")
    await env.finish()


# Interrupts


@cocotb.test()
async def irq_status_and_enable(dut):
    """Events set their status bits, W1C clears only the ones written, irq follows the enabled bits."""
    env = await started(dut)
    orphan = pe.EV["ORPHAN"]
    view_in = pe.EV["VIEW_IN"]
    dropped = pe.EV["VIEW_DROPPED"]

    # An orphan beat with every enable clear
    data, user, last = orphans(1)
    env.send(data, user, last)
    await env.wait_idle()
    got = await env.read(pe.REG_IRQ_STATUS)
    check(env, got == 1 << orphan, f"IRQ_STATUS {got:#05x} after an orphan beat, expected {1 << orphan:#05x}")
    check(env, await irq_after(env) == 0, "irq high with every enable clear")

    # irq follows the enable of the set bit only
    for enable, want in ((1 << view_in, 0), (1 << orphan, 1), (0xFFF & ~(1 << orphan), 0), (0xFFF, 1), (0, 0)):
        await env.write(pe.REG_IRQ_ENABLE, enable)
        check(env, await irq_after(env) == want, f"irq {1 - want} with IRQ_ENABLE {enable:#05x} and IRQ_STATUS {got:#05x}")

    # Clear the bits of a dropped view and keep ORPHAN
    data, user, last = pe.view_beats(env.next_header(), [1, 2, 3], 0)
    env.send(data, user, last)
    await env.wait_idle()
    got = await env.read(pe.REG_IRQ_STATUS)
    want = 1 << orphan | 1 << view_in | 1 << dropped
    check(env, got == want, f"IRQ_STATUS {got:#05x} after a dropped view, expected {want:#05x}")
    await env.write(pe.REG_IRQ_ENABLE, 1 << orphan)
    await env.write(pe.REG_IRQ_STATUS, 1 << view_in | 1 << dropped | 0xFFFFF000)
    got = await env.read(pe.REG_IRQ_STATUS)
    check(env, got == 1 << orphan, f"IRQ_STATUS {got:#05x} after clearing VIEW_IN and VIEW_DROPPED")
    check(env, await irq_after(env) == 1, "irq low with ORPHAN set and enabled")
    await env.write(pe.REG_IRQ_STATUS, 0)
    check(env, await env.read(pe.REG_IRQ_STATUS) == 1 << orphan, "a write of 0 to IRQ_STATUS changed it")
    await env.write(pe.REG_IRQ_STATUS, 1 << orphan)
    check(env, await env.read(pe.REG_IRQ_STATUS) == 0, "IRQ_STATUS not clear after writing 1 to ORPHAN")
    check(env, await irq_after(env) == 0, "irq high after the status was cleared")

    # Status bits and counters are separate: clearing a bit leaves the count
    count = await env.read(pe.REG_COUNT_BASE + 4 * orphan)
    check(env, count == 1, f"ORPHAN counts {count}, expected 1")
    await env.finish()


async def measure_latencies(env: PcEnv, orphan: int) -> tuple[int, int]:
    """Cycles from an orphan beat's handshake to irq high, and from a W1C write's completion to irq low."""
    dut = env.dut
    await env.write(pe.REG_IRQ_ENABLE, 1 << orphan)
    await env.write(pe.REG_IRQ_STATUS, 0xFFF)
    await ClockCycles(dut.clk, IRQ_SETTLE_CYCLES)

    # Rise after an orphan
    await FallingEdge(dut.clk)
    start = env.cycle
    env.send(*orphans(1))
    rise = None
    for _ in range(64):
        await FallingEdge(dut.clk)
        if int(dut.irq.value):
            rise = env.cycle
            break
    assert rise is not None, "irq never rose after an enabled ORPHAN event"
    accepted = env.accept_cycles[-1]
    assert accepted == start + 1, f"orphan taken in cycle {accepted}, offered in {start + 1}"

    # Fall after the clearing write
    await ClockCycles(dut.clk, IRQ_SETTLE_CYCLES)
    await env.write(pe.REG_IRQ_STATUS, 1 << orphan)
    written = env.write_cycles[-1]
    fall = None
    for _ in range(64):
        await FallingEdge(dut.clk)
        if not int(dut.irq.value):
            fall = env.cycle
            break
    assert fall is not None, "irq never fell after the ORPHAN status bit was cleared"
    return rise - accepted, fall - written


@cocotb.test()
async def clear_meets_event(dut):
    """An event in the cycle of the W1C write sets the bit again, and a counter written in its event's cycle reads 1."""
    env = await started(dut)
    orphan = pe.EV["ORPHAN"]
    counter = pe.REG_COUNT_BASE + 4 * orphan

    record_accepts(env)

    # The irq pin shows when the event reaches the status bit and when a write clears it
    rise, fall = await measure_latencies(env, orphan)
    env.log.info(f"regs: irq rises {rise} cycles after an orphan handshake, falls {fall} cycles after a W1C write completes")

    async def send_at(cycle: int) -> None:
        await mid_cycle(env, cycle)
        env.send(*orphans(1))

    async def write_at(cycle: int, address: int, data: int) -> None:
        await mid_cycle(env, cycle)
        await env.write(address, data)

    # A write started at mid-cycle n completes in cycle n + 3, and a beat queued at mid-cycle
    # m is taken in cycle m + 1, so both can be placed relative to the clearing edge
    async def trial(address: int, data: int, offset: int) -> None:
        env.send(*orphans(2))
        await ClockCycles(dut.clk, IRQ_SETTLE_CYCLES)
        await FallingEdge(dut.clk)
        distance = fall - rise + offset
        write_cycle = env.cycle + 4 + max(0, 1 - distance)
        beat_cycle = write_cycle + distance
        tasks = [
            cocotb.start_soon(write_at(write_cycle - 3, address, data)),
            cocotb.start_soon(send_at(beat_cycle - 1)),
        ]
        for task in tasks:
            await task
        await ClockCycles(dut.clk, IRQ_SETTLE_CYCLES)
        check(env, env.write_cycles[-1] == write_cycle, f"write completed in cycle {env.write_cycles[-1]}, planned {write_cycle}")
        check(
            env,
            env.accept_cycles[-1] == beat_cycle,
            f"orphan taken in cycle {env.accept_cycles[-1]}, planned {beat_cycle}",
        )

    # The status bit: set again by an event at or after the clearing edge
    for offset in MEETING_OFFSETS:
        await trial(pe.REG_IRQ_STATUS, 1 << orphan, offset)
        got = await env.read(pe.REG_IRQ_STATUS) >> orphan & 1
        want = int(offset >= 0)
        check(env, got == want, f"ORPHAN event {offset:+d} cycles from the clearing edge: status bit {got}, expected {want}")
        env.log.info(f"regs: W1C with an event at offset {offset:+d}: bit {got}")

    # The counter: cleared, then counts the event of the same cycle
    for offset in MEETING_OFFSETS:
        await trial(counter, 0, offset)
        got = await env.read(counter)
        want = int(offset >= 0)
        check(env, got == want, f"ORPHAN event {offset:+d} cycles from the counter write: count {got}, expected {want}")
        env.log.info(f"regs: counter write with an event at offset {offset:+d}: count {got}")
    finish_checks(env)


# Counters


def long_view_samples() -> np.ndarray:
    """One sample past the limit, so the view closes as overlong and the last sample is an orphan."""
    return pc_data.constant("long", pe.MAX_VIEW_SAMPLES + 1, value=-5, side=3)


# Each event met by the clearing writes


class OneReadyCycle:
    """Output ready for one cycle, then held."""

    def chunk(self) -> list[int]:
        return [1] + [0] * pe.PATTERN_CHUNK


@dataclass(frozen=True)
class Meeting:
    """Beats that raise an event exactly once, from an idle block with ENABLE as given."""

    event: str
    enable: bool
    beats: tuple = ()
    held_word: bool = False
    wait: int = EVENT_WAIT_CYCLES


def one_view(samples, trailer: int | None = 0xE0E0) -> tuple:
    return pe.view_beats(0x4D45_0000, samples, trailer)


def joined(*parts) -> tuple:
    return tuple(np.concatenate([part[index] for part in parts]) for index in range(3))


MEETINGS = (
    Meeting("VIEW_IN", enable=False, beats=one_view([])),
    Meeting("PACKET_OUT", enable=True, beats=one_view([])),
    Meeting("VIEW_DROPPED", enable=False, beats=one_view([])),
    Meeting("NO_TRAILER", enable=False, beats=joined(one_view([], None), one_view([]))),
    Meeting("LONG", enable=False, beats=one_view(long_view_samples()), wait=LONG_WAIT_CYCLES),
    Meeting("ORPHAN", enable=True, beats=orphans(1)),
    Meeting("SAMPLE_IN", enable=True, beats=one_view(pc_data.pack([-77], 5))),
    Meeting("WORD_OUT", enable=True, held_word=True),
    Meeting("ESCAPE", enable=True, beats=one_view(pc_data.escapes("meeting", pc_data.BLOCK_LEN, positions=(0,)))),
    Meeting("BLOCK_ZERO", enable=True, beats=one_view(pc_data.constant("meeting", pc_data.BLOCK_LEN))),
    Meeting("BLOCK_RAW", enable=True, beats=one_view(pc_data.pack([pc_data.VALUE_MIN], 0))),
    Meeting("BLOCK_RICE", enable=True, beats=one_view(pc_data.pack([5], 0))),
)


async def run_meeting(env: PcEnv, meeting: Meeting, write: tuple | None, offset: int = 0) -> tuple[int, int | None]:
    """Raise the event once from idle, a write (address, data) completing offset cycles after the event's cycle.

    Without a write, the event's cycle is found from the irq pin: irq rises as many cycles after
    the event as it falls after a clearing write. Returns the event's cycle and the first
    handshake, both counted from the start of the beats.
    """
    dut = env.dut
    await env.wait_idle()
    await env.configure(enable=meeting.enable)
    if meeting.held_word:
        env.sink.hold(env.cycle + 1_000_000)
        env.send(*one_view([]))
        await ClockCycles(dut.clk, WORD_HOLD_CYCLES)
    await env.write(pe.REG_IRQ_STATUS, 0xFFF)
    await env.write(pe.REG_COUNT_BASE + 4 * pe.EV[meeting.event], 0)
    await FallingEdge(dut.clk)
    start = env.cycle + EVENT_LEAD_CYCLES
    accepted = len(env.accept_cycles)

    async def begin() -> None:
        await mid_cycle(env, start)
        if meeting.held_word:
            env.set_ready(OneReadyCycle())
            env.sink.hold(start)
        else:
            env.send(*meeting.beats)

    async def write_at(cycle: int) -> None:
        await ClockCycles(dut.clk, max(1, cycle - 8 - env.cycle))
        await mid_cycle(env, cycle - 3)
        await env.write(*write)

    async def irq_rise() -> int | None:
        for _ in range(meeting.wait):
            await FallingEdge(dut.clk)
            if int(dut.irq.value):
                return env.cycle
        return None

    tasks = [cocotb.start_soon(begin())]
    if write is None:
        rise = await irq_rise()
        assert rise is not None, f"irq never rose for {meeting.event}"
        event = rise - env.irq_fall - start
    else:
        event = env.meeting_cycles[meeting.event]
        tasks.append(cocotb.start_soon(write_at(start + event + offset)))
    for task in tasks:
        await task
    await ClockCycles(dut.clk, IRQ_SETTLE_CYCLES)
    if write is not None:
        planned = start + event + offset
        check(env, env.write_cycles[-1] == planned, f"{meeting.event}: write completed in cycle {env.write_cycles[-1]}, planned {planned}")
    handshake = env.accept_cycles[accepted] - start if len(env.accept_cycles) > accepted else None
    return event, handshake


async def settle_meeting(env: PcEnv, meeting: Meeting) -> None:
    """Let the beats of a trial finish, and release a held output."""
    if meeting.held_word:
        env.set_ready(pe.ReadyPattern("always"))
        env.sink.hold(-1)
    await env.wait_idle(timeout=meeting.wait + 50_000)


@cocotb.test()
async def clear_meets_every_event(dut):
    """Each counter and each IRQ_STATUS bit cleared in the cycle of its event and in the cycle after it."""
    env = await started(dut)
    record_accepts(env)

    # The cycles from a clearing write to irq low, which are also those from an event to irq high
    _, env.irq_fall = await measure_latencies(env, pe.EV["ORPHAN"])
    env.meeting_cycles = {}
    for meeting in MEETINGS:
        index = pe.EV[meeting.event]
        counter = pe.REG_COUNT_BASE + 4 * index
        await env.wait_idle()
        await env.write(pe.REG_IRQ_ENABLE, 1 << index)
        event, handshake = await run_meeting(env, meeting, None)
        env.meeting_cycles[meeting.event] = event
        await settle_meeting(env, meeting)
        env.log.info(f"regs: {meeting.event} occurs {event} cycles after its beats start")

        # A clear in the event's cycle keeps it, and a clear one cycle later removes it
        for offset, want in ((0, 1), (1, 0)):
            _, again = await run_meeting(env, meeting, (counter, 0), offset)
            got = await env.read(counter)
            check(env, again == handshake, f"{meeting.event}: first handshake at {again}, {handshake} before")
            check(env, got == want, f"{meeting.event}: counter cleared {offset} cycles after the event reads {got}, expected {want}")
            await settle_meeting(env, meeting)
            _, again = await run_meeting(env, meeting, (pe.REG_IRQ_STATUS, 1 << index), offset)
            got = await env.read(pe.REG_IRQ_STATUS) >> index & 1
            check(env, again == handshake, f"{meeting.event}: first handshake at {again}, {handshake} before")
            check(env, got == want, f"{meeting.event}: status bit cleared {offset} cycles after the event reads {got}, expected {want}")
            await settle_meeting(env, meeting)
        env.log.info(f"regs: {meeting.event} met by a counter write and a W1C write")
    await env.write(pe.REG_IRQ_ENABLE, 0)
    await env.wait_idle()
    finish_checks(env)


@cocotb.test()
async def every_event_counted(dut):
    """A run that raises all twelve events, every counter against the model, and any write clearing a counter."""
    env = await started(dut)
    rng = random.Random(env.seed + "/events")
    await env.configure(enable=True, row_len=16)

    # ZERO, Rice with escapes, and RAW blocks
    env.send_view(env.next_header(), pc_data.constant("zero", 40, value=77), 1)
    env.send_view(env.next_header(), pc_data.escapes(f"{env.seed}/escapes", 45, 16, positions=(0, 7, 15)), 2)
    await env.configure(force_raw=True)
    env.send_view(env.next_header(), pc_data.phantom(f"{env.seed}/raw", 33, 16), 3)
    await env.wait_idle()
    await env.configure(force_raw=False)

    # Orphans, a view closed by a header, a dropped view
    env.send([0x11, 0x22], [0, 0], [0, 1])
    env.send_view(env.next_header(), pc_data.dark(f"{env.seed}/open", 20, 16), None)
    env.send_view(env.next_header(), pc_data.flat(f"{env.seed}/closing", 17, 16), 4)
    await env.wait_idle()
    await env.configure(enable=False)
    env.send_view(env.next_header(), pc_data.dark(f"{env.seed}/dropped", 25, 16), 5)
    await env.wait_idle()
    await env.configure(enable=True)

    # A view past the sample limit
    env.log.info("regs: a view of 65,536 samples")
    env.send_view(env.next_header(), long_view_samples(), 6)
    await env.wait_idle(timeout=400_000)
    values = await env.check_counters()
    for index, name in enumerate(pe.EVENT_NAMES):
        check(env, env.model.totals[index] > 0, f"the run raised no {name} event")
        check(env, values[index] == env.model.counts()[index], f"{name} reads {values[index]}")

    # Any write clears a counter, whatever its data
    for index in range(pe.NUM_EVENTS):
        address = pe.REG_COUNT_BASE + 4 * index
        await env.write(address, [0, 0xFFFFFFFF, rng.getrandbits(32)][index % 3])
        got = await env.read(address)
        check(env, got == 0, f"{pe.EVENT_NAMES[index]} reads {got} after a write")
    got = await env.read(pe.REG_IRQ_STATUS)
    check(env, got == 0xFFF, f"IRQ_STATUS {got:#05x} after counter writes, expected every bit still set")
    await env.finish()


@cocotb.test()
async def counter_saturation(dut):
    """Narrow counters stop at all ones, and a write clears a saturated counter."""
    env = await started(dut)
    limit = env.count_mask
    events = SATURATION_EVENTS
    assert events > limit + 1, f"{events} events do not pass a {limit + 1} wrap"

    # Orphans, dropped views, then a compressed view of white noise
    env.send(*orphans(events))
    await env.configure(enable=False)
    for _ in range(events):
        env.send_view(env.next_header(), [], 0)
    await env.wait_idle()
    await env.configure(enable=True)
    env.send_view(env.next_header(), pc_data.white_noise(f"{env.seed}/noise", 2 * events), 7)
    await env.wait_idle()

    # Saturated counters no longer keep VIEW_IN = PACKET_OUT + VIEW_DROPPED, so compare them
    # with the model alone
    env.counts_written = True
    values = await env.check_counters()
    saturated = [name for index, name in enumerate(pe.EVENT_NAMES) if env.model.totals[index] > limit]
    env.log.info(f"regs: counters past {limit}: {saturated}")
    for name in ("VIEW_IN", "VIEW_DROPPED", "ORPHAN", "SAMPLE_IN", "WORD_OUT"):
        check(env, name in saturated, f"{name} never passed {limit}")
        check(env, values[pe.EV[name]] == limit, f"{name} reads {values[pe.EV[name]]}, expected {limit}")

    # Clear a saturated counter and count again
    address = pe.REG_COUNT_BASE + 4 * pe.EV["ORPHAN"]
    await env.write(address, 0)
    env.send(*orphans(5))
    await env.wait_idle()
    got = await env.read(address)
    check(env, got == 5, f"ORPHAN reads {got} after a clear and 5 orphans")
    await env.finish()


# pytest entry points


def _run(config: SimConfig, case: str, seed: str) -> None:
    run_test(config, MODULE, case, seed=seed)


def test_reset_values():
    _run(PC, "reset_values", "pc_regs_reset")


def test_reset_values_narrow():
    _run(PC_NARROW, "reset_values", "pc_regs_reset_narrow")


def test_read_write_fields():
    _run(PC, "read_write_fields", "pc_regs_rw")


def test_row_len_limits():
    _run(PC, "row_len_limits", "pc_regs_row_len")


def test_row_len_limits_narrow():
    _run(PC_NARROW, "row_len_limits", "pc_regs_row_len_narrow")


def test_read_only_registers():
    _run(PC, "read_only_registers", "pc_regs_ro")


def test_undefined_addresses():
    _run(PC, "undefined_addresses", "pc_regs_undefined")


def test_partial_strobe():
    _run(PC, "partial_strobe", "pc_regs_pstrb")


def test_status_bits():
    _run(PC, "status_bits", "pc_regs_status")


def test_status_idle_waits_for_block():
    _run(PC, "status_idle_waits_for_block", "pc_regs_status_waiting")


def test_irq_status_and_enable():
    _run(PC, "irq_status_and_enable", "pc_regs_irq")


def test_clear_meets_event():
    _run(PC, "clear_meets_event", "pc_regs_meeting")


def test_every_event_counted():
    _run(PC, "every_event_counted", "pc_regs_events")


def test_counter_saturation():
    _run(PC_NARROW, "counter_saturation", "pc_regs_saturation")


def test_clear_meets_every_event():
    _run(PC, "clear_meets_every_event", "pc_regs_every_meeting")
