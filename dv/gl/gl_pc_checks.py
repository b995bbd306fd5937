"""Gate-level checks of the projection compressor."""

from __future__ import annotations

import os
import random
import re
import time
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Force, Release
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from gl_watch import BEFORE_RESET, OutputWatch, heartbeat
from model.vhc_pc_model import encode_view
from tb import pc_env as pe
from tb.apb import ApbMaster
from tb.pc_env import GapPattern, PcEnv, ReadyPattern
from tb.runner import seed_value
from tests.cases import pc_data
from tests.test_pc_regs import ALL_REGISTERS

# Outputs that must be known from the first clock edge in reset
CONTROL_OUTPUTS = (
    "s_axis_tready",
    "m_axis_tvalid",
    "m_axis_tuser",
    "m_axis_tlast",
    "pready",
    "pslverr",
    "irq",
)

# Outputs at 0 in reset and while the release is synchronized
RESET_ZERO_OUTPUTS = CONTROL_OUTPUTS + ("prdata",)

# Outputs that stay low while idle with no view sent and no interrupt enabled
IDLE_LOW_OUTPUTS = ("m_axis_tvalid", "m_axis_tuser", "m_axis_tlast", "irq")

# Payload outputs, reported only because they may be unknown while not valid
PAYLOAD_OUTPUTS = ("m_axis_tdata", "prdata")

UNRESET_LIST = "VHC_GL_UNRESET_FLOPS"
BIT_SELECT = re.compile(r"(\w+)\[(\d+)\]")
X_START_CYCLES = 4
IDLE_CYCLES = 32
MAX_SHOWN = 10

# Stream test: the views use a row length other than the reset value and end in short blocks
STREAM_ROW_LEN = 100
STREAM_CLASS = "phantom"
STREAM_VIEW_SAMPLES = (330, 300)
STREAM_TRAILER = 0x7E570000
INPUT_GAP_PROBABILITY = 0.05
OUTPUT_STALL_PROBABILITY = 0.1


def fail(log, problems: list[str], what: str) -> None:
    """Log the problems where the runner echoes them, then fail the test."""
    if not problems:
        return
    for problem in problems[:MAX_SHOWN]:
        log.info(f"gl: {problem}")
    raise AssertionError(f"{len(problems)} {what}, first: {problems[0]}")


def idle_inputs(dut) -> None:
    dut.s_axis_tvalid.value = 0
    dut.s_axis_tdata.value = 0
    dut.s_axis_tuser.value = 0
    dut.s_axis_tlast.value = 0
    dut.m_axis_tready.value = 1


def build_register(parameters: dict) -> int:
    return parameters["MAX_ROW_LEN"] | parameters["COUNT_W"] << 16


def reset_value(parameters: dict, register) -> int:
    return build_register(parameters) if register.name == "BUILD" else register.reset


# Phases of the reset check
RESET_PHASES = ("in reset", "reset synchronizer", "idle after reset")


