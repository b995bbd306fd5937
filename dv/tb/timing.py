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


class AcceptedLimitSource:
    """Drives s_axis itself, offering a beat only while the accepted beats keep the link limit.

    A schedule fixed in advance bunches its beats after backpressure and can then break
    the limit, so this source decides each offer from the beats accepted so far. In paced
    mode it also keeps to a mean rate, and in greedy mode it offers whenever the limit
    allows. The env's own source must have nothing queued while this one runs.
    """

    def __init__(self, env, burst: float = 185.0, rate: float = 0.82):
        self.env = env
        self.dut = env.dut
        self.limit_burst_100 = int(round(100 * burst))
        self.limit_rate_100 = int(round(100 * rate))
        self.data = []
        self.user = []
        self.last = []
        self.position = 0
        self.accept_cycles = []
        self.ready_low_cycles = []
        self.pace = None
        self.credit = 0.0
        self.level = None
        self.task = None

    def send(self, beats) -> list:
        """Queue beats and give them to the model and the scoreboard, as the env's send does."""
        env = self.env
        views = env.model.ingest(beats)
        env.scoreboard.expect(views)
        env.out_order.extend(view.index for view in views if not view.dropped)
        self.data.extend(int(word) for word in beats.data)
        self.user.extend(int(bit) for bit in beats.user)
        self.last.extend(int(bit) for bit in beats.last)
        return views

    @property
    def pending(self) -> int:
        return len(self.data) - self.position

    def paced(self, rate: float) -> None:
        self.pace = rate
        self.credit = 0.0

    def greedy(self) -> None:
        self.pace = None

    def start(self) -> None:
        self.task = cocotb.start_soon(self._run())

    def stop(self) -> None:
        self.task.cancel()
        self.dut.s_axis_tvalid.value = 0

    async def _run(self) -> None:
        dut = self.dut
        valid = 0

        # Count cycles here, since the env's count may step before or after this coroutine wakes
        cycle = await cycle_now(self.env)
        while True:
            await RisingEdge(dut.clk)
            cycle += 1

            # Handshake of the cycle that just ended
            ready = _high(dut.s_axis_tready)
            if valid and ready:
                self.accept_cycles.append(cycle - 1)
                self.position += 1
            if not ready:
                self.ready_low_cycles.append(cycle - 1)
            delivered = len(self.accept_cycles)

            # Lowest 100 A(s) - 82 s over the past, the same bookkeeping as the link model
            previous = 100 * delivered - self.limit_rate_100 * (cycle - 1)
            if self.level is None or previous < self.level:
                self.level = previous
            if self.pace is not None:
                self.credit = min(self.credit + self.pace, 1.0)

            # A beat already offered stays offered until it is taken
            if valid and not ready:
                continue
            allowed = 100 * (delivered + 1) - self.limit_rate_100 * cycle <= self.limit_burst_100 + self.level
            wanted = self.pace is None or self.credit >= 1.0
            if self.position < len(self.data) and allowed and wanted:
                dut.s_axis_tdata.value = self.data[self.position]
                dut.s_axis_tuser.value = self.user[self.position]
                dut.s_axis_tlast.value = self.last[self.position]
                dut.s_axis_tvalid.value = 1
                valid = 1
                if self.pace is not None:
                    self.credit -= 1.0
            elif valid:
                dut.s_axis_tvalid.value = 0
                valid = 0
