"""Calibration engine into the projection compressor."""

from __future__ import annotations

from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

from model import vhc_model as vm
from model import vhc_pc_model as pm
from model.vhc_pc_decoder import DecodeError, decode_packet
from tb.apb import ApbMaster
from tb.axis import AxisSink
from tb.env import VhcEnv
from tb.runner import SimConfig, read_filelist, rtl_dir, run_test
from test_stream import extreme_codes, random_tables, set_bits

MODULE = Path(__file__).stem
NUM_CONV = 4
NUM_VIEWS = 6
PC_DRAIN_LIMIT = 20_000


def _names(list_name: str, folder: str) -> tuple[str, ...]:
    """Entries of a file list, relative to the folder below rtl/ that the runner resolves them from."""
    names = []
    for path in read_filelist(rtl_dir() / list_name):
        name = path.relative_to(rtl_dir() / folder).as_posix()
        if name not in names:
            names.append(name)
    return tuple(names)


def chain_config() -> SimConfig:
    rtl = _names("vhc_se.f", ".")
    rtl += tuple(name for name in _names("vhc_pc.f", ".") if name not in rtl)
    # Leave out the compressor's binds of the shared library modules, because the engine's
    # binds already reach its instances and a second bind of one instance name does not build
    checkers = _names("chk.f", "chk")
    checkers += tuple(
        name for name in _names("chk_pc.f", "chk") if name not in checkers and name != "vhc_pc_bind_common.sv"
    )
    return SimConfig(
        name=f"pc_chain_c{NUM_CONV}",
        top="tb_pc_chain",
        rtl_files=rtl,
        tb_files=("dv/tests/tb_pc_chain.sv",),
        checkers=checkers,
        parameters={"NUM_CONV": NUM_CONV},
    )


class Prefixed:
    """The compressor's APB port under its pc_ names, for an ApbMaster."""

    def __init__(self, dut, prefix: str):
        self.dut = dut
        self.prefix = prefix
        self.clk = dut.clk

    def __getattr__(self, name):
        return getattr(self.dut, self.prefix + name)


class JointMonitor:
    """Records the beats that pass from the engine to the compressor."""

    def __init__(self, dut):
        self.tvalid = dut.se_pc_tvalid
        self.tready = dut.se_pc_tready
        self.tdata = dut.se_pc_tdata
        self.tuser = dut.se_pc_tuser
        self.tlast = dut.se_pc_tlast
        self.protocol_check = True
        self.protocol_errors = []
        self.clear()

    def clear(self) -> None:
        self.data = []
        self.user = []
        self.last = []
        self.headers = 0
        self.trailers = 0

    def arrays(self, start: int = 0):
        return (
            np.array(self.data[start:], dtype=np.uint32),
            np.array(self.user[start:], dtype=bool),
            np.array(self.last[start:], dtype=bool),
        )

    def step(self, cycle: int) -> None:
        if not (self.tvalid.value and self.tready.value):
            return
        user = int(self.tuser.value)
        last = int(self.tlast.value)
        self.data.append(int(self.tdata.value))
        self.user.append(user)
        self.last.append(last)
        if user:
            self.headers += 1
        elif last:
            self.trailers += 1


class ChainEnv(VhcEnv):
    """The engine's environment, checking the engine at the joint and keeping the packets."""

    def __init__(self, dut):
        super().__init__(dut)
        self.packet_sink = self.sink
        self.sink = JointMonitor(dut)
        self.pc_apb = ApbMaster(Prefixed(dut, "pc_"))

    async def _stream_loop(self) -> None:
        edge = RisingEdge(self.dut.clk)
        while True:
            await edge
            self.cycle += 1
            cycle = self.cycle
            self.source.step(cycle)
            self.sink.step(cycle)
            self.packet_sink.step(cycle)


def split_packets(sink: AxisSink) -> tuple[list[list[int]], list[str]]:
    """Packets from tuser to tlast, and every framing fault."""
    packets = []
    problems = []
    current = None
    for number, (word, user, last) in enumerate(zip(sink.data, sink.user, sink.last)):
        if user:
            if current is not None:
                problems.append(f"word {number}: header word inside a packet of {len(current)} words")
            current = []
        elif current is None:
            problems.append(f"word {number}: {word:#018x} outside a packet")
            continue
        current.append(word)
        if last:
            packets.append(current)
            current = None
    if current is not None:
        problems.append(f"{len(current)} words of an unfinished packet")
    return packets, problems


