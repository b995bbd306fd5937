"""Gate-level checks of the block."""

from __future__ import annotations

import time

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from gl_watch import BEFORE_RESET, OutputWatch, heartbeat
from model import vhc_model as vm
from tb.env import CLOCK_NS, RESET_CYCLES, RESET_SYNC_CYCLES, VhcEnv
from tests.test_stream import extreme_codes, random_tables, set_bits

# Outputs that must be known from the first clock edge in reset
CONTROL_OUTPUTS = (
    "s_axis_tready",
    "m_axis_tvalid",
    "m_axis_tlast",
    "m_axis_tuser",
    "pready",
    "pslverr",
    "s_axi_awready",
    "s_axi_wready",
    "s_axi_bvalid",
    "s_axi_bresp",
    "s_axi_arready",
    "s_axi_rvalid",
    "s_axi_rresp",
    "s_axi_rlast",
    "irq",
)

# Outputs held low in reset and for the synchronizer cycles after it
RESET_LOW_OUTPUTS = (
    "s_axis_tready",
    "s_axi_awready",
    "s_axi_wready",
    "s_axi_arready",
    "pready",
    "m_axis_tvalid",
    "s_axi_bvalid",
    "s_axi_rvalid",
    "irq",
)

# Payload outputs, reported only because they may be unknown while not valid
PAYLOAD_OUTPUTS = ("m_axis_tdata", "prdata", "s_axi_bid", "s_axi_rid", "s_axi_rdata")

X_START_CYCLES = 4
IDLE_CYCLES = 64
STREAM_VIEWS = 2
AXI_PROBE_WORDS = 16


async def check_build(env: VhcEnv) -> None:
    """Stop with a plain message when the netlist was built for another size."""
    data, _ = await env.apb.read(vm.REG_BUILD)
    num_sets = data & 0x3
    num_conv = data >> 16 & 0x3FF
    env.log.info(f"gl: BUILD reads {num_sets} sets and {num_conv} converters")
    assert (num_sets, num_conv) == (env.num_sets, env.num_conv), (
        f"the netlist has {num_sets} sets and NUM_CONV {num_conv}, but the run expects "
        f"{env.num_sets} sets and NUM_CONV {env.num_conv}"
    )


# Phases of the reset check
RESET_PHASES = ("in reset", "reset synchronizer", "idle after reset", "traffic after reset")


@cocotb.test()
async def reset_from_x(dut):
    """From unknown state, reset makes the control outputs known, and they stay known under traffic."""
    log = dut._log
    env = VhcEnv(dut)
    watch = OutputWatch(dut, CONTROL_OUTPUTS, PAYLOAD_OUTPUTS)

    # Clock the unknown state with reset high, so the check is seen to start from X
    dut.rst_n.value = 1
    dut.clk.value = 0
    await Timer(1, unit="ns")
    Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
    watch.start()
    await ClockCycles(dut.clk, X_START_CYCLES)
    before = watch.unknown_names(BEFORE_RESET, CONTROL_OUTPUTS)
    log.info(f"gl: {len(before)} control outputs unknown before reset: {', '.join(before) or 'none'}")

    # Assert reset between edges and check from the first rising edge in reset
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    watch.set_phase("in reset", RESET_LOW_OUTPUTS)
    await ClockCycles(dut.clk, RESET_CYCLES)

    # Release reset just after an edge, as the environment does
    await Timer(1, unit="ps")
    dut.rst_n.value = 1
    watch.set_phase("reset synchronizer", RESET_LOW_OUTPUTS)
    await ClockCycles(dut.clk, RESET_SYNC_CYCLES)
    watch.set_phase("idle after reset")
    await ClockCycles(dut.clk, IDLE_CYCLES)

    # Run register and table port traffic while the watch goes on
    watch.set_phase("traffic after reset")
    cocotb.start_soon(env._stream_loop())
    await check_build(env)
    await env.read(vm.REG_ID)
    await env.read(vm.REG_STATUS)
    await env.write(vm.REG_IRQ_ENABLE, 0xFFFFFFFF)
    words = env.rng.integers(0, 1 << 24, AXI_PROBE_WORDS)
    address = vm.table_address(vm.REGION_DARK, 0, env.shadow(vm.dark_table(0)), 0)
    await env.axi_write(address, words.tolist())
    beats = await env.axi_read(address, AXI_PROBE_WORDS)
    await env.read(vm.REG_IRQ_STATUS)
    await ClockCycles(dut.clk, 4)
    log.info(f"gl: wrote and read back {len(beats)} dark table words, irq {dut.irq.value}")
    errors = env.scoreboard.errors
    assert not errors, f"{len(errors)} errors in the traffic, first: {errors[0]}"

    # Judge the control outputs
    failures = []
    for phase in RESET_PHASES:
        failures += watch.report(log, phase, CONTROL_OUTPUTS, "control outputs")
        watch.report(log, phase, PAYLOAD_OUTPUTS, "payload outputs")
    for problem in watch.value_errors[:10]:
        log.info(f"gl: {problem}")
    failures += watch.value_errors
    assert not failures, f"{len(failures)} output problems, first: {failures[0]}"
    log.info(
        f"gl: {len(CONTROL_OUTPUTS)} control outputs known from the first edge in reset, "
        "and low where reset holds them low"
    )


