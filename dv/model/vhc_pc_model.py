"""Projection compressor reference model."""

from __future__ import annotations

import zlib
from dataclasses import dataclass, field

import numpy as np

# Packet format
SYNC = 0x5CA7
VERSION = 1
BLOCK_LEN = 16
VALUE_BITS = 24
VALUE_MASK = (1 << VALUE_BITS) - 1
SIDE_BITS = 8
MAX_SAMPLES = 65_535
ROW_LEN_MAX_FIELD = 0xFFF

# Option codes
NUM_RICE = 24
OPTION_RAW = 24
OPTION_ZERO = 25
OPTION_SHORT = 26
OPTION_END = 27
OPTION_BITS = 5
COUNT_BITS = 4
SAMPLES_BITS = 16
END_BITS = OPTION_BITS + 2 + SAMPLES_BITS
ESCAPE_Q = 16
ESCAPE_BITS = ESCAPE_Q + VALUE_BITS

# Bounds
MAX_BLOCK_BITS = 534
MAX_SHORT_BLOCK_BITS = 510
MAX_SAMPLE_BITS = 64

# Registers
ID_VALUE = 0x56485001
REG_ID = 0x000
REG_BUILD = 0x004
REG_CTRL = 0x008
REG_ROW_LEN = 0x00C
REG_STATUS = 0x010
REG_IRQ_STATUS = 0x100
REG_IRQ_ENABLE = 0x104
REG_COUNT_BASE = 0x200
CTRL_ENABLE = 1 << 0
CTRL_FORCE_RAW = 1 << 1
ROW_LEN_RESET = 128
ROW_LEN_MIN = 2
STATUS_VIEW_OPEN = 1 << 0
STATUS_DROPPING = 1 << 1
STATUS_OUTPUT_EMPTY = 1 << 2
STATUS_IDLE = 1 << 3
STATUS_RESET = STATUS_OUTPUT_EMPTY | STATUS_IDLE

# Events
EVENT_VIEW_IN = 0
EVENT_PACKET_OUT = 1
EVENT_VIEW_DROPPED = 2
EVENT_NO_TRAILER = 3
EVENT_LONG = 4
EVENT_ORPHAN = 5
EVENT_SAMPLE_IN = 6
EVENT_WORD_OUT = 7
EVENT_ESCAPE = 8
EVENT_BLOCK_ZERO = 9
EVENT_BLOCK_RAW = 10
EVENT_BLOCK_RICE = 11
EVENT_NAMES = (
    "VIEW_IN",
    "PACKET_OUT",
    "VIEW_DROPPED",
    "NO_TRAILER",
    "LONG",
    "ORPHAN",
    "SAMPLE_IN",
    "WORD_OUT",
    "ESCAPE",
    "BLOCK_ZERO",
    "BLOCK_RAW",
    "BLOCK_RICE",
)
NUM_EVENTS = len(EVENT_NAMES)

_U64 = np.uint64


def sample_word(value: int, side: int = 0) -> int:
    """Pack a signed value and a side field into a 32-bit sample word."""
    return ((side & 0xFF) << VALUE_BITS) | (value & VALUE_MASK)


def as_words(samples) -> np.ndarray:
    """Return sample words as an int64 array of 32-bit values."""
    words = np.asarray(samples)
    if words.dtype == object or words.dtype.kind not in "iu":
        words = np.array([int(word) for word in np.ravel(words)], dtype=np.int64)
    return words.astype(np.int64).ravel() & 0xFFFFFFFF


def signed_values(words: np.ndarray) -> np.ndarray:
    """Read the VALUE field of each word as a signed 24-bit number."""
    values = words & VALUE_MASK
    return np.where(values >= 1 << (VALUE_BITS - 1), values - (1 << VALUE_BITS), values)


def side_fields(words: np.ndarray) -> np.ndarray:
    return (words >> VALUE_BITS) & 0xFF


