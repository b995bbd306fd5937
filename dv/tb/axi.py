"""AXI4 master for the table port."""

from __future__ import annotations

import random

import cocotb
from cocotb.triggers import FallingEdge, Lock, ReadOnly, RisingEdge

AXI_TIMEOUT_CYCLES = 200_000
DATA_MASK = (1 << 64) - 1

RESP_OKAY = 0
RESP_EXOKAY = 1
RESP_SLVERR = 2
RESP_DECERR = 3

BURST_FIXED = 0
BURST_INCR = 1
BURST_WRAP = 2


class AxiProtocolError(AssertionError):
    """The slave broke the AXI4 handshake rules."""


def _bit(handle) -> int:
    value = handle.value
    if not value.is_resolvable:
        raise AxiProtocolError(f"AXI: {handle._name} is {value}")
    return int(value)


class AxiMaster:
    """Master on the s_axi_* signals of the block.

    One write and one read can be in flight at once (one lock per direction). Every signal
    changes just after a rising edge and is sampled at the falling edge before the edge
    that completes a handshake. The random choices (W ahead of, with or after AW, valid
    gaps, bready and rready) come from one generator seeded by name. Set ``gap_prob`` and
    ``ready_prob`` to 0 and 1 for back-to-back traffic.
    """

    def __init__(self, dut, seed: str = "axi_master", gap_prob: float = 0.25, ready_prob: float = 0.7):
        self.dut = dut
        self.clk = dut.clk
        self.rng = random.Random(seed)
        self.gap_prob = gap_prob
        self.ready_prob = ready_prob
        self.write_lock = Lock()
        self.read_lock = Lock()
        self.write_active = False
        self.read_active = False
        self.writes = 0
        self.reads = 0
        self.write_beats_done = 0
        self.read_beats_done = 0
        self.idle()

    # Bus state

    def idle(self) -> None:
        """Drive every master output to its idle value."""
        dut = self.dut
        dut.s_axi_awvalid.value = 0
        dut.s_axi_awid.value = 0
        dut.s_axi_awaddr.value = 0
        dut.s_axi_awlen.value = 0
        dut.s_axi_awsize.value = 3
        dut.s_axi_awburst.value = BURST_INCR
        dut.s_axi_wvalid.value = 0
        dut.s_axi_wdata.value = 0
        dut.s_axi_wstrb.value = 0
        dut.s_axi_wlast.value = 0
        dut.s_axi_bready.value = 0
        dut.s_axi_arvalid.value = 0
        dut.s_axi_arid.value = 0
        dut.s_axi_araddr.value = 0
        dut.s_axi_arlen.value = 0
        dut.s_axi_arsize.value = 3
        dut.s_axi_arburst.value = BURST_INCR
        dut.s_axi_rready.value = 0

    def abandon(self) -> None:
        """Forget the transactions in flight after the caller cancelled them (used across a reset)."""
        self.write_lock = Lock()
        self.read_lock = Lock()
        self.write_active = False
        self.read_active = False
        self.idle()

    # Helpers

    async def _sample(self) -> None:
        await FallingEdge(self.clk)
        await ReadOnly()

    async def _gap(self) -> None:
        while self.rng.random() < self.gap_prob:
            await RisingEdge(self.clk)

    def _ready(self) -> int:
        return int(self.rng.random() < self.ready_prob)

    async def _handshake(self, ready_name: str, what: str) -> None:
        """Hold valid until ready; returns just after the completing rising edge."""
        ready = getattr(self.dut, ready_name)
        for _ in range(AXI_TIMEOUT_CYCLES):
            await self._sample()
            taken = _bit(ready)
            await RisingEdge(self.clk)
            if taken:
                return
        raise AxiProtocolError(f"AXI: {what} not accepted after {AXI_TIMEOUT_CYCLES} cycles")

    # Write

    async def write(
        self,
        addr: int,
        words,
        burst: int = BURST_INCR,
        size: int = 3,
        strb=0xFF,
        awid: int = 0,
        aligned: bool = False,
        order: str | None = None,
    ) -> int:
        """Write one burst of len(words) beats; returns bresp.

        ``order`` (w_first, together or aw_first) fixes when W starts against AW; it is drawn
        at random when not given. ``aligned`` says the caller stands just after a rising edge,
        so the burst starts in this cycle.
        """
        words = [int(word) & DATA_MASK for word in words]
        beats = len(words)
        assert 1 <= beats <= 256, f"AXI: burst of {beats} beats"
        strobes = list(strb) if isinstance(strb, (list, tuple)) else [strb] * beats
        assert len(strobes) == beats

        async with self.write_lock:
            self.write_active = True
            if not aligned:
                await RisingEdge(self.clk)

            # Offer W ahead of, with or after AW
            if order is None:
                order = self.rng.choice(("w_first", "together", "aw_first"))
            assert order in ("w_first", "together", "aw_first")
            lead = self.rng.randint(1, 4)
            state = {"w_done": False, "aw_done": False}
            aw_task = cocotb.start_soon(
                self._send_aw(addr, beats, burst, size, awid, lead if order == "w_first" else 0, state)
            )
            w_task = cocotb.start_soon(
                self._send_w(words, strobes, lead if order == "aw_first" else 0, state)
            )
            try:
                bresp, bid = await self._receive_b(state)
                await aw_task
                await w_task
            finally:
                aw_task.cancel()
                w_task.cancel()
                self.write_active = False

            if bid != awid:
                raise AxiProtocolError(f"AXI: bid {bid} for awid {awid}")
            self.writes += 1
            return bresp

    async def _send_aw(self, addr, beats, burst, size, awid, delay, state) -> None:
        dut = self.dut
        for _ in range(delay):
            await RisingEdge(self.clk)
        dut.s_axi_awid.value = awid
        dut.s_axi_awaddr.value = addr & 0xFFFFFF
        dut.s_axi_awlen.value = beats - 1
        dut.s_axi_awsize.value = size
        dut.s_axi_awburst.value = burst
        dut.s_axi_awvalid.value = 1
        await self._handshake("s_axi_awready", f"AW at {addr:#08x}")
        dut.s_axi_awvalid.value = 0
        state["aw_done"] = True

    async def _send_w(self, words, strobes, delay, state) -> None:
        dut = self.dut
        self.write_beats_done = 0
        for _ in range(delay):
            await RisingEdge(self.clk)
        for index, (word, strobe) in enumerate(zip(words, strobes)):
            # Insert random idle cycles with garbage on the data lines
            while index and self.rng.random() < self.gap_prob:
                dut.s_axi_wvalid.value = 0
                dut.s_axi_wdata.value = self.rng.getrandbits(64)
                dut.s_axi_wlast.value = self.rng.getrandbits(1)
                await RisingEdge(self.clk)
            dut.s_axi_wdata.value = word
            dut.s_axi_wstrb.value = strobe
            dut.s_axi_wlast.value = int(index == len(words) - 1)
            dut.s_axi_wvalid.value = 1
            await self._handshake("s_axi_wready", f"W beat {index}")
            self.write_beats_done = index + 1
        dut.s_axi_wvalid.value = 0
        dut.s_axi_wlast.value = 0
        state["w_done"] = True

    async def _receive_b(self, state) -> tuple[int, int]:
        dut = self.dut
        held = None
        for _ in range(AXI_TIMEOUT_CYCLES):
            ready = self._ready()
            dut.s_axi_bready.value = ready
            await self._sample()
            valid = _bit(dut.s_axi_bvalid)
            if valid:
                if not (state["w_done"] and state["aw_done"]):
                    raise AxiProtocolError("AXI: bvalid before the last W beat and AW were accepted")
                payload = (_bit(dut.s_axi_bresp), _bit(dut.s_axi_bid))
                if held is not None and payload != held:
                    raise AxiProtocolError(f"AXI: B payload changed while stalled: {held} -> {payload}")
                held = payload
            elif held is not None:
                raise AxiProtocolError("AXI: bvalid dropped before bready")
            await RisingEdge(self.clk)
            if valid and ready:
                dut.s_axi_bready.value = 0
                return held
        raise AxiProtocolError(f"AXI: no write response after {AXI_TIMEOUT_CYCLES} cycles")

    # Read

    async def read(
        self,
        addr: int,
        nbeats: int,
        burst: int = BURST_INCR,
        size: int = 3,
        arid: int = 0,
        aligned: bool = False,
    ) -> list[tuple[int, int]]:
        """Read one burst; returns [(rdata, rresp)] per beat."""
        assert 1 <= nbeats <= 256, f"AXI: burst of {nbeats} beats"
        dut = self.dut
        async with self.read_lock:
            self.read_active = True
            try:
                if not aligned:
                    await RisingEdge(self.clk)
                    await self._gap()

                # Address
                dut.s_axi_arid.value = arid
                dut.s_axi_araddr.value = addr & 0xFFFFFF
                dut.s_axi_arlen.value = nbeats - 1
                dut.s_axi_arsize.value = size
                dut.s_axi_arburst.value = burst
                dut.s_axi_arvalid.value = 1
                for _ in range(AXI_TIMEOUT_CYCLES):
                    dut.s_axi_rready.value = 0
                    await self._sample()
                    taken = _bit(dut.s_axi_arready)
                    if _bit(dut.s_axi_rvalid):
                        raise AxiProtocolError("AXI: rvalid before the read address was accepted")
                    await RisingEdge(self.clk)
                    if taken:
                        break
                else:
                    raise AxiProtocolError(f"AXI: AR at {addr:#08x} not accepted")
                dut.s_axi_arvalid.value = 0

                # Data
                beats = []
                self.read_beats_done = 0
                held = None
                for _ in range(AXI_TIMEOUT_CYCLES * 4):
                    ready = self._ready()
                    dut.s_axi_rready.value = ready
                    await self._sample()
                    valid = _bit(dut.s_axi_rvalid)
                    if valid:
                        data_value = dut.s_axi_rdata.value
                        if not data_value.is_resolvable:
                            raise AxiProtocolError(f"AXI: rdata is {data_value} in beat {len(beats)}")
                        payload = (
                            int(data_value),
                            _bit(dut.s_axi_rresp),
                            _bit(dut.s_axi_rid),
                            _bit(dut.s_axi_rlast),
                        )
                        if held is not None and payload != held:
                            raise AxiProtocolError(f"AXI: R payload changed while stalled: {held} -> {payload}")
                        held = payload
                    elif held is not None:
                        raise AxiProtocolError("AXI: rvalid dropped before rready")
                    await RisingEdge(self.clk)
                    if valid and ready:
                        data, resp, rid, last = held
                        held = None
                        if rid != arid:
                            raise AxiProtocolError(f"AXI: rid {rid} for arid {arid}")
                        expect_last = len(beats) == nbeats - 1
                        if last != expect_last:
                            raise AxiProtocolError(f"AXI: rlast={last} on beat {len(beats)} of {nbeats}")
                        beats.append((data, resp))
                        self.read_beats_done = len(beats)
                        if expect_last:
                            break
                else:
                    raise AxiProtocolError(f"AXI: read at {addr:#08x} stopped after {len(beats)} beats")
            finally:
                dut.s_axi_rready.value = 0
                dut.s_axi_arvalid.value = 0
                self.read_active = False
            self.reads += 1
            return beats