@cocotb.test()
async def stream_tables(dut):
    """Tables uploaded over AXI, committed and swapped in, then views checked beat by beat."""
    wall = time.monotonic()
    env = VhcEnv(dut)
    await env.start()
    watch = OutputWatch(dut, CONTROL_OUTPUTS, PAYLOAD_OUTPUTS)
    watch.set_phase("stream test")
    watch.start()
    cocotb.start_soon(heartbeat(env, lambda: f"{env.sink.trailers} of {STREAM_VIEWS} views out"))
    log = env.log
    log.info(f"gl: {env.build.upper()} with {env.num_conv} converters, seed {env.seed}")
    await check_build(env)

    # Upload with the clamp open, so that gains of 0 and the maximum are stored as good
    await env.write(vm.REG_GAIN_MIN, 0)
    for set_index in range(env.num_sets):
        log.info(f"gl: uploading dark, flat and slice tables of set {set_index} (cycle {env.cycle})")
        await env.load_set(set_index, **random_tables(env, set_index))
    log.info(f"gl: marking the tables complete and swapping them in (cycle {env.cycle})")
    await env.commit(set_bits(env))
    valid = await env.read(vm.REG_TABLE_VALID)
    assert valid & set_bits(env) == set_bits(env), f"TABLE_VALID {valid:#x} after the commit"
    await env.enable()

    # Stream views and compare every output beat with the model
    log.info(f"gl: streaming {STREAM_VIEWS} views (cycle {env.cycle})")
    for _ in range(STREAM_VIEWS):
        env.send(env.next_view(extreme_codes(env)))
    await env.finish()

    stats = env.scoreboard.float_stats
    wall = time.monotonic() - wall
    log.info(
        f"gl: {env.scoreboard.views_checked} views and {env.scoreboard.samples_checked} samples checked, "
        f"{env.scoreboard.sample_mismatches} differ from the model, worst {stats.worst:.4f} LSB from float64 over "
        f"{stats.samples} samples, {stats.beyond} beyond 1 LSB, {env.cycle} cycles in {wall:.0f} s"
    )
    assert env.scoreboard.views_checked == STREAM_VIEWS, "not every view was checked"
    checked = env.scoreboard.samples_checked
    assert checked == STREAM_VIEWS * env.num_chan, f"{checked} samples compared, {STREAM_VIEWS * env.num_chan} sent"
    assert env.scoreboard.sample_mismatches == 0, "output samples differ from the model"
    assert stats.beyond == 0, "correction accuracy target missed"

    # Judge the control outputs over the whole test
    unknown = watch.report(log, "stream test", CONTROL_OUTPUTS, "control outputs")
    assert not unknown, ", ".join(unknown)
