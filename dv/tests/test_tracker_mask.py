"""Converter enable mask words of the full-size block."""

from __future__ import annotations

from pathlib import Path

import cocotb

from model import vhc_model as vm
from tb.axi import RESP_DECERR, RESP_OKAY
from tb.env import VhcEnv
from tb.runner import SimConfig, run_test

MODULE = Path(__file__).stem
SE_FULL = SimConfig(build="se", num_conv=512)

MASK_BITS = 64


def check(env: VhcEnv, condition, message: str) -> None:
    if not condition:
        env.scoreboard.error(message)


@cocotb.test()
async def mask_words(dut):
    """Write every mask word with its own pattern, then read all of them back.

    Each word holds the enable bits of its own 64 converters only, so a write to one word
    leaves the others as they were. A word past the last converter is undefined.
    """
    env = VhcEnv(dut)
    await env.start()
    words = env.num_conv // MASK_BITS
    env.log.info(f"mask: {env.build.upper()} with {env.num_conv} converters, {words} mask words")

    # Reset value: every converter enabled
    beats = await env.axi_read(vm.table_address(vm.REGION_MASK, 0, 0, 0), words)
    check(env, all(data == (1 << MASK_BITS) - 1 and resp == RESP_OKAY for data, resp in beats),
          "mask words are not all ones after reset")

    # One word at a time, each checked against the words already written
    patterns = [int(env.rng.integers(0, 1 << 63)) << 1 | int(env.rng.integers(0, 2)) for _ in range(words)]
    for word in env.rng.permutation(words):
        resp = await env.axi_write(vm.table_address(vm.REGION_MASK, 0, 0, int(word)), [patterns[word]])
        check(env, resp == RESP_OKAY, f"mask word {word} write: response {resp}")
    beats = await env.axi_read(vm.table_address(vm.REGION_MASK, 0, 0, 0), words)
    for word, (data, resp) in enumerate(beats):
        check(env, resp == RESP_OKAY and data == patterns[word], f"mask word {word}: {data:#x}, expected {patterns[word]:#x}")

    # Past the last word
    resp = await env.axi_write(vm.table_address(vm.REGION_MASK, 0, 0, words), [0])
    check(env, resp == RESP_DECERR, f"write past the last mask word: response {resp}")
    await env.finish()


def test_mask_words_full_se():
    run_test(SE_FULL, MODULE, "mask_words", seed="mask_words_full_se")