def predictions(values: np.ndarray, row_len: int) -> np.ndarray:
    """Predict every sample of a view from its W, N and NW neighbours."""
    count = len(values)
    if count == 0:
        return np.zeros(0, dtype=np.int64)

    # Lay the view out as rows, padding the last one
    rows = -(-count // row_len)
    grid = np.zeros(rows * row_len, dtype=np.int64)
    grid[:count] = values
    grid = grid.reshape(rows, row_len)
    predicted = np.zeros_like(grid)

    # Row 0 predicts W, column 0 predicts N
    predicted[0, 1:] = grid[0, :-1]
    if rows > 1:
        predicted[1:, 0] = grid[:-1, 0]

        # Median edge detector elsewhere
        west = grid[1:, :-1]
        north = grid[:-1, 1:]
        north_west = grid[:-1, :-1]
        low = np.minimum(west, north)
        high = np.maximum(west, north)
        predicted[1:, 1:] = np.where(
            north_west >= high, low, np.where(north_west <= low, high, west + north - north_west)
        )
    return predicted.ravel()[:count]


def mapped_residuals(values: np.ndarray, predicted: np.ndarray) -> np.ndarray:
    """Reduce x - p modulo 2^24 and map it onto 0 to 2^24 - 1."""
    half = 1 << (VALUE_BITS - 1)
    residual = ((values - predicted + half) & VALUE_MASK) - half
    return np.where(residual >= 0, 2 * residual, -2 * residual - 1)


def block_costs(mapped: np.ndarray) -> np.ndarray:
    """Cost in bits of Rice 0 to 23 and RAW for every block (blocks x 25)."""
    count = len(mapped)
    blocks = -(-count // BLOCK_LEN)
    padded = np.zeros(blocks * BLOCK_LEN, dtype=np.int64)
    padded[:count] = mapped
    padded = padded.reshape(blocks, BLOCK_LEN)
    valid = (np.arange(blocks * BLOCK_LEN) < count).reshape(blocks, BLOCK_LEN)

    # Sum the codeword lengths of each Rice option
    shifts = np.arange(NUM_RICE, dtype=np.int64)
    quotient = padded[:, :, None] >> shifts
    lengths = np.where(quotient < ESCAPE_Q, quotient + 1 + shifts, ESCAPE_BITS)
    rice = (lengths * valid[:, :, None]).sum(axis=1)

    raw = VALUE_BITS * valid.sum(axis=1)
    return np.concatenate([rice, raw[:, None]], axis=1)


def choose_options(costs: np.ndarray, zero_ok: np.ndarray, force_raw: bool) -> np.ndarray:
    """Pick each block's option: FORCE_RAW, then ZERO, then least cost with the lowest code."""
    if force_raw:
        return np.full(len(costs), OPTION_RAW, dtype=np.int64)
    options = np.argmin(costs, axis=1).astype(np.int64)
    return np.where(zero_ok, OPTION_ZERO, options)


def header_word(header: int, row_len: int) -> int:
    row_field = (row_len & ROW_LEN_MAX_FIELD) << 32
    return (SYNC << 48) | (VERSION << 44) | row_field | (header & 0xFFFFFFFF)


def packet_crc(head: int, payload, trailer: int) -> int:
    """CRC-32 of the header word, the payload words and the trailer word, bytes LSB first."""
    data = b"".join(int(word).to_bytes(8, "little") for word in [head, *payload])
    return zlib.crc32(data + (trailer & 0xFFFFFFFF).to_bytes(4, "little"))


def pack_fields(values: np.ndarray, lengths: np.ndarray) -> tuple[np.ndarray, int]:
    """Pack fields of 0 to 64 bits, most significant bit first, into zero-padded 64-bit words."""
    lengths = lengths.astype(np.int64)
    total = int(lengths.sum())
    num_words = -(-total // 64)
    words = np.zeros(num_words + 1, dtype=_U64)
    offsets = np.cumsum(lengths) - lengths

    # Left-align each field, then split it over the word it starts in and the next
    used = lengths > 0
    values = values[used].astype(_U64)
    lengths = lengths[used]
    offsets = offsets[used]
    aligned = values << (64 - lengths).astype(_U64)
    index = offsets >> 6
    shift = (offsets & 63).astype(_U64)
    np.bitwise_or.at(words, index, aligned >> shift)
    spill = shift > 0
    np.bitwise_or.at(words, index[spill] + 1, aligned[spill] << (_U64(64) - shift[spill]))
    return words[:num_words], total


@dataclass
class ViewStats:
    """Packet words of one view with the coding details behind them."""

    words: list[int]
    options: np.ndarray
    block_sizes: np.ndarray
    block_bits: np.ndarray
    sample_bits: np.ndarray
    costs: np.ndarray
    escapes: int
    zero_blocks: int
    raw_blocks: int
    rice_blocks: int
    stream_bits: int
    num_samples: int

    @property
    def payload_words(self) -> int:
        return len(self.words) - 2

    @property
    def payload_bits(self) -> int:
        """Bits of the view's bitstream, END included, before padding."""
        return self.stream_bits


def view_stats(
    header: int,
    samples,
    row_len: int,
    *,
    force_raw: bool = False,
    trailer: int | None = None,
    overlong: bool = False,
) -> ViewStats:
    """Encode one view and report per-block options and counts."""
    if not 1 <= row_len <= ROW_LEN_MAX_FIELD:
        raise ValueError(f"row length {row_len} does not fit the packet header")
    if overlong and trailer is not None:
        raise ValueError("an overlong view has no trailer")
    words = as_words(samples)
    count = len(words)
    if count > MAX_SAMPLES:
        raise ValueError(f"{count} samples exceed the limit of {MAX_SAMPLES}")

    # Predict and map the residuals
    values = signed_values(words)
    mapped = mapped_residuals(values, predictions(values, row_len))
    sides = side_fields(words)
    previous = np.concatenate([[0], sides])[:count].astype(np.int64)
    same = sides == previous

    # Cost and choose every block's option
    blocks = -(-count // BLOCK_LEN)
    block_of = np.arange(count) // BLOCK_LEN
    block_sizes = np.bincount(block_of, minlength=blocks).astype(np.int64)
    costs = block_costs(mapped)
    block_same = np.ones(blocks, dtype=bool)
    np.logical_and.at(block_same, block_of, same)
    all_zero = np.ones(blocks, dtype=bool)
    np.logical_and.at(all_zero, block_of, mapped == 0)
    options = choose_options(costs, all_zero & block_same, force_raw)

    # Form each sample's codeword
    option = options[block_of]
    is_rice = option < NUM_RICE
    k = np.where(is_rice, option, 0)
    quotient = mapped >> k
    escape = is_rice & (quotient >= ESCAPE_Q)
    unary = np.where(escape | ~is_rice, 0, quotient)
    rice_value = ((((1 << unary) - 1) << 1) << k) | (mapped & ((1 << k) - 1))
    escape_value = (((1 << ESCAPE_Q) - 1) << VALUE_BITS) | mapped
    kinds = [escape, is_rice, option == OPTION_RAW]
    code_value = np.select(kinds, [escape_value, rice_value, mapped], 0)
    code_length = np.select(kinds, [ESCAPE_BITS, unary + 1 + k, VALUE_BITS], 0)

    # Add side bits in blocks whose SAME bit is 0
    side_coded = ~block_same[block_of] & (option != OPTION_ZERO)
    side_value = np.where(same, 0, (1 << SIDE_BITS) | sides)
    side_length = np.where(side_coded, np.where(same, 1, 1 + SIDE_BITS), 0)
    side_value = np.where(side_coded, side_value, 0)

    # Put the block header ahead of each block's first sample
    first = np.arange(count) % BLOCK_LEN == 0
    size = block_sizes[block_of]
    short = size < BLOCK_LEN
    short_head = (OPTION_SHORT << (COUNT_BITS + OPTION_BITS)) | (size << OPTION_BITS) | option
    head_value = np.where(short, short_head, option)
    head_length = np.where(short, 2 * OPTION_BITS + COUNT_BITS, OPTION_BITS)
    has_same = option != OPTION_ZERO
    head_value = np.where(has_same, (head_value << 1) | block_same[block_of], head_value)
    head_length = np.where(has_same, head_length + 1, head_length)
    head_value = np.where(first, head_value, 0)
    head_length = np.where(first, head_length, 0)

    # Join the fields of each sample into one field of at most 64 bits
    sample_bits = head_length + code_length + side_length
    tail_length = (code_length + side_length).astype(_U64)
    sample_value = (
        (head_value.astype(_U64) << tail_length)
        | (code_value.astype(_U64) << side_length.astype(_U64))
        | side_value.astype(_U64)
    )

    # Close with END and the status
    unterminated = trailer is None
    end_value = (
        (OPTION_END << (2 + SAMPLES_BITS))
        | (int(unterminated) << (1 + SAMPLES_BITS))
        | (int(overlong) << SAMPLES_BITS)
        | count
    )
    payload, stream_bits = pack_fields(
        np.concatenate([sample_value, np.array([end_value], dtype=_U64)]),
        np.concatenate([sample_bits, [END_BITS]]),
    )

    # Frame the packet
    trailer_word = 0 if unterminated else trailer & 0xFFFFFFFF
    head = header_word(header, row_len)
    payload_list = [int(word) for word in payload]
    crc = packet_crc(head, payload_list, trailer_word)
    packet = [head, *payload_list, (trailer_word << 32) | crc]

    block_bits = np.bincount(block_of, weights=sample_bits, minlength=blocks).astype(np.int64)
    return ViewStats(
        words=packet,
        options=options,
        block_sizes=block_sizes,
        block_bits=block_bits,
        sample_bits=sample_bits.astype(np.int64),
        costs=costs,
        escapes=int(escape.sum()),
        zero_blocks=int((options == OPTION_ZERO).sum()),
        raw_blocks=int((options == OPTION_RAW).sum()),
        rice_blocks=int((options < NUM_RICE).sum()),
        stream_bits=stream_bits,
        num_samples=count,
    )


def encode_view(
    header: int,
    samples,
    row_len: int,
    *,
    force_raw: bool = False,
    trailer: int | None = None,
    overlong: bool = False,
) -> list[int]:
    """Return the packet words of one compressed view."""
    stats = view_stats(
        header, samples, row_len, force_raw=force_raw, trailer=trailer, overlong=overlong
    )
    return stats.words


@dataclass
class _OpenView:
    header: int
    row_len: int
    force_raw: bool
    dropped: bool
    samples: list[int] = field(default_factory=list)
    count: int = 0


class PcStreamModel:
    """Expected packets and event counts of the whole block for a stream of accepted beats."""

    def __init__(self, count_width: int = 32, max_row_len: int = 256):
        self.count_width = count_width
        self.max_row_len = max_row_len
        self.packets: list[list[int]] = []
        self.views: list[ViewStats] = []
        self.reset()

    def reset(self) -> None:
        """Return registers and counters to reset values and close any open view without a packet.

        Packets already expected stay in packets, because some of their words may have left.
        """
        self.row_len = ROW_LEN_RESET
        self.enable = False
        self.force_raw = False
        self.totals = [0] * NUM_EVENTS
        self.irq_status = 0
        self.view: _OpenView | None = None

    def set_config(
        self,
        row_len: int | None = None,
        enable: bool | None = None,
        force_raw: bool | None = None,
    ) -> bool:
        """Apply a completed register write to headers accepted after this call.

        A ROW_LEN outside 2 to MAX_ROW_LEN is refused and kept, and the call then returns False.
        A header accepted in the cycle in which the write completes keeps the old values, so
        call beat() for it first.
        """
        accepted = True
        if row_len is not None:
            if ROW_LEN_MIN <= row_len <= self.max_row_len:
                self.row_len = row_len
            else:
                accepted = False
        if enable is not None:
            self.enable = bool(enable)
        if force_raw is not None:
            self.force_raw = bool(force_raw)
        return accepted

    @property
    def view_open(self) -> bool:
        return self.view is not None

    @property
    def dropping(self) -> bool:
        return self.view is not None and self.view.dropped

    def beat(self, data: int, user: int, last: int) -> None:
        """Take one accepted input beat."""
        data &= 0xFFFFFFFF
        if user:
            if self.view is not None:
                self._event(EVENT_NO_TRAILER)
                self._close(trailer=None, overlong=False)
            self._open(data)
        elif last:
            if self.view is None:
                self._event(EVENT_ORPHAN)
            else:
                self._close(trailer=data, overlong=False)
        elif self.view is None:
            self._event(EVENT_ORPHAN)
        elif self.view.count >= MAX_SAMPLES:
            self._event(EVENT_LONG)
            self._close(trailer=None, overlong=True)
            self._event(EVENT_ORPHAN)
        else:
            self.view.count += 1
            if not self.view.dropped:
                self.view.samples.append(data)
                self._event(EVENT_SAMPLE_IN)

    def beats(self, data, user, last) -> None:
        """Take a run of accepted beats given as sequences."""
        for word, is_header, is_last in zip(data, user, last):
            self.beat(int(word), int(is_header), int(is_last))

    def view_beats(self, header: int, samples, trailer: int | None = 0) -> None:
        """Take a whole view: its header, its samples and, unless None, its trailer."""
        self.beat(header, 1, 0)
        for word in as_words(samples):
            self.beat(int(word), 0, 0)
        if trailer is not None:
            self.beat(trailer, 0, 1)

    def counts(self, width: int | None = None) -> list[int]:
        """Expected counter values, saturating at the counter width."""
        limit = (1 << (width or self.count_width)) - 1
        return [min(total, limit) for total in self.totals]

    def clear_counter(self, index: int) -> None:
        """Model a write to a counter. It is exact for output events only while the block is idle."""
        self.totals[index] = 0

    def clear_irq_status(self, mask: int) -> None:
        self.irq_status &= ~mask

    @property
    def words(self) -> list[int]:
        """Every expected output word in order."""
        return [word for packet in self.packets for word in packet]

    def _event(self, index: int, amount: int = 1) -> None:
        if amount:
            self.totals[index] += amount
            self.irq_status |= 1 << index

    def _open(self, header: int) -> None:
        self._event(EVENT_VIEW_IN)
        dropped = not self.enable
        if dropped:
            self._event(EVENT_VIEW_DROPPED)
        self.view = _OpenView(
            header=header, row_len=self.row_len, force_raw=self.force_raw, dropped=dropped
        )

    def _close(self, trailer: int | None, overlong: bool) -> None:
        view = self.view
        self.view = None
        if view.dropped:
            return
        stats = view_stats(
            view.header,
            view.samples,
            view.row_len,
            force_raw=view.force_raw,
            trailer=trailer,
            overlong=overlong,
        )
        self.packets.append(stats.words)
        self.views.append(stats)
        self._event(EVENT_PACKET_OUT)
        self._event(EVENT_WORD_OUT, len(stats.words))
        self._event(EVENT_ESCAPE, stats.escapes)
        self._event(EVENT_BLOCK_ZERO, stats.zero_blocks)
        self._event(EVENT_BLOCK_RAW, stats.raw_blocks)
        self._event(EVENT_BLOCK_RICE, stats.rice_blocks)
