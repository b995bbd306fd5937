"""Projection compressor packet decoder."""

from __future__ import annotations

import zlib
from dataclasses import dataclass, field

import numpy as np

SYNC = 0x5CA7
VERSION = 1
MIN_ROW_LEN = 2
BLOCK_LEN = 16
VALUE_BITS = 24
VALUE_MASK = (1 << VALUE_BITS) - 1
SIDE_BITS = 8
OPTION_BITS = 5
COUNT_BITS = 4
SAMPLES_BITS = 16
ESCAPE_ONES = 16
ESCAPE_BITS = ESCAPE_ONES + VALUE_BITS
MAX_SAMPLES = (1 << SAMPLES_BITS) - 1

NUM_RICE = 24
OPT_RAW = 24
OPT_ZERO = 25
OPT_SHORT = 26
OPT_END = 27
OPTION_NAMES = {OPT_RAW: "RAW", OPT_ZERO: "ZERO", OPT_SHORT: "SHORT", OPT_END: "END"}


class DecodeError(ValueError):
    """A packet that breaks the packet or bitstream format."""


def option_name(code: int) -> str:
    return OPTION_NAMES.get(code, f"RICE{code}" if code < NUM_RICE else f"code {code}")


def packet_crc(header_word: int, payload, trailer: int) -> int:
    """CRC-32 of the header word, the payload words and the trailer field."""
    data = bytearray(int(header_word).to_bytes(8, "little"))
    for word in payload:
        data += int(word).to_bytes(8, "little")
    data += int(trailer).to_bytes(4, "little")
    return zlib.crc32(bytes(data))


def seal(words) -> list[int]:
    """Rewrite the CRC field of a packet so that it matches its other bits."""
    words = [int(word) for word in words]
    trailer = words[-1] >> 32
    words[-1] = (trailer << 32) | packet_crc(words[0], words[1:-1], trailer)
    return words


def signed(value: int) -> int:
    value &= VALUE_MASK
    return value - (1 << VALUE_BITS) if value >> (VALUE_BITS - 1) else value


def predict(values: list[int], index: int, row_len: int) -> int:
    """Prediction of sample index from the signed values before it."""
    if index == 0:
        return 0
    if index < row_len:
        return values[index - 1]
    if index % row_len == 0:
        return values[index - row_len]
    west = values[index - 1]
    north = values[index - row_len]
    north_west = values[index - row_len - 1]
    if north_west >= max(west, north):
        return min(west, north)
    if north_west <= min(west, north):
        return max(west, north)
    return west + north - north_west


def unmap(mapped: int) -> int:
    return -((mapped + 1) >> 1) if mapped & 1 else mapped >> 1


def rice_length(mapped: int, k: int) -> int:
    quotient = mapped >> k
    return ESCAPE_BITS if quotient >= ESCAPE_ONES else quotient + 1 + k


@dataclass
class DecodedPacket:
    header: int
    row_len: int
    samples: np.ndarray
    trailer: int
    unterminated: bool
    overlong: bool
    count: int
    options: list[int] = field(default_factory=list)
    short_count: int = 0
    escapes: list[int] = field(default_factory=list)
    mapped: list[int] = field(default_factory=list)
    same_bits: list[int | None] = field(default_factory=list)
    payload_bits: int = 0
    num_words: int = 0


class BitReader:
    """Reads fields most significant bit first from a string of '0' and '1'."""

    def __init__(self, bits: str):
        self.bits = bits
        self.position = 0

    def take(self, width: int, what: str) -> int:
        end = self.position + width
        if end > len(self.bits):
            raise DecodeError(f"payload ends inside {what} at bit {self.position}")
        value = int(self.bits[self.position : end], 2) if width else 0
        self.position = end
        return value

    def ones(self, limit: int, what: str) -> int:
        """Count one bits up to a zero (consumed) or up to limit ones (no zero follows)."""
        window = self.bits[self.position : self.position + limit]
        zero = window.find("0")
        if zero >= 0:
            self.position += zero + 1
            return zero
        if len(window) < limit:
            raise DecodeError(f"payload ends inside {what} at bit {self.position}")
        self.position += limit
        return limit


def _read_codeword(reader: BitReader, option: int) -> tuple[int, bool]:
    """One sample's mapped residual, and whether it was an escape."""
    if option == OPT_RAW:
        return reader.take(VALUE_BITS, "a RAW codeword"), False
    quotient = reader.ones(ESCAPE_ONES, "a unary prefix")
    if quotient == ESCAPE_ONES:
        return reader.take(VALUE_BITS, "an escape"), True
    mapped = (quotient << option) | reader.take(option, "a Rice remainder")
    if mapped > VALUE_MASK:
        raise DecodeError(f"Rice {option} codeword gives a residual of {mapped:#x}, past 24 bits")
    return mapped, False


