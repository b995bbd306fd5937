"""Unit bench helpers."""

from __future__ import annotations

import hashlib
import os

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CLOCK_NS = 2
RESET_CYCLES = 3


def rng(salt: str) -> np.random.Generator:
    """Random generator named by the run's seed and a salt."""
    name = f"{os.environ['VHC_SEED_NAME']}/{salt}"
    return np.random.default_rng(int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little"))


async def start_bench(dut, inputs, reset_low_outputs) -> None:
    """Start the clock in reset with the inputs at 0, check the outputs stay low, then release reset."""
    for name in inputs:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    Clock(dut.clk, CLOCK_NS, unit="ns").start()

    # Hold reset for a few falling edges
    for _ in range(RESET_CYCLES):
        await FallingEdge(dut.clk)
        for name in reset_low_outputs:
            assert getattr(dut, name).value == 0, f"{name} is {getattr(dut, name).value} in reset"
    dut.rst_n.value = 1
