"""Projection compressor model checks."""

from __future__ import annotations

import sys
import time
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import vhc_pc_model as pm  # noqa: E402
from tests.cases import pc_data  # noqa: E402

ROW_LENS = (2, 3, 128, 256, 4095)
VIEW_LENS = (0, 1, 15, 16, 17, 32768)


def log(message: str) -> None:
    print(f"pc model: {message}", flush=True)


def bitwise_crc32(data: bytes) -> int:
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def rice_length(mapped: int, k: int) -> int:
    quotient = mapped >> k
    return quotient + 1 + k if quotient < 16 else 40


def rice_bits(mapped: int, k: int) -> str:
    quotient = mapped >> k
    if quotient >= 16:
        return "1" * 16 + format(mapped, "024b")
    low = format(mapped & ((1 << k) - 1), f"0{k}b") if k else ""
    return "1" * quotient + "0" + low


def reference_mapped(words: list[int], row_len: int) -> list[int]:
    """Mapped residuals, one sample at a time."""
    values = []
    for word in words:
        value = word & 0xFFFFFF
        values.append(value - (1 << 24) if value & 0x800000 else value)
    mapped = []
    for index, value in enumerate(values):
        row, column = divmod(index, row_len)
        if index == 0:
            predicted = 0
        elif row == 0:
            predicted = values[index - 1]
        elif column == 0:
            predicted = values[index - row_len]
        else:
            west, north = values[index - 1], values[index - row_len]
            north_west = values[index - row_len - 1]
            if north_west >= max(west, north):
                predicted = min(west, north)
            elif north_west <= min(west, north):
                predicted = max(west, north)
            else:
                predicted = west + north - north_west
        residual = (value - predicted) % (1 << 24)
        if residual >= 1 << 23:
            residual -= 1 << 24
        mapped.append(2 * residual if residual >= 0 else -2 * residual - 1)
    return mapped


def reference_option(mapped: list[int], same: list[bool], force_raw: bool) -> int:
    """Choose a block's option by trying every one in code order."""
    if force_raw:
        return 24
    if all(value == 0 for value in mapped) and all(same):
        return 25
    best_option, best_cost = None, None
    for option in range(25):
        if option < 24:
            cost = sum(rice_length(value, option) for value in mapped)
        else:
            cost = 24 * len(mapped)
        if best_cost is None or cost < best_cost:
            best_option, best_cost = option, cost
    return best_option


def reference_packet(
    header, samples, row_len, force_raw=False, trailer=None, overlong=False
) -> tuple[list[int], list[int]]:
    """Packet words and block options built as a string of bits."""
    words = [int(word) & 0xFFFFFFFF for word in samples]
    mapped = reference_mapped(words, row_len)
    sides = [word >> 24 for word in words]
    same = [side == (sides[index - 1] if index else 0) for index, side in enumerate(sides)]
    bits = []
    options = []
    for start in range(0, len(words), 16):
        stop = min(start + 16, len(words))
        option = reference_option(mapped[start:stop], same[start:stop], force_raw)
        options.append(option)
        if stop - start < 16:
            bits.append("11010" + format(stop - start, "04b"))
        bits.append(format(option, "05b"))
        if option == 25:
            continue
        block_same = all(same[start:stop])
        bits.append("1" if block_same else "0")
        for index in range(start, stop):
            if option < 24:
                bits.append(rice_bits(mapped[index], option))
            else:
                bits.append(format(mapped[index], "024b"))
            if not block_same:
                bits.append("0" if same[index] else "1" + format(sides[index], "08b"))
    bits.append("11011" + ("1" if trailer is None else "0") + ("1" if overlong else "0"))
    bits.append(format(len(words), "016b"))
    stream = "".join(bits)
    stream += "0" * (-len(stream) % 64)
    payload = [int(stream[start : start + 64], 2) for start in range(0, len(stream), 64)]
    head = (0x5CA7 << 48) | (1 << 44) | (row_len << 32) | header
    trailer_word = trailer or 0
    data = b"".join(word.to_bytes(8, "little") for word in [head, *payload])
    crc = bitwise_crc32(data + trailer_word.to_bytes(4, "little"))
    return [head, *payload, (trailer_word << 32) | crc], options