def decode_packet(words) -> DecodedPacket:
    """Decode one packet of 64-bit words back to its view."""
    words = [int(word) for word in words]
    if len(words) < 3:
        raise DecodeError(f"packet of {len(words)} words, at least 3 expected")

    # Check the header and final words
    header_word = words[0]
    sync = header_word >> 48
    version = (header_word >> 44) & 0xF
    row_len = (header_word >> 32) & 0xFFF
    if sync != SYNC:
        raise DecodeError(f"sync {sync:#06x}, expected {SYNC:#06x}")
    if version != VERSION:
        raise DecodeError(f"version {version}, expected {VERSION}")
    if row_len < MIN_ROW_LEN:
        raise DecodeError(f"row length {row_len}")
    payload = words[1:-1]
    trailer = words[-1] >> 32
    crc = words[-1] & 0xFFFFFFFF
    expected_crc = packet_crc(header_word, payload, trailer)
    if crc != expected_crc:
        raise DecodeError(f"CRC {crc:#010x}, computed {expected_crc:#010x}")

    # Read the blocks up to END
    reader = BitReader("".join(f"{word:064b}" for word in payload))
    values = []
    samples = []
    options = []
    escapes = []
    mapped_list = []
    same_bits = []
    side = 0
    short_count = 0
    while True:
        option = reader.take(OPTION_BITS, "an option code")
        if option == OPT_END:
            break
        if short_count:
            raise DecodeError(f"option {option_name(option)} after the short block, END expected")
        size = BLOCK_LEN
        if option == OPT_SHORT:
            size = reader.take(COUNT_BITS, "a SHORT count")
            if size == 0:
                raise DecodeError("SHORT count of 0")
            short_count = size
            option = reader.take(OPTION_BITS, "a short block's option code")
            if option > OPT_ZERO:
                raise DecodeError(f"short block with option {option_name(option)}")
        elif option > OPT_ZERO:
            raise DecodeError(f"option code {option} at bit {reader.position - OPTION_BITS}")
        options.append(option)

        # Decode the block's samples
        if option == OPT_ZERO:
            same_bits.append(None)
            for _ in range(size):
                index = len(values)
                value = signed(predict(values, index, row_len))
                values.append(value)
                mapped_list.append(0)
                samples.append((side << VALUE_BITS) | (value & VALUE_MASK))
            continue
        same = reader.take(1, "a SAME bit")
        same_bits.append(same)
        for _ in range(size):
            index = len(values)
            mapped, escaped = _read_codeword(reader, option)
            if escaped:
                escapes.append(index)
            if not same and reader.take(1, "a side bit"):
                side = reader.take(SIDE_BITS, "a side field")
            value = signed(predict(values, index, row_len) + unmap(mapped))
            values.append(value)
            mapped_list.append(mapped)
            samples.append((side << VALUE_BITS) | (value & VALUE_MASK))

    # Read the status and check it against the blocks
    unterminated = bool(reader.take(1, "UNTERMINATED"))
    overlong = bool(reader.take(1, "OVERLONG"))
    count = reader.take(SAMPLES_BITS, "SAMPLES")
    if count != len(values):
        raise DecodeError(f"SAMPLES says {count}, the blocks hold {len(values)}")
    if count % BLOCK_LEN != short_count:
        raise DecodeError(f"{count} samples with a short block of {short_count}")
    if overlong and (not unterminated or count != MAX_SAMPLES):
        raise DecodeError(f"OVERLONG with UNTERMINATED {int(unterminated)} and {count} samples")
    if unterminated and trailer:
        raise DecodeError(f"unterminated view with trailer word {trailer:#010x}")

    # Check the padding and the packet length
    used = reader.position
    needed = (used + 63) // 64
    if len(payload) != needed:
        raise DecodeError(f"{len(payload)} payload words, the bitstream fills {needed}")
    if "1" in reader.bits[used:]:
        raise DecodeError(f"padding after END holds a one bit at {reader.bits.index('1', used)}")

    return DecodedPacket(
        header=header_word & 0xFFFFFFFF,
        row_len=row_len,
        samples=np.array(samples, dtype=np.uint32),
        trailer=trailer,
        unterminated=unterminated,
        overlong=overlong,
        count=count,
        options=options,
        short_count=short_count,
        escapes=escapes,
        mapped=mapped_list,
        same_bits=same_bits,
        payload_bits=used,
        num_words=len(words),
    )


def choice_problems(packet: DecodedPacket, force_raw: bool = False) -> list[str]:
    """Blocks whose option breaks the order of choice, from the decoded residuals."""
    problems = []
    sides = [int(word) >> VALUE_BITS for word in packet.samples]
    for number, option in enumerate(packet.options):
        first = number * BLOCK_LEN
        mapped = packet.mapped[first : first + BLOCK_LEN]
        current = sides[first : first + BLOCK_LEN]
        before = [sides[first - 1] if first else 0] + current[:-1]
        side_same = before == current
        if force_raw:
            wanted = OPT_RAW
        elif side_same and not any(mapped):
            wanted = OPT_ZERO
        else:
            costs = [sum(rice_length(value, k) for value in mapped) for k in range(NUM_RICE)]
            costs.append(VALUE_BITS * len(mapped))
            wanted = costs.index(min(costs))
        if option != wanted:
            problems.append(f"block {number}: {option_name(option)}, expected {option_name(wanted)}")
        same = packet.same_bits[number]
        if same is not None and same != int(side_same):
            problems.append(f"block {number}: SAME {same}, side fields say {int(side_same)}")
    return problems
