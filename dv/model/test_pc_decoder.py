"""Compressor decoder checks on the specification's worked examples."""

from __future__ import annotations

import pytest

from model import vhc_pc_decoder as dec

SHORT_FOUR = [0x5CA7100400000001, 0xD207F31360002000, 0x123456785F4F9CC3]
ESCAPE_LAST = [0x5CA7108000000002, 0x040007FFF8003E86, 0xC001000000000000, 0x00000000E7B4EA38]
EMPTY = [0x5CA7108000000003, 0xD800000000000000, 0x00000000B98C2314]
UNTERMINATED = [0x5CA7108000000004, 0xCE84048370008800, 0x000000002633004E]


def flipped(words, index, bit):
    words = list(words)
    words[index] ^= 1 << bit
    return words


def test_short_block():
    packet = dec.decode_packet(SHORT_FOUR)
    assert packet.header == 1
    assert packet.row_len == 4
    assert packet.samples.tolist() == [5, 7, 6, 6]
    assert packet.trailer == 0x12345678
    assert not packet.unterminated and not packet.overlong
    assert packet.count == 4
    assert packet.options == [1]
    assert packet.short_count == 4
    assert packet.mapped == [10, 4, 1, 0]
    assert packet.same_bits == [1]
    assert packet.escapes == []
    assert dec.choice_problems(packet) == []


def test_escape_on_last_sample():
    packet = dec.decode_packet(ESCAPE_LAST)
    assert packet.header == 2
    assert packet.row_len == 128
    assert packet.samples.tolist() == [0] * 15 + [1000]
    assert packet.trailer == 0
    assert not packet.unterminated
    assert packet.options == [0]
    assert packet.short_count == 0
    assert packet.escapes == [15]
    assert dec.choice_problems(packet) == []


def test_empty_view():
    packet = dec.decode_packet(EMPTY)
    assert packet.header == 3
    assert packet.samples.size == 0
    assert packet.count == 0
    assert packet.options == []
    assert packet.payload_bits == 23


def test_unterminated_view():
    packet = dec.decode_packet(UNTERMINATED)
    assert packet.header == 4
    assert packet.samples.tolist() == [0] * 16 + [0x20000000]
    assert packet.trailer == 0
    assert packet.unterminated and not packet.overlong
    assert packet.count == 17
    assert packet.options == [dec.OPT_ZERO, 0]
    assert packet.short_count == 1
    assert packet.same_bits == [None, 0]
    assert dec.choice_problems(packet) == []


def test_negative_values_and_rows():
    # Build a view of -1, -1, -2, -3 over rows of 2, so the column-0 and MED rules apply
    bits = "11010" + "0100" + "00000" + "1" + "10" + "0" + "10" + "10" + "11011" + "0" + "0" + f"{4:016b}"
    payload = int(bits.ljust(64, "0"), 2)
    words = dec.seal([0x5CA7100200000009, payload, 0])
    packet = dec.decode_packet(words)
    assert packet.row_len == 2
    assert packet.mapped == [1, 0, 1, 1]
    assert packet.samples.tolist() == [0xFFFFFF, 0xFFFFFF, 0xFFFFFE, 0xFFFFFD]
    assert dec.choice_problems(packet) == []


def test_rice_23_is_accepted():
    # Build a one-sample view coded with Rice 23, which no encoder chooses but a decoder takes
    bits = "11010" + "0001" + "10111" + "1" + "0" + f"{5:023b}" + "11011" + "0" + "0" + f"{1:016b}"
    payload = int(bits.ljust(64, "0"), 2)
    packet = dec.decode_packet(dec.seal([0x5CA7108000000005, payload, 7 << 32]))
    assert packet.options == [23]
    assert packet.mapped == [5]
    assert packet.samples.tolist() == [0xFFFFFD]
    assert dec.choice_problems(packet) == ["block 0: RICE23, expected RICE1"]


@pytest.mark.parametrize("words", [SHORT_FOUR, ESCAPE_LAST, EMPTY, UNTERMINATED])
def test_every_flipped_bit_fails(words):
    for index in range(len(words)):
        for bit in range(64):
            with pytest.raises(dec.DecodeError):
                dec.decode_packet(flipped(words, index, bit))


@pytest.mark.parametrize(
    "words, message",
    [
        (dec.seal([0x5CA6108000000003, 0xD800000000000000, 0]), "sync"),
        (dec.seal([0x5CA7208000000003, 0xD800000000000000, 0]), "version"),
        (dec.seal([0x5CA7100100000003, 0xD800000000000000, 0]), "row length"),
        (dec.seal([0x5CA7108000000003, 0xE000000000000000, 0]), "option code 28"),
        (dec.seal([0x5CA7108000000003, 0xD000000000000000, 0]), "SHORT count of 0"),
        (dec.seal([0x5CA7108000000003, 0xD0FD000000000000, 0]), "short block with option"),
        (dec.seal([0x5CA7108000000003, 0xD800400000000000, 0]), "SAMPLES says"),
        (dec.seal([0x5CA7108000000003, 0xD800000000000000, 0, 0]), "payload words"),
        (dec.seal([0x5CA7108000000003, 0xD800000000000001, 0]), "padding"),
        (dec.seal([0x5CA7108000000003, 0xDC00000000000000, 0x1 << 32]), "trailer word"),
        (dec.seal([0x5CA7108000000003, 0x0000000000000000, 0]), "payload ends"),
        ([0x5CA7108000000003, 0x00000000B98C2314], "at least 3"),
    ],
)
def test_format_errors(words, message):
    with pytest.raises(dec.DecodeError, match=message):
        dec.decode_packet(words)


def test_choice_problems_reports_a_worse_option():
    packet = dec.decode_packet(SHORT_FOUR)
    packet.options = [2]
    assert dec.choice_problems(packet) == ["block 0: RICE2, expected RICE1"]
    assert dec.choice_problems(dec.decode_packet(SHORT_FOUR), force_raw=True) == ["block 0: RICE1, expected RAW"]