def hex_words(words) -> list[str]:
    return [f"{word:016X}" for word in words]


# Worked examples


WORKED = [
    (
        "rice tie in a short block",
        dict(header=1, samples=[5, 7, 6, 6], row_len=4, trailer=0x12345678),
        ["5CA7100400000001", "D207F31360002000", "123456785F4F9CC3"],
    ),
    (
        "escape in rice 0",
        dict(header=2, samples=[0] * 15 + [1000], row_len=128, trailer=0),
        ["5CA7108000000002", "040007FFF8003E86", "C001000000000000", "00000000E7B4EA38"],
    ),
    (
        "empty view",
        dict(header=3, samples=[], row_len=128, trailer=0),
        ["5CA7108000000003", "D800000000000000", "00000000B98C2314"],
    ),
    (
        "zero block and side change, unterminated",
        dict(header=4, samples=[0] * 16 + [0x20 << 24], row_len=128, trailer=None),
        ["5CA7108000000004", "CE84048370008800", "000000002633004E"],
    ),
]


@pytest.mark.parametrize("title,view,expected", WORKED, ids=[case[0] for case in WORKED])
def test_worked_example(title, view, expected):
    log(f"worked example: {title}")
    assert hex_words(pm.encode_view(**view)) == expected
    reference, _ = reference_packet(**view)
    assert hex_words(reference) == expected


def test_worked_example_options():
    stats = pm.view_stats(1, [5, 7, 6, 6], 4, trailer=0x12345678)
    assert list(stats.options) == [1]
    assert list(stats.costs[0, :3]) == [19, 15, 15]
    stats = pm.view_stats(4, [0] * 16 + [0x20 << 24], 128)
    assert list(stats.options) == [pm.OPTION_ZERO, 0]
    assert (stats.zero_blocks, stats.rice_blocks, stats.raw_blocks, stats.escapes) == (1, 1, 0, 0)


# Bounds


@pytest.mark.parametrize("row_len", (2, 128, 4095))
def test_bounds_on_white_noise(row_len):
    for count in (1, 15, 16, 17, 1000, 32768):
        words = pc_data.white_noise(f"bounds/{row_len}/{count}", count, row_len)
        stats = pm.view_stats(7, words, row_len, trailer=9)
        full = stats.block_sizes == 16
        log(
            f"white noise, ROW_LEN {row_len}, {count} samples: {len(stats.words)} words, "
            f"largest block {stats.block_bits.max()} bits, "
            f"largest sample {stats.sample_bits.max()} bits"
        )
        assert stats.block_bits[full].max(initial=0) <= pm.MAX_BLOCK_BITS
        assert stats.block_bits[~full].max(initial=0) <= pm.MAX_SHORT_BLOCK_BITS
        assert stats.sample_bits.max() <= pm.MAX_SAMPLE_BITS
        assert stats.stream_bits <= 64 * count + pm.END_BITS
        assert len(stats.words) <= count + 3


def test_bounds_reached_by_raw_with_side_changes():
    words = pc_data.pack([0, 1 << 22] * 8, [1, 2] * 8)
    stats = pm.view_stats(0, words, 128, force_raw=True)
    assert list(stats.options) == [pm.OPTION_RAW]
    assert stats.block_bits[0] == pm.MAX_BLOCK_BITS
    short = pm.view_stats(0, words[:15], 128, force_raw=True)
    assert short.block_bits[0] == pm.MAX_SHORT_BLOCK_BITS


def test_worst_sample_is_64_bits():
    # Put an escape with a side change on the first sample of a short block
    residuals = [1 << 21] + [0] * 14
    values = pc_data.values_from_residuals(residuals, 128)
    words = pc_data.pack(values, [5] + [5] * 14)
    stats = pm.view_stats(0, words, 128)
    assert stats.options[0] < pm.NUM_RICE
    assert stats.escapes == 1
    assert stats.sample_bits[0] == pm.MAX_SAMPLE_BITS