@cocotb.test()
async def engine_into_compressor(dut):
    """Views through both blocks: packets match the model and decode to the engine's output."""
    env = ChainEnv(dut)
    await env.start()
    log = env.log
    log.info(f"chain: SE with {env.num_conv} converters into the compressor, seed {env.seed}")

    # Load random tables with every extreme, so that the side fields carry bad, interpolated
    # and saturated flags
    await env.write(vm.REG_GAIN_MIN, 0)
    await env.load_set(0, **random_tables(env, 0))
    await env.commit(set_bits(env))

    # Enable both blocks, one compressor row per detector row
    error = await env.pc_apb.write(pm.REG_ROW_LEN, vm.ROW_LEN)
    assert not error, "compressor refused ROW_LEN 128"
    error = await env.pc_apb.write(pm.REG_CTRL, pm.CTRL_ENABLE)
    assert not error, "compressor refused CTRL"
    await env.enable()

    # Send views with extreme codes, one of them flat
    for number in range(NUM_VIEWS):
        codes = extreme_codes(env)
        if number == 2:
            codes[:] = codes[0]
        env.send(env.next_view(codes))
    log.info(f"chain: {NUM_VIEWS} views sent")
    await env.finish()
    log.info(f"chain: engine output checked at the joint, {len(env.sink.data)} beats")

    # Wait for the last packet
    for _ in range(PC_DRAIN_LIMIT // 32):
        if env.packet_sink.trailers >= env.sink.trailers:
            break
        await ClockCycles(dut.clk, 32)
    await ClockCycles(dut.clk, 64)

    # Model the compressor on the joint's beats
    model = pm.PcStreamModel()
    model.set_config(row_len=vm.ROW_LEN, enable=True, force_raw=False)
    for word, user, last in zip(env.sink.data, env.sink.user, env.sink.last):
        model.beat(word, user, last)
    expected = [list(map(int, packet)) for packet in model.packets]

    # Compare word for word and decode each packet back to the joint's views
    packets, problems = split_packets(env.packet_sink)
    views = []
    data, user, last = env.sink.arrays()
    starts = np.flatnonzero(user)
    for start in starts:
        end = start + 1
        while not (last[end] and not user[end]):
            end += 1
        views.append((int(data[start]), data[start + 1 : end], int(data[end])))
    if len(packets) != len(expected):
        problems.append(f"{len(packets)} packets, the model gives {len(expected)}")
    if len(packets) != len(views):
        problems.append(f"{len(packets)} packets for {len(views)} views at the joint")
    words_in = 0
    words_out = 0
    for number, (packet, want) in enumerate(zip(packets, expected)):
        if packet != want:
            first = next((i for i, (a, b) in enumerate(zip(packet, want)) if a != b), min(len(packet), len(want)))
            problems.append(f"packet {number}: {len(packet)} words, model {len(want)}, first difference at word {first}")
        try:
            decoded = decode_packet(packet)
        except DecodeError as fault:
            problems.append(f"packet {number}: {fault}")
            continue
        if number >= len(views):
            continue
        header, samples, trailer = views[number]
        if decoded.header != header or decoded.trailer != trailer or decoded.unterminated:
            problems.append(f"packet {number}: header {decoded.header:#x} trailer {decoded.trailer:#x}, view {header:#x} {trailer:#x}")
        if decoded.samples.size != samples.size or np.any(decoded.samples != samples):
            problems.append(f"packet {number}: decoded samples differ from the engine's output")
        words_in += samples.size + 2
        words_out += len(packet)
    for problem in problems[:20]:
        log.info(f"chain: {problem}")
    for problem in env.packet_sink.protocol_errors:
        problems.append(f"packet stream: {problem}")
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    log.info(
        f"chain: {len(packets)} packets decoded back to the engine's output, "
        f"{words_out * 64} bits out for {words_in * 32} bits in ({words_out * 64 / max(1, words_in * 32):.3f})"
    )


def test_engine_into_compressor():
    run_test(chain_config(), MODULE, "engine_into_compressor", seed="pc_chain")
