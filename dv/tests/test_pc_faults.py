"""Compressor cases that catch planted RTL faults."""

from __future__ import annotations

from pathlib import Path

import cocotb

from tb.pc_env import PcEnv
from tb.runner import SimConfig, run_test
from tests.cases import pc_data

MODULE = Path(__file__).stem
PC_WIDEST = SimConfig(build="pc", name="pc_row4095", parameters={"MAX_ROW_LEN": 4095})

# Rows of the second view end past column 2,048
WIDE_ROW_TAIL = 2100


@cocotb.test()
async def widest_rows_full_rate(dut):
    """Views of two rows at ROW_LEN MAX_ROW_LEN, every beat offered back to back."""
    env = PcEnv(dut)
    await env.start()
    await env.configure(enable=True, row_len=env.max_row_len)
    row_len = env.max_row_len
    env.log.info(f"faults: two views at ROW_LEN {row_len} with no input gaps")

    # Send a view of two whole rows, then one whose second row stops past the middle
    env.send_view(env.next_header(), pc_data.phantom(f"{env.seed}/wide_rows", 2 * row_len + 1, row_len), 0x5A5A0001)
    env.send_view(
        env.next_header(),
        pc_data.random_sides(f"{env.seed}/wide_tail", row_len + WIDE_ROW_TAIL, row_len),
        0x5A5A0002,
    )
    await env.finish()
    assert env.scoreboard.checked == 2


def test_widest_rows_full_rate():
    run_test(PC_WIDEST, MODULE, "widest_rows_full_rate", seed="pc_faults_widest_rows")
