"""APB4 master."""

from __future__ import annotations

import random

from cocotb.triggers import FallingEdge, Lock, ReadOnly, RisingEdge

APB_TIMEOUT_CYCLES = 64


def _known(value) -> bool:
    return value.is_resolvable


class ApbMaster:
    """Drives psel/penable/pwrite/paddr/pwdata/pstrb/pprot and checks the completer's answer.

    Signals change only just after a rising clock edge and are sampled at the falling edge
    before the edge that completes the transfer, so the master works with any model of the
    clock edge ordering. ``wait_states`` is the number of access cycles with pready low that
    every transfer must show (the block inserts one), or None to accept any number up to the
    time-out. ``pprot`` is randomized when a seed name is given, because the block ignores it.
    """

    def __init__(self, dut, seed: str | None = None, wait_states: int | None = 1):
        self.dut = dut
        self.clk = dut.clk
        self.lock = Lock()
        self.rng = random.Random(seed) if seed is not None else None
        self.wait_states = wait_states
        self.last_wait_states = None
        self.transfers = 0
        self.idle()

    def idle(self) -> None:
        """Put the bus in its idle state."""
        dut = self.dut
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = 0
        dut.pwdata.value = 0
        dut.pstrb.value = 0
        dut.pprot.value = 0

    async def write(self, addr: int, data: int, strb: int = 0xF, now: bool = False) -> bool:
        """Write one word; returns pslverr."""
        _, error = await self._transfer(addr, True, data & 0xFFFFFFFF, strb, now)
        return error

    async def read(self, addr: int, now: bool = False) -> tuple[int, bool]:
        """Read one word; returns (prdata, pslverr)."""
        return await self._transfer(addr, False, 0, 0, now)

    async def _transfer(self, addr, write, data, strb, now):
        async with self.lock:
            dut = self.dut

            # Align to a clock edge unless the caller already stands just after one
            if not now:
                await RisingEdge(self.clk)

            # Drive the setup phase
            dut.psel.value = 1
            dut.penable.value = 0
            dut.pwrite.value = int(write)
            dut.paddr.value = addr & 0xFFF
            dut.pwdata.value = data if write else self._filler()
            dut.pstrb.value = strb if write else 0
            dut.pprot.value = self.rng.randrange(8) if self.rng else 0
            await RisingEdge(self.clk)

            # Hold the access phase until pready
            dut.penable.value = 1
            waited = 0
            while True:
                await FallingEdge(self.clk)
                await ReadOnly()
                ready = dut.pready.value
                assert _known(ready), f"APB: pready is {ready} in the access phase ({addr:#05x})"
                if int(ready):
                    error_value = dut.pslverr.value
                    data_value = dut.prdata.value
                    assert _known(error_value), f"APB: pslverr is {error_value} at completion ({addr:#05x})"
                    if not write:
                        assert _known(data_value), f"APB: prdata is {data_value} on a read of {addr:#05x}"
                    break
                waited += 1
                assert waited < APB_TIMEOUT_CYCLES, f"APB: no pready after {waited} cycles at {addr:#05x}"
                await RisingEdge(self.clk)
            await RisingEdge(self.clk)

            # Return to idle
            dut.psel.value = 0
            dut.penable.value = 0
            dut.pwrite.value = 0
            self.transfers += 1
            self.last_wait_states = waited
            if self.wait_states is not None:
                assert waited == self.wait_states, (
                    f"APB: access to {addr:#05x} took {waited} wait states, expected {self.wait_states}"
                )
            read_data = 0 if write else int(data_value)
            return read_data, bool(int(error_value))

    def _filler(self) -> int:
        return self.rng.getrandbits(32) if self.rng else 0