@cocotb.test()
async def reset_from_x(dut):
    """From unknown state, reset makes the control outputs known and 0, and the registers read their reset values."""
    log = dut._log
    apb = ApbMaster(dut, seed="gl_pc/apb")
    idle_inputs(dut)
    watch = OutputWatch(dut, CONTROL_OUTPUTS, PAYLOAD_OUTPUTS)
    parameters = pe.build_parameters()

    # Clock the unknown state with reset high, so the check is seen to start from X
    dut.rst_n.value = 1
    dut.clk.value = 0
    await Timer(1, unit="ns")
    Clock(dut.clk, pe.CLOCK_NS, unit="ns").start(start_high=False)
    watch.start()
    await ClockCycles(dut.clk, X_START_CYCLES)
    before = watch.unknown_names(BEFORE_RESET, CONTROL_OUTPUTS)
    names = ", ".join(before) or "none"
    log.info(f"gl: {len(before)} of {len(CONTROL_OUTPUTS)} control outputs unknown before reset: {names}")

    # Assert reset between edges and check from the first rising edge in reset
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    watch.set_phase("in reset", RESET_ZERO_OUTPUTS)
    await ClockCycles(dut.clk, pe.RESET_CYCLES)

    # Release reset just after an edge and hold the ports closed while it is synchronized
    await Timer(1, unit="ps")
    dut.rst_n.value = 1
    watch.set_phase("reset synchronizer", RESET_ZERO_OUTPUTS)
    await ClockCycles(dut.clk, pe.RESET_SYNC_CYCLES)
    watch.set_phase("idle after reset", IDLE_LOW_OUTPUTS)
    await ClockCycles(dut.clk, IDLE_CYCLES)
    ready_after = watch.first_high.get(("idle after reset", "s_axis_tready"))

    # Judge the outputs in and after reset
    problems = []
    for phase in RESET_PHASES:
        problems += watch.report(log, phase, CONTROL_OUTPUTS, "control outputs")
        watch.report(log, phase, PAYLOAD_OUTPUTS, "payload outputs")
    problems += watch.value_errors
    if ready_after is None:
        problems.append(f"s_axis_tready still low {IDLE_CYCLES} cycles after the reset synchronizer")
    else:
        log.info(f"gl: s_axis_tready high from clock edge {pe.RESET_SYNC_CYCLES + ready_after} after rst_n rises")
    fail(log, problems, "reset problems")
    log.info(
        f"gl: {len(CONTROL_OUTPUTS)} control outputs known from the first edge in reset, "
        "0 in reset and while the release is synchronized"
    )

    # Read every register at its reset value while the watch goes on
    phase = "registers after reset"
    watch.set_phase(phase, IDLE_LOW_OUTPUTS)
    for register in ALL_REGISTERS:
        want = reset_value(parameters, register)
        data, error = await apb.read(register.offset)
        if (data, error) != (want, False):
            problems.append(f"{register.name} reads {data:#010x} with pslverr {int(error)}, reset value {want:#010x}")
    await ClockCycles(dut.clk, 4)
    log.info(f"gl: {len(ALL_REGISTERS)} registers read after reset, {len(problems)} differ from their reset values")
    problems += watch.report(log, phase, CONTROL_OUTPUTS, "control outputs")
    problems += watch.value_errors
    fail(log, problems, "problems after reset")


def unreset_flop_outputs(dut) -> list:
    """Handles of the flop outputs that the runner listed as having no reset."""
    path = os.environ.get(UNRESET_LIST)
    if not path or not Path(path).is_file():
        raise AssertionError(f"no list of the flops without reset ({UNRESET_LIST} is {path!r})")
    handles = []
    for name in Path(path).read_text().splitlines():
        if name.startswith("\\"):
            handles.append(dut._id(name, extended=False))
        elif BIT_SELECT.fullmatch(name):
            base, index = BIT_SELECT.fullmatch(name).groups()
            handles.append(dut._id(base, extended=False)[int(index)])
        else:
            handles.append(dut._id(name, extended=False))
    if not handles:
        raise AssertionError(f"the list of flops without reset ({path}) is empty")
    return handles


async def release_after_edge(dut, handles) -> None:
    await RisingEdge(dut.clk)
    await Timer(1, unit="ps")
    for handle in handles:
        handle.value = Release()


