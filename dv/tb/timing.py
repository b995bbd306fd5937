"""Cycle-exact monitors and drivers."""

from __future__ import annotations

from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

APB_SETUP_TO_DONE = 2


def _high(handle) -> bool:
    value = handle.value
    return value.is_resolvable and bool(int(value))


async def cycle_now(env) -> int:
    """Stand in the middle of a cycle and return its number (the env's count of rising edges)."""
    await FallingEdge(env.dut.clk)
    return env.cycle


async def until_cycle(env, cycle: int) -> None:
    """Return just after the rising edge that starts the given cycle."""
    now = await cycle_now(env)
    assert cycle > now, f"cycle {cycle} has already begun (now {now})"
    for _ in range(cycle - now):
        await RisingEdge(env.dut.clk)


class ApbMonitor:
    """Records the cycle of every completed APB transfer as (cycle, write, address, data)."""

    def __init__(self, env):
        self.env = env
        self.transfers = []
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self) -> None:
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if _high(dut.psel) and _high(dut.penable) and _high(dut.pready):
                write = _high(dut.pwrite)
                data = int(dut.pwdata.value) if write else int(dut.prdata.value)
                self.transfers.append((self.env.cycle, write, int(dut.paddr.value), data))

    def last_write(self, addr: int) -> int | None:
        """Cycle in which the last write to addr completed."""
        for cycle, write, address, _ in reversed(self.transfers):
            if write and address == addr:
                return cycle
        return None

    def stop(self) -> None:
        self.task.cancel()


async def apb_write_completing_in(env, cycle: int, addr: int, data: int) -> None:
    """Write a register so that the transfer completes in the given cycle.

    The block takes exactly one wait state, so the setup phase is two cycles earlier. The
    block model sees the write once it has completed.
    """
    await until_cycle(env, cycle - APB_SETUP_TO_DONE)
    error = await env.apb.write(addr, data, now=True)
    expected = env.model.apb_write(addr, data)
    if error != expected:
        env.scoreboard.error(f"APB write {addr:#05x}: pslverr {error}, expected {expected}")


@dataclass
class ReadTiming:
    """Cycles of one AXI read burst on the table port."""

    ar_valid: int
    ar_accepted: int | None = None
    first_r: int | None = None
    last_r: int | None = None

    @property
    def wait(self) -> int | None:
        """Cycles from ARVALID to the first RVALID."""
        return None if self.first_r is None else self.first_r - self.ar_valid

    @property
    def wait_after_accept(self) -> int | None:
        """Cycles from the AR handshake to the first RVALID."""
        if self.first_r is None or self.ar_accepted is None:
            return None
        return self.first_r - self.ar_accepted


class AxiReadMonitor:
    """Passive monitor of the AR and R channels: one ReadTiming per burst, in order."""

    def __init__(self, env):
        self.env = env
        self.bursts = []
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self) -> None:
        dut = self.env.dut
        current = None
        waiting = []
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            cycle = self.env.cycle

            # Address channel
            if _high(dut.s_axi_arvalid):
                if current is None:
                    current = ReadTiming(ar_valid=cycle)
                if _high(dut.s_axi_arready):
                    current.ar_accepted = cycle
                    self.bursts.append(current)
                    waiting.append(current)
                    current = None

            # Data channel
            if waiting and _high(dut.s_axi_rvalid):
                burst = waiting[0]
                if burst.first_r is None:
                    burst.first_r = cycle
                if _high(dut.s_axi_rready) and _high(dut.s_axi_rlast):
                    burst.last_r = cycle
                    waiting.pop(0)

    def stop(self) -> None:
        self.task.cancel()