# Choice of option


def view_of_mapped(mapped: list[int], sides=0) -> np.ndarray:
    """Samples in row 0 whose mapped residuals are the given ones."""
    residuals = [value // 2 if value % 2 == 0 else -(value + 1) // 2 for value in mapped]
    return pc_data.pack(pc_data.values_from_residuals(residuals, 4095), sides)


def test_rice_wins_a_tie_with_raw():
    # Rice 21, 22 and 23 code every m in [2^22, 3 x 2^21) in 24 bits, the same as RAW
    mapped = [(1 << 22) + 12345 * index for index in range(16)]
    stats = pm.view_stats(0, view_of_mapped(mapped), 4095)
    assert stats.costs[0, 21:].tolist() == [384] * 4
    assert stats.costs[0, :21].min() > 384
    assert list(stats.options) == [21]


def test_raw_only_when_cheaper_than_every_rice():
    mapped = [(1 << 23) + 23456 * index for index in range(16)]
    stats = pm.view_stats(0, view_of_mapped(mapped), 4095)
    assert stats.costs[0, :24].min() > stats.costs[0, pm.OPTION_RAW]
    assert list(stats.options) == [pm.OPTION_RAW]
    assert stats.raw_blocks == 1


def test_lowest_rice_code_wins_a_tie():
    # Rice 0 and Rice 1 both cost 36 bits, because m = 0 favours Rice 0 by as much as m = 3
    # favours Rice 1
    mapped = [0] * 4 + [3] * 4 + [1] * 8
    stats = pm.view_stats(0, view_of_mapped(mapped), 4095)
    assert stats.costs[0, 0] == stats.costs[0, 1]
    assert list(stats.options) == [0]


def test_zero_needs_unchanged_sides():
    words = pc_data.pack([0] * 16, [0] * 15 + [3])
    assert list(pm.view_stats(0, words, 128).options) == [0]
    words = pc_data.pack([0] * 32, [3] * 32)
    assert list(pm.view_stats(0, words, 128).options) == [0, pm.OPTION_ZERO]


def test_force_raw_beats_zero():
    stats = pm.view_stats(0, [0] * 20, 128, force_raw=True)
    assert list(stats.options) == [pm.OPTION_RAW, pm.OPTION_RAW]
    assert stats.zero_blocks == 0 and stats.raw_blocks == 2


def test_every_option_but_rice_23_is_reachable():
    # Rice k and Rice k + 1 tie on m = 2^(k + 1) - 1, and every other option costs more
    seen = set()
    for k in range(23):
        mapped = [(1 << (k + 1)) - 1] * 16
        options = pm.view_stats(0, view_of_mapped(mapped), 4095).options.tolist()
        assert options == [k]
        seen.update(options)
    seen.update(pm.view_stats(0, [0] * 16, 128).options.tolist())
    seen.update(pm.view_stats(0, view_of_mapped([1 << 23] * 16), 4095).options.tolist())
    assert seen == set(range(26)) - {23}


def test_rice_23_is_never_chosen():
    # Rice 23 costs at least 24 bits a sample. A block with every m below 2^23 costs no more
    # with Rice 22, and a block with any m above costs more than RAW.
    mapped = np.arange(1 << 24, dtype=np.int64)
    rice_22 = np.where(mapped >> 22 < 16, (mapped >> 22) + 23, 40)
    rice_23 = (mapped >> 23) + 24
    below = mapped < 1 << 23
    assert np.all(rice_23 >= 24)
    assert np.all(rice_22[below] <= rice_23[below])
    assert np.all(rice_23[~below] > 24)
    words = pc_data.white_noise("rice 23", 32768)
    assert pm.OPTION_RAW - 1 not in pm.view_stats(0, words, 128).options


def test_escapes_land_on_the_chosen_positions():
    for position in range(16):
        words = pc_data.escapes(f"escape/{position}", 160, 128, positions=(position,))
        stats = pm.view_stats(0, words, 128)
        mapped = reference_mapped([int(word) for word in words], 128)
        escaped = [
            index
            for index, value in enumerate(mapped)
            if stats.options[index // 16] < 24 and value >> stats.options[index // 16] >= 16
        ]
        assert escaped == list(range(position, 160, 16))
        assert stats.escapes == 10


# Brute force against the vectorized encoder


SMALL_CASES = [
    (name, row_len, count)
    for name in pc_data.DATA_CLASSES
    for row_len in (2, 3, 5, 16, 128)
    for count in (0, 1, 15, 16, 17, 33, 250)
]


@pytest.mark.parametrize("name,row_len,count", SMALL_CASES)
def test_brute_force_agrees(name, row_len, count):
    words = pc_data.DATA_CLASSES[name](f"brute/{name}/{row_len}/{count}", count, row_len)
    for force_raw in (False, True):
        stats = pm.view_stats(11, words, row_len, force_raw=force_raw, trailer=0xCAFE)
        expected, options = reference_packet(11, words, row_len, force_raw, 0xCAFE)
        assert stats.options.tolist() == options
        assert hex_words(stats.words) == hex_words(expected)


def test_brute_force_agrees_on_random_small_data():
    rng = pc_data.rng_for("brute/random")
    for trial in range(300):
        count = int(rng.integers(0, 70))
        row_len = int(rng.integers(1, 20))
        spread = 1 << int(rng.integers(0, 25))
        values = rng.integers(-spread, spread, count)
        sides = np.where(rng.random(count) < rng.random(), rng.integers(0, 4, count), 0)
        words = pc_data.pack(values, sides)
        trailer = None if trial % 3 == 0 else int(rng.integers(0, 1 << 32))
        force_raw = trial % 7 == 0
        stats = pm.view_stats(trial, words, row_len, force_raw=force_raw, trailer=trailer)
        expected, options = reference_packet(trial, words, row_len, force_raw, trailer)
        assert stats.options.tolist() == options, f"trial {trial}"
        assert stats.words == expected, f"trial {trial}"
    log("300 random small views agree with the brute-force encoder")


def test_full_view_agrees_and_is_fast():
    words = pc_data.phantom("brute/full", 32768, 128)
    start = time.perf_counter()
    stats = pm.view_stats(1, words, 128, trailer=2)
    elapsed = time.perf_counter() - start
    log(f"32,768-sample phantom view encoded in {elapsed * 1000:.0f} ms")
    expected, options = reference_packet(1, words, 128, trailer=2)
    assert stats.options.tolist() == options
    assert stats.words == expected
    assert elapsed < 1.0


def test_overlong_status():
    words = pc_data.flat("overlong", pm.MAX_SAMPLES, 128)
    stats = pm.view_stats(5, words, 128, overlong=True)
    expected, _ = reference_packet(5, words, 128, overlong=True)
    assert stats.words == expected
    with pytest.raises(ValueError):
        pm.view_stats(5, np.zeros(pm.MAX_SAMPLES + 1, np.uint32), 128)
    with pytest.raises(ValueError):
        pm.view_stats(5, [], 128, trailer=1, overlong=True)


# Stream model


def enabled_model(**config) -> pm.PcStreamModel:
    model = pm.PcStreamModel(**config)
    model.set_config(enable=True)
    return model


def test_stream_normal_views():
    model = enabled_model()
    first = pc_data.phantom("stream/a", 300, 128)
    second = pc_data.dark("stream/b", 40, 128)
    model.view_beats(0x10, first, 0x11)
    model.set_config(row_len=64, force_raw=True)
    model.view_beats(0x20, second, 0x21)
    assert model.packets == [
        pm.encode_view(0x10, first, 128, trailer=0x11),
        pm.encode_view(0x20, second, 64, force_raw=True, trailer=0x21),
    ]
    counts = model.counts()
    assert counts[pm.EVENT_VIEW_IN] == 2 and counts[pm.EVENT_PACKET_OUT] == 2
    assert counts[pm.EVENT_SAMPLE_IN] == 340
    assert counts[pm.EVENT_WORD_OUT] == sum(len(packet) for packet in model.packets)
    assert counts[pm.EVENT_BLOCK_RAW] == 3
    assert counts[pm.EVENT_BLOCK_RICE] + counts[pm.EVENT_BLOCK_ZERO] == 19


def test_stream_header_closes_view_and_orphans():
    model = enabled_model()
    model.beat(0x5, 0, 1)
    model.beat(0x6, 0, 0)
    model.view_beats(0x1, [1, 2, 3], trailer=None)
    model.view_beats(0x2, [4], trailer=0x77)
    model.beat(0x8, 0, 0)
    assert model.packets == [
        pm.encode_view(0x1, [1, 2, 3], 128),
        pm.encode_view(0x2, [4], 128, trailer=0x77),
    ]
    counts = model.counts()
    assert counts[pm.EVENT_NO_TRAILER] == 1
    assert counts[pm.EVENT_ORPHAN] == 3
    assert counts[pm.EVENT_VIEW_IN] == counts[pm.EVENT_PACKET_OUT] + counts[pm.EVENT_VIEW_DROPPED]


def test_stream_dropped_views():
    model = pm.PcStreamModel()
    model.view_beats(0x1, [1, 2, 3], trailer=0)
    model.view_beats(0x2, [1, 2], trailer=None)
    model.set_config(enable=True)
    assert model.dropping
    model.beat(0x3, 0, 0)
    model.view_beats(0x5, [9], trailer=None)
    model.beat(0x6, 1, 0)
    assert model.dropping is False and model.view_open
    assert model.packets == [pm.encode_view(0x5, [9], 128)]
    counts = model.counts()
    assert counts[pm.EVENT_VIEW_IN] == 4
    assert counts[pm.EVENT_VIEW_DROPPED] == 2
    assert counts[pm.EVENT_NO_TRAILER] == 2
    assert counts[pm.EVENT_SAMPLE_IN] == 1
    assert counts[pm.EVENT_ORPHAN] == 0


def test_stream_sample_limit():
    model = enabled_model()
    words = pc_data.flat("stream/limit", pm.MAX_SAMPLES + 1, 128)
    model.view_beats(0x9, words, trailer=0x1)
    model.set_config(enable=False)
    model.view_beats(0xA, words, trailer=None)
    assert len(model.packets) == 1
    assert model.packets[0] == pm.encode_view(0x9, words[: pm.MAX_SAMPLES], 128, overlong=True)
    counts = model.counts()
    assert counts[pm.EVENT_LONG] == 2
    assert counts[pm.EVENT_ORPHAN] == 3
    assert counts[pm.EVENT_NO_TRAILER] == 0
    assert counts[pm.EVENT_SAMPLE_IN] == pm.MAX_SAMPLES
    assert not model.view_open


def test_stream_row_len_refusal_and_saturation():
    model = enabled_model(count_width=8, max_row_len=256)
    assert model.set_config(row_len=257) is False
    assert model.set_config(row_len=1) is False
    assert model.row_len == pm.ROW_LEN_RESET
    assert model.set_config(row_len=256)
    model.view_beats(0x1, np.zeros(600, np.uint32), trailer=0)
    counts = model.counts()
    assert counts[pm.EVENT_SAMPLE_IN] == 255
    assert model.totals[pm.EVENT_SAMPLE_IN] == 600
    assert counts[pm.EVENT_BLOCK_ZERO] == 38
    assert model.counts(width=32)[pm.EVENT_SAMPLE_IN] == 600
    assert model.irq_status == (
        (1 << pm.EVENT_VIEW_IN)
        | (1 << pm.EVENT_PACKET_OUT)
        | (1 << pm.EVENT_SAMPLE_IN)
        | (1 << pm.EVENT_WORD_OUT)
        | (1 << pm.EVENT_BLOCK_ZERO)
    )


def test_stream_reset_closes_view_without_packet():
    model = enabled_model()
    model.view_beats(0x1, [1, 2], trailer=None)
    model.reset()
    assert not model.view_open and model.packets == [] and model.counts() == [0] * pm.NUM_EVENTS
    model.beat(0x3, 0, 1)
    model.view_beats(0x2, [1], trailer=0)
    assert model.packets == []
    assert model.counts()[pm.EVENT_VIEW_DROPPED] == 1


# Round trip through the decoder


def load_decoder():
    # Fail rather than skip when the decoder is missing, because a check that cannot run fails
    from model import vhc_pc_decoder

    return vhc_pc_decoder


ROUND_TRIP_CASES = [
    (name, row_len, count)
    for name in pc_data.DATA_CLASSES
    for row_len in ROW_LENS
    for count in VIEW_LENS
]


@pytest.mark.parametrize("name,row_len,count", ROUND_TRIP_CASES)
def test_round_trip(name, row_len, count):
    decoder = load_decoder()
    words = pc_data.DATA_CLASSES[name](f"round/{name}/{row_len}/{count}", count, row_len)
    for trailer in (0x13579BDF, None):
        packet = pm.encode_view(0xABCD0000 | count, words, row_len, trailer=trailer)
        decoded = decoder.decode_packet(packet)
        assert decoded.header == 0xABCD0000 | count
        assert decoded.row_len == row_len
        assert np.array_equal(np.asarray(decoded.samples, dtype=np.int64), words.astype(np.int64))
        assert decoded.count == count
        assert decoded.trailer == (trailer or 0)
        assert decoded.unterminated == (trailer is None)
        assert not decoded.overlong


def test_round_trip_overlong_and_force_raw():
    decoder = load_decoder()
    words = pc_data.random_sides("round/overlong", pm.MAX_SAMPLES, 256)
    decoded = decoder.decode_packet(pm.encode_view(1, words, 256, overlong=True))
    assert decoded.overlong and decoded.unterminated and decoded.count == pm.MAX_SAMPLES
    assert np.array_equal(np.asarray(decoded.samples, dtype=np.int64), words.astype(np.int64))
    words = pc_data.phantom("round/raw", 100, 3)
    decoded = decoder.decode_packet(pm.encode_view(2, words, 3, force_raw=True, trailer=4))
    assert np.array_equal(np.asarray(decoded.samples, dtype=np.int64), words.astype(np.int64))


FLIP_CASES = {
    "empty": ([], 128, 0),
    "short phantom": (pc_data.sparse_sides("flip/phantom", 40, 16), 16, 0x1234),
    "unterminated white noise": (pc_data.white_noise("flip/noise", 20, 3), 3, None),
}


@pytest.mark.parametrize("case", FLIP_CASES, ids=list(FLIP_CASES))
def test_every_flipped_bit_is_detected(case):
    decoder = load_decoder()
    words, row_len, trailer = FLIP_CASES[case]
    packet = pm.encode_view(0x0F0F, words, row_len, trailer=trailer)
    decoder.decode_packet(packet)
    undetected = []
    for word_index in range(len(packet)):
        for bit in range(64):
            damaged = list(packet)
            damaged[word_index] ^= 1 << bit
            try:
                decoder.decode_packet(damaged)
            except decoder.DecodeError:
                continue
            undetected.append((word_index, bit))
    log(f"{case}: {64 * len(packet)} flipped bits tried, {len(undetected)} undetected")
    assert undetected == []


# Measured bits per sample


def test_bits_per_sample_of_each_class():
    for name, generate in pc_data.DATA_CLASSES.items():
        words = generate(f"measure/{name}", 32768, 128)
        stats = pm.view_stats(0, words, 128, trailer=0)
        stream = stats.stream_bits / len(words)
        packet = 64 * len(stats.words) / len(words)
        log(f"{name}: {stream:.3f} payload bits a sample, {packet:.3f} packet bits a sample")
        assert packet <= 64 * (len(words) + 3) / len(words)