@cocotb.test()
async def stream_views(dut):
    """Views of one data class with input gaps and output stalls, every packet word checked against the model."""
    wall = time.monotonic()
    log = dut._log
    env = PcEnv(
        dut,
        gaps=GapPattern("random", seed="gl_pc/gaps", probability=INPUT_GAP_PROBABILITY),
        ready=ReadyPattern("random", seed="gl_pc/ready", probability=OUTPUT_STALL_PROBABILITY),
    )

    # Start the flops without reset from random values, as silicon does
    # Synthesis merges some hold and clear paths into logic of the form q | ~q, which a
    # four-valued simulation never resolves from X, although either start value gives the same
    # result. The values are forced until the first clock edge in reset and then released.
    flops = unreset_flop_outputs(dut)
    rng = random.Random(seed_value("gl_pc/flops"))
    for handle in flops:
        handle.value = Force(rng.getrandbits(1))
    cocotb.start_soon(release_after_edge(dut, flops))
    await env.start()
    log.info(f"gl: {len(flops)} flops without reset started from random values")
    watch = OutputWatch(dut, CONTROL_OUTPUTS, PAYLOAD_OUTPUTS)
    watch.set_phase("stream test")
    watch.start()
    views = len(STREAM_VIEW_SAMPLES)
    cocotb.start_soon(
        heartbeat(env, lambda: f"{env.source.accepted} beats in, {len(env.sink.packets)} of {views} packets out")
    )
    problems = []

    # Check the identity and the build
    identity = await env.read(pe.REG_ID)
    build = await env.read(pe.REG_BUILD)
    log.info(f"gl: ID {identity:#010x}, BUILD {build:#010x}")
    if identity != pe.ID_VALUE:
        problems.append(f"ID reads {identity:#010x}, expected {pe.ID_VALUE:#010x}")
    if build != build_register(env.params):
        problems.append(
            f"BUILD reads {build:#010x}, but the run expects MAX_ROW_LEN {env.max_row_len} and "
            f"COUNT_W {env.params['COUNT_W']} ({build_register(env.params):#010x})"
        )
    fail(log, problems, "identity problems")

    # Program the row length and enable the block
    await env.configure(row_len=STREAM_ROW_LEN, enable=True)
    row_len = await env.read(pe.REG_ROW_LEN)
    control = await env.read(pe.REG_CTRL)
    log.info(f"gl: ROW_LEN {row_len}, CTRL {control:#x} (cycle {env.cycle})")
    if (row_len, control) != (STREAM_ROW_LEN, pe.CTRL_ENABLE):
        problems.append(f"ROW_LEN {row_len} and CTRL {control:#x} read back, {STREAM_ROW_LEN} and 0x1 written")

    # Send the views
    generate = pc_data.DATA_CLASSES[STREAM_CLASS]
    sent = []
    for number, count in enumerate(STREAM_VIEW_SAMPLES):
        samples = generate(f"gl_pc/{STREAM_CLASS}/{number}", count, STREAM_ROW_LEN)
        header = env.next_header()
        trailer = STREAM_TRAILER | number
        sent.append((header, samples, trailer))
        env.send_view(header, samples, trailer)
    counts = ", ".join(map(str, STREAM_VIEW_SAMPLES))
    log.info(f"gl: sending {views} {STREAM_CLASS} views of {counts} samples (cycle {env.cycle})")

    # Drain, and check packets, decoding, status, counters and interrupt status against the model
    try:
        await env.finish()
    except AssertionError as error:
        fail(log, env.scoreboard.errors or [str(error)], "errors against the model")

    # Compare every word once more with the encoder alone
    expected = [encode_view(header, samples, STREAM_ROW_LEN, trailer=trailer) for header, samples, trailer in sent]
    received = [packet.words for packet in env.sink.packets]
    if len(received) != views:
        problems.append(f"{len(received)} packets received, {views} views sent")
    words = 0
    for number, (got, want) in enumerate(zip(received, expected)):
        words += len(got)
        want = [int(word) for word in want]
        if got != want:
            differences = (index for index, pair in enumerate(zip(got, want)) if pair[0] != pair[1])
            where = next(differences, min(len(got), len(want)))
            problems.append(f"packet {number}: {len(got)} words, encoder {len(want)}, first difference at word {where}")
    counters = await env.read_counters()
    identity = await env.read(pe.REG_ID)
    if identity != pe.ID_VALUE:
        problems.append(f"ID reads {identity:#010x} after the stream")
    fail(log, problems, "stream problems")

    # Judge the control outputs over the whole test
    problems += watch.report(log, "stream test", CONTROL_OUTPUTS, "control outputs")
    fail(log, problems, "output problems")
    board = env.scoreboard
    log.info(
        f"gl: {len(received)} packets, {words} words identical to the encoder, {board.samples} samples decoded back, "
        f"counters SAMPLE_IN {counters[pe.EV['SAMPLE_IN']]}, WORD_OUT {counters[pe.EV['WORD_OUT']]}, "
        f"PACKET_OUT {counters[pe.EV['PACKET_OUT']]}, {env.input_stalls()} input stall cycles, "
        f"{env.cycle} cycles in {time.monotonic() - wall:.0f} s"
    )
