"""Watches shared by the gate-level checks."""

from __future__ import annotations

import time

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

BEFORE_RESET = "before reset"
HEARTBEAT_CYCLES = 500


class OutputWatch:
    """Samples the outputs at each falling edge and records unknown and unexpected values."""

    def __init__(self, dut, control_outputs, payload_outputs):
        self.dut = dut
        self.log = dut._log
        self.control_outputs = tuple(control_outputs)
        names = dict.fromkeys(self.control_outputs + tuple(payload_outputs))
        self.handles = {name: getattr(dut, name) for name in names}
        self.phase = BEFORE_RESET
        self.expect_zero = ()
        self.samples = {}
        self.unknown = {}
        self.value_errors = []
        self.first_high = {}

    def start(self) -> None:
        cocotb.start_soon(self._run())

    def set_phase(self, phase: str, expect_zero=()) -> None:
        self.phase = phase
        self.expect_zero = expect_zero

    async def _run(self) -> None:
        cycle = 0
        while True:
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            phase = self.phase
            self.samples[phase] = self.samples.get(phase, 0) + 1
            for name, handle in self.handles.items():
                value = handle.value
                if not value.is_resolvable:
                    key = (phase, name)
                    if name in self.control_outputs and not self.unknown.get(key) and phase != BEFORE_RESET:
                        self.log.info(f"gl: {phase}: {name} is {value} at cycle {cycle}")
                    self.unknown[key] = self.unknown.get(key, 0) + 1
                    continue
                number = int(value)
                if name in self.expect_zero and number != 0:
                    self.value_errors.append(f"{phase}, cycle {cycle}: {name} is {number:#x}, expected 0")
                if number and (phase, name) not in self.first_high:
                    self.first_high[(phase, name)] = self.samples[phase] - 1
            cycle += 1

    def unknown_names(self, phase: str, names) -> list[str]:
        return [name for name in names if self.unknown.get((phase, name), 0)]

    def report(self, log, phase: str, names, label: str) -> list[str]:
        """Log the outputs with unknown samples in one phase and return the problems."""
        samples = self.samples.get(phase, 0)
        bad = self.unknown_names(phase, names)
        if not bad:
            log.info(f"gl: {phase}: all {len(names)} {label} known in {samples} samples")
            return []
        parts = [f"{name} {self.unknown[(phase, name)]}/{samples}" for name in bad]
        log.info(f"gl: {phase}: {label} unknown in some samples: {', '.join(parts)}")
        return [f"{name} unknown ({phase})" for name in bad]


async def heartbeat(env, progress) -> None:
    """Log the cycle count and the progress text at a fixed interval, because gate-level runs are slow."""
    start = time.monotonic()
    while True:
        await ClockCycles(env.dut.clk, HEARTBEAT_CYCLES)
        env.log.info(f"gl: cycle {env.cycle}, {progress()}, {time.monotonic() - start:.0f} s")
