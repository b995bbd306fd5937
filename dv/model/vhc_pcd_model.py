"""Photon-counting correction engine reference model."""

from __future__ import annotations

import zlib
from dataclasses import dataclass, field, replace

import numpy as np

# Stream formats
THRESHOLDS = 4
COUNT_MAX = 0xFFFF
MASK32 = 0xFFFFFFFF
MASK64 = (1 << 64) - 1

# Rate index and curves
DEAD_TIME_MASK = 0xFFF
PIXEL_BAD_BIT = 12
PIXEL_WORD_MASK = 0x1FFF
RATE_SHIFT = 24
RATE_LIMIT = 1 << 16
SEGMENTS = 256
CURVE_W = 18
CURVE_MASK = (1 << CURVE_W) - 1
GAIN_FRAC = 24
GAIN_ONE = 1 << GAIN_FRAC
GAIN_MAX = (1 << 26) - 1
CP_SHIFT = 13
CP_ROUND = 1 << 12
CP_FRAC = 11

# Matrix and output
COEF_W = 16
COEF_MASK = 0xFFFF
COEF_ONE = 1 << 14
COEF_FRAC = 14
Y_SHIFT = 21
Y_ROUND = 1 << 20
Y_MIN = -(1 << 23)
Y_MAX = (1 << 23) - 1
Y_MASK = 0xFFFFFF
Y_FRAC = 4

# Pixel flags
FLAG_BAD = 1 << 0
FLAG_SATURATED = 1 << 1
FLAG_ORDER = 1 << 2
FLAG_RANGE = 1 << 3
FLAG_INTERPOLATED = 1 << 4
FLAG_UNRECOVERED = 1 << 5
FLAG_SUBSTITUTED = 1 << 6
FLAG_CLIPPED = 1 << 7
FLAG_NO_CAL = 1 << 8
FLAG_NAMES = (
    "BAD",
    "SATURATED",
    "ORDER",
    "RANGE",
    "INTERPOLATED",
    "UNRECOVERED",
    "SUBSTITUTED",
    "CLIPPED",
    "NO_CAL",
)

# View status
STATUS_CRC_ERROR = 1 << 0
STATUS_GAP = 1 << 1
STATUS_SHORT = 1 << 2
STATUS_LONG = 1 << 3
STATUS_UNTERMINATED = 1 << 4
STATUS_NO_CAL = 1 << 5
STATUS_NAMES = ("CRC_ERROR", "GAP", "SHORT", "LONG", "UNTERMINATED", "NO_CAL")

# Registers
ID_VALUE = 0x56484401
REG_ID = 0x000
REG_MAX_ROW_LEN = 0x004
REG_MAX_PIXELS = 0x008
REG_CTRL = 0x010
REG_STATUS = 0x014
REG_ROW_LEN = 0x018
REG_NUM_ROWS = 0x01C
REG_RATE_SCALE = 0x020
REG_TABLE_ID = 0x024
REG_ACTIVE_TABLE_ID = 0x028
REG_SWAP = 0x02C
REG_TABLE_SEL = 0x030
REG_TABLE_ADDR = 0x034
REG_TABLE_DATA = 0x038
REG_TABLE_VALID = 0x03C
REG_IRQ_STATUS = 0x100
REG_IRQ_ENABLE = 0x104
REG_COUNT_BASE = 0x200
TABLE_GROUP = range(REG_TABLE_ID, REG_TABLE_VALID + 4, 4)
CTRL_ENABLE = 1 << 0
STATUS_IDLE = 1 << 0
STATUS_SWAP_PENDING = 1 << 1
STATUS_SHADOW_BUSY = 1 << 2
STATUS_ACTIVE_VALID = 1 << 3
STATUS_SHADOW_VALID = 1 << 4
STATUS_VIEW_OPEN = 1 << 5
STATUS_ACTIVE_SET = 1 << 6
TABLE_PIXEL = 0
TABLE_CURVE = 1
TABLE_COEF = 2
CURVE_WORDS = SEGMENTS * THRESHOLDS * 2
COEF_WORDS = 2 * THRESHOLDS * THRESHOLDS
SWAP_HOLD = 4

# Events
EVENT_NAMES = (
    "VIEW_IN",
    "VIEW_OUT",
    "VIEW_DROPPED",
    "CRC_ERROR",
    "GAP",
    "SHORT",
    "LONG",
    "UNTERMINATED",
    "ORPHAN",
    "PIXEL_IN",
    "BAD",
    "SATURATED",
    "ORDER",
    "RANGE",
    "UNRECOVERED",
    "CLIPPED",
    "SWAP",
    "REFUSED",
)
NUM_EVENTS = len(EVENT_NAMES)
EV = {name: index for index, name in enumerate(EVENT_NAMES)}
EVENT_MASK = (1 << NUM_EVENTS) - 1
REGISTER_ADDRESSES = frozenset(
    [REG_ID, REG_MAX_ROW_LEN, REG_MAX_PIXELS, REG_IRQ_STATUS, REG_IRQ_ENABLE]
    + list(range(REG_CTRL, REG_TABLE_VALID + 4, 4))
    + [REG_COUNT_BASE + 4 * index for index in range(NUM_EVENTS)]
)

_U64 = np.uint64


# Beat packing


def pixel_words(counts) -> np.ndarray:
    """Input pixel words (uint64) from a (pixels, 4) array of counts, C0 in bits 15:0."""
    counts = np.asarray(counts, dtype=np.int64).reshape(-1, THRESHOLDS) & COUNT_MAX
    words = np.zeros(len(counts), dtype=_U64)
    for b in range(THRESHOLDS):
        words |= counts[:, b].astype(_U64) << _U64(16 * b)
    return words


def pixel_counts(words) -> np.ndarray:
    """Counts (pixels, 4) as int64 from input pixel words."""
    words = np.asarray(words, dtype=_U64)
    return np.stack([((words >> _U64(16 * b)) & _U64(COUNT_MAX)).astype(np.int64) for b in range(THRESHOLDS)], axis=1)


def header_word(view: int, detector_status: int = 0) -> int:
    """Input header word: VIEW in bits 31:0 and the detector status word in bits 63:32."""
    return ((detector_status & MASK32) << 32) | (view & MASK32)


def crc32_words(words) -> int:
    """CRC-32 (IEEE 802.3) of 64-bit beats, each least significant byte first."""
    return zlib.crc32(np.ascontiguousarray(np.asarray(words, dtype="<u8")).tobytes())


def trailer_word(header: int, words, upper: int = 0, corrupt: bool = False) -> int:
    """Input trailer word carrying the CRC of the header and the pixel words (inverted if corrupt)."""
    crc = crc32_words(np.concatenate([np.array([header], dtype=_U64), np.asarray(words, dtype=_U64)]))
    if corrupt:
        crc ^= 1 << (zlib.crc32(bytes([crc & 0xFF])) % 32)
    return ((upper & MASK32) << 32) | crc


def signed(value, width: int):
    """Two's complement reading of a width-bit field (works on ints and int64 arrays)."""
    half = 1 << (width - 1)
    if isinstance(value, np.ndarray):
        value = value.astype(np.int64) & ((1 << width) - 1)
        return np.where(value >= half, value - (1 << width), value)
    value &= (1 << width) - 1
    return value - (1 << width) if value >= half else value


def beat_value(lo: int, hi: int) -> int:
    """128-bit beat from two 64-bit halves."""
    return (int(hi) << 64) | int(lo)


# Table sets


@dataclass
class TableSet:
    """One table set: pixel table, rate curves, coefficients, TABLE_ID and valid bit.

    ``pixel`` holds 13-bit words (DEAD_TIME in 11:0, BAD in 12), ``base`` and ``step`` the
    raw 18-bit K and D of each segment and threshold (256 x 4), ``coef`` the 32 raw 16-bit
    coefficient words (M[b][i] at 4 b + i, K[b][i] at 16 + 4 b + i).
    """

    pixel: np.ndarray
    base: np.ndarray
    step: np.ndarray
    coef: np.ndarray
    table_id: int = 0
    valid: bool = False

    @classmethod
    def blank(cls, max_pixels: int) -> "TableSet":
        return cls(
            pixel=np.zeros(max_pixels, dtype=np.int64),
            base=np.zeros((SEGMENTS, THRESHOLDS), dtype=np.int64),
            step=np.zeros((SEGMENTS, THRESHOLDS), dtype=np.int64),
            coef=np.zeros(COEF_WORDS, dtype=np.int64),
        )

    def copy(self) -> "TableSet":
        return TableSet(
            self.pixel.copy(), self.base.copy(), self.step.copy(), self.coef.copy(), self.table_id, self.valid
        )

    @property
    def dead_time(self) -> np.ndarray:
        return self.pixel & DEAD_TIME_MASK

    @property
    def bad(self) -> np.ndarray:
        return (self.pixel >> PIXEL_BAD_BIT) & 1

    def matrices(self) -> tuple[np.ndarray, np.ndarray]:
        """M and K as signed int64 (4 x 4 each)."""
        values = signed(self.coef.astype(np.int64), COEF_W)
        return values[:16].reshape(4, 4), values[16:].reshape(4, 4)

    def curve_words(self) -> np.ndarray:
        """The 2,048 table port words of the curves, in port order."""
        words = np.zeros((SEGMENTS, THRESHOLDS, 2), dtype=np.int64)
        words[:, :, 0] = self.base & CURVE_MASK
        words[:, :, 1] = self.step & CURVE_MASK
        return words.reshape(-1)

    def port_words(self, table: int) -> np.ndarray:
        """Every word of one table as the table port reads it."""
        if table == TABLE_PIXEL:
            return self.pixel & PIXEL_WORD_MASK
        if table == TABLE_CURVE:
            return self.curve_words()
        return self.coef & COEF_MASK


def make_tables(
    max_pixels: int,
    dead_time=0,
    bad=0,
    base=None,
    step=None,
    m=None,
    k=None,
    table_id: int = 0,
    valid: bool = True,
) -> TableSet:
    """A table set from plain values: dead times and bad bits per pixel, K and D as (256, 4)
    integers (D signed), M and K as signed 4 x 4 integers. Missing curves give k = 1, a
    missing M gives I and a missing K gives 0."""
    tables = TableSet.blank(max_pixels)
    dead = np.broadcast_to(np.asarray(dead_time, dtype=np.int64), (max_pixels,))
    bads = np.broadcast_to(np.asarray(bad, dtype=np.int64), (max_pixels,))
    tables.pixel = (dead & DEAD_TIME_MASK) | ((bads & 1) << PIXEL_BAD_BIT)
    one = 1 << 16
    tables.base = (np.full((SEGMENTS, THRESHOLDS), one) if base is None else np.asarray(base)).astype(np.int64) & CURVE_MASK
    tables.step = (np.zeros((SEGMENTS, THRESHOLDS)) if step is None else np.asarray(step)).astype(np.int64) & CURVE_MASK
    m_values = np.eye(4, dtype=np.int64) * COEF_ONE if m is None else np.asarray(m, dtype=np.int64)
    k_values = np.zeros((4, 4), dtype=np.int64) if k is None else np.asarray(k, dtype=np.int64)
    tables.coef = np.concatenate([m_values.reshape(-1), k_values.reshape(-1)]) & COEF_MASK
    tables.table_id = table_id & MASK32
    tables.valid = valid
    return tables


# Per-pixel arithmetic


@dataclass
class PixelResult:
    """Every intermediate of a view's pixels (P received pixels, arrays of P or P x 4)."""

    counts: np.ndarray
    rate: np.ndarray
    segment: np.ndarray
    fraction: np.ndarray
    gain: np.ndarray
    cp_own: np.ndarray
    invalid: np.ndarray
    unrecovered: np.ndarray
    cp: np.ndarray
    sum: np.ndarray
    acc: np.ndarray
    y: np.ndarray
    flags: np.ndarray


def neighbour_layout(count: int, row_len: int, num_rows: int):
    """Row, column and neighbour presence (left, right, above, below) of received pixels."""
    index = np.arange(count, dtype=np.int64)
    row = index // row_len
    column = index % row_len
    left = column > 0
    right = (column + 1 < row_len) & (index + 1 < count)
    above = row > 0
    below = (row + 1 < num_rows) & (index + row_len < count)
    return index, row, column, left, right, above, below


def pileup(counts: np.ndarray, dead_time: np.ndarray, rate_scale: int, tables: TableSet | None):
    """Rate index, segment, fraction, out-of-range mask, factors and C' of every pixel.

    tables None applies the calibration identity (k = 2^24).
    """
    c0 = counts[:, 0]
    rate = (c0 * dead_time * (rate_scale & 0xFFFF)) >> RATE_SHIFT
    out_of_range = rate >= RATE_LIMIT
    in_range_rate = np.where(out_of_range, 0, rate)
    segment = in_range_rate >> 8
    fraction = in_range_rate & 0xFF
    if tables is None:
        gain = np.full(counts.shape, GAIN_ONE, dtype=np.int64)
    else:
        base = tables.base[segment] & CURVE_MASK
        step = signed(tables.step[segment], CURVE_W)
        gain = np.clip(base * 256 + step * fraction[:, None], 0, GAIN_MAX)
    cp = (counts * gain + CP_ROUND) >> CP_SHIFT
    gain = np.where(out_of_range[:, None], 0, gain)
    cp = np.where(out_of_range[:, None], 0, cp)
    return rate, segment, fraction, out_of_range, gain, cp


def correct_view(
    counts, row_len: int, num_rows: int, rate_scale: int, tables: TableSet | None
) -> PixelResult:
    """Bit-exact corrections of the received pixels of one view.

    counts is (P, 4) with P at most row_len x num_rows. tables None (or a set that is not
    valid) applies the calibration identity and sets NO_CAL.
    """
    counts = np.asarray(counts, dtype=np.int64).reshape(-1, THRESHOLDS)
    count = len(counts)
    no_cal = tables is None or not tables.valid
    if no_cal:
        tables = None
    index, row, column, has_left, has_right, has_above, has_below = neighbour_layout(count, row_len, num_rows)

    # Check the counters
    saturated = (counts == COUNT_MAX).any(axis=1)
    order = (counts[:, :-1] < counts[:, 1:]).any(axis=1)

    # Read the pixel table
    if no_cal:
        dead_time = np.zeros(count, dtype=np.int64)
        bad = np.zeros(count, dtype=bool)
    else:
        dead_time = tables.pixel[index] & DEAD_TIME_MASK
        bad = ((tables.pixel[index] >> PIXEL_BAD_BIT) & 1).astype(bool)

    # Scale by the pile-up factor
    rate, segment, fraction, out_of_range, gain, cp_own = pileup(counts, dead_time, rate_scale, tables)
    invalid = bad | saturated | order | out_of_range
    valid = ~invalid

    # Repair invalid pixels from valid row neighbours
    left_ok = np.zeros(count, dtype=bool)
    right_ok = np.zeros(count, dtype=bool)
    left_ok[1:] = has_left[1:] & valid[:-1]
    right_ok[:-1] = has_right[:-1] & valid[1:]
    left_cp = np.zeros_like(cp_own)
    right_cp = np.zeros_like(cp_own)
    left_cp[1:] = cp_own[:-1]
    right_cp[:-1] = cp_own[1:]
    both = left_ok & right_ok
    replacement = np.where(
        both[:, None],
        (left_cp + right_cp + 1) >> 1,
        np.where(left_ok[:, None], left_cp, np.where(right_ok[:, None], right_cp, 0)),
    )
    cp = np.where(invalid[:, None], replacement, cp_own)
    interpolated = invalid & (left_ok | right_ok)
    unrecovered = invalid & ~(left_ok | right_ok)

    # Sum the four neighbours, each missing one replaced by the pixel's own C'
    total = np.zeros_like(cp)
    substituted = np.zeros(count, dtype=bool)
    for present, offset in ((has_left, -1), (has_right, 1), (has_above, -row_len), (has_below, row_len)):
        source = np.clip(index + offset, 0, max(count - 1, 0))
        usable = present.copy()
        usable[present] &= ~unrecovered[source[present]]
        neighbour = np.where(usable[:, None], cp[source], cp) if count else cp
        total += neighbour
        substituted |= ~usable

    # Apply the matrices, round and saturate
    if no_cal:
        m_matrix = np.eye(4, dtype=np.int64) * COEF_ONE
        k_matrix = np.zeros((4, 4), dtype=np.int64)
    else:
        m_matrix, k_matrix = tables.matrices()
    acc = cp @ m_matrix.T - total @ k_matrix.T
    rounded = (acc + Y_ROUND) >> Y_SHIFT
    y = np.clip(rounded, Y_MIN, Y_MAX)
    clipped = (rounded != y).any(axis=1)

    # Collect the flags
    flags = (
        bad * FLAG_BAD
        | saturated * FLAG_SATURATED
        | order * FLAG_ORDER
        | out_of_range * FLAG_RANGE
        | interpolated * FLAG_INTERPOLATED
        | unrecovered * FLAG_UNRECOVERED
        | substituted * FLAG_SUBSTITUTED
        | clipped * FLAG_CLIPPED
        | (FLAG_NO_CAL if no_cal else 0)
    ).astype(np.int64)
    return PixelResult(counts, rate, segment, fraction, gain, cp_own, invalid, unrecovered, cp, total, acc, y, flags)


def pixel_beats(result: PixelResult) -> tuple[np.ndarray, np.ndarray]:
    """Output pixel beats as (lo, hi) uint64 arrays."""
    y = (result.y & Y_MASK).astype(_U64)
    c0 = result.counts[:, 0].astype(_U64)
    flags = result.flags.astype(_U64)
    lo = y[:, 0] | (y[:, 1] << _U64(24)) | ((y[:, 2] & _U64(0xFFFF)) << _U64(48))
    hi = (y[:, 2] >> _U64(16)) | (y[:, 3] << _U64(8)) | (c0 << _U64(32)) | (flags << _U64(48))
    return lo, hi


def split_pixel_beats(lo, hi) -> tuple[np.ndarray, np.ndarray, np.ndarray]:
    """(y (P x 4, signed), C0, flags) from output pixel beats."""
    lo = np.asarray(lo, dtype=_U64)
    hi = np.asarray(hi, dtype=_U64)
    mask = _U64(Y_MASK)
    fields = [
        lo & mask,
        (lo >> _U64(24)) & mask,
        ((lo >> _U64(48)) | (hi << _U64(16))) & mask,
        (hi >> _U64(8)) & mask,
    ]
    y = np.stack([signed(field.astype(np.int64), 24) for field in fields], axis=1)
    c0 = ((hi >> _U64(32)) & _U64(0xFFFF)).astype(np.int64)
    flags = ((hi >> _U64(48)) & _U64(0xFFFF)).astype(np.int64)
    return y, c0, flags


def flag_names(flags: int) -> str:
    names = [name for bit, name in enumerate(FLAG_NAMES) if flags >> bit & 1]
    return "|".join(names) or "-"


def status_names(status: int) -> str:
    names = [name for bit, name in enumerate(STATUS_NAMES) if status >> bit & 1]
    return "|".join(names) or "-"


# Stream model


@dataclass
class ViewOut:
    """One accepted view as the block must send it."""

    number: int
    header: int
    row_len: int
    num_rows: int
    rate_scale: int
    set_index: int
    table_id: int
    no_cal: bool
    header_cycle: int | None
    words: list = field(default_factory=list)
    dropped: int = 0
    status: int = 0
    close_cycle: int | None = None
    result: PixelResult | None = None
    lo: np.ndarray | None = None
    hi: np.ndarray | None = None
    left_cycle: int | None = None
    tables: TableSet | None = None

    @property
    def view(self) -> int:
        return self.header & MASK32

    @property
    def pixels(self) -> int:
        return 0 if self.result is None else len(self.result.counts)

    @property
    def unterminated(self) -> bool:
        return bool(self.status & STATUS_UNTERMINATED)

    @property
    def beat_count(self) -> int:
        return 0 if self.lo is None else len(self.lo)

    def user(self) -> np.ndarray:
        flags = np.zeros(self.beat_count, dtype=bool)
        flags[0] = True
        return flags

    def last(self) -> np.ndarray:
        flags = np.zeros(self.beat_count, dtype=bool)
        flags[-1] = True
        return flags

    def beat(self, position: int) -> int:
        return beat_value(self.lo[position], self.hi[position])

    def position_name(self, position: int) -> str:
        if position == 0:
            return "header"
        if position == self.beat_count - 1:
            return "trailer"
        pixel = position - 1
        return f"pixel {pixel} (row {pixel // self.row_len}, column {pixel % self.row_len})"


@dataclass
class OpenView:
    out: ViewOut | None
    dropped_view: bool
    words: list = field(default_factory=list)
    taken: int = 0
    extra: int = 0
    crc_words: list = field(default_factory=list)


@dataclass
class Access:
    """Result of a register access: data and error are None where the specification allows
    either outcome (the model then followed the design's answer); mask gives the read bits
    whose value the model knows."""

    data: int | None
    error: bool | None
    mask: int = MASK32


class PcdModel:
    """Registers, table sets, framing and corrections of one vhc_pcd_top.

    Feed accepted input beats with push() or beat() and register accesses with write() and
    read(), in the order of the cycles in which they happen (a beat accepted in the cycle in
    which a write completes goes first). ``views`` lists every accepted view in input order
    with its expected output beats once it is closed. Cycle numbers are optional; they let
    the model tell when a busy shadow must refuse, may refuse, or must serve a request.
    """

    def __init__(self, max_row_len: int = 512, max_pixels: int = 16384, count_w: int = 32):
        self.max_row_len = max_row_len
        self.max_pixels = max_pixels
        self.count_w = count_w
        self.sets = [TableSet.blank(max_pixels), TableSet.blank(max_pixels)]
        self.reset()

    # Reset

    def reset(self) -> None:
        """Block reset: registers, counters, sets' valid bits and IDs; table contents stay."""
        self.ctrl = 0
        self.row_len = self.max_row_len
        self.num_rows = self.max_pixels // self.max_row_len
        self.rate_scale = 0
        self.table_sel = 0
        self.table_addr = 0
        self.irq_enable = 0
        self.irq_status = 0
        self.events = np.zeros(NUM_EVENTS, dtype=np.int64)
        self.curve_stage = np.zeros(8, dtype=np.int64)
        for tables in self.sets:
            tables.valid = False
            tables.table_id = 0
        self.active = 0
        self.pending = False
        self.pending_since = None
        self.swap_cycle = None
        self.busy_views = set()
        self.free_cycle = None
        self.now = 0
        self.open = None
        self.last_good_view = None
        self.views = []
        self.orphans = 0
        self.dropped_views = 0
        self.swaps = []
        self.closing_headers = []

    # Events

    def _event(self, name: str, count: int = 1) -> None:
        if count:
            index = EV[name]
            self.events[index] += count
            self.irq_status |= 1 << index

    def counts(self) -> list[int]:
        """Counter values as read, saturated at COUNT_W bits."""
        limit = (1 << self.count_w) - 1
        return [int(min(value, limit)) for value in self.events]

    @property
    def irq(self) -> bool:
        return bool(self.irq_status & self.irq_enable)

    # Table sets

    @property
    def shadow(self) -> int:
        return 1 - self.active

    def load_set(self, index: int, tables: TableSet) -> None:
        """Put a table set straight into set index (for model-only checks)."""
        self.sets[index] = tables.copy()

    def settle(self) -> None:
        """Declare every view out and the swap hold over, so a busy shadow is free."""
        self.busy_views.clear()
        if self.swap_cycle is not None:
            self.now = max(self.now, self.swap_cycle + SWAP_HOLD + 1)
            self.free_cycle = self.swap_cycle + SWAP_HOLD + 1

    def view_left(self, number: int, cycle: int) -> None:
        """Hook: the trailer beat of accepted view number left m_axis in cycle."""
        view = self.views[number]
        view.left_cycle = cycle
        self.now = max(self.now, cycle)
        if number in self.busy_views:
            self.busy_views.discard(number)
            if not self.busy_views:
                self.free_cycle = max(self.swap_cycle + SWAP_HOLD + 1, cycle + 1)

    def _busy_at(self, cycle: int, ignore_pending: bool = False) -> bool | None:
        """Refused (True), served (False) or either (None) for a shadow request in cycle."""
        if not ignore_pending:
            if self.pending:
                return True
            if self.pending_since is not None and self.swap_cycle is not None:
                if self.pending_since <= cycle < self.swap_cycle:
                    return True
        if self.swap_cycle is None:
            return False
        if self.swap_cycle <= cycle <= self.swap_cycle + SWAP_HOLD:
            return True
        if self.free_cycle is not None and cycle >= self.free_cycle:
            return False
        if cycle < self.swap_cycle:
            return False
        return None

    def _busy_window(self, window, ignore_pending: bool = False) -> bool | None:
        first, last = window if window is not None else (self.now, self.now)
        answers = {self._busy_at(cycle, ignore_pending) for cycle in range(first, last + 1)}
        if answers == {True}:
            return True
        if answers == {False}:
            return False
        return None

    def shadow_busy(self, window=None) -> bool | None:
        """Whether the shadow is busy over a window of cycles (None if the model can't tell)."""
        return self._busy_window(window, ignore_pending=True)

    def _take_swap(self, cycle: int) -> None:
        old = self.active
        self.active = 1 - old
        self.pending = False
        self.swap_cycle = cycle
        self.busy_views = {view.number for view in self.views if view.set_index == old and view.left_cycle is None}
        self.free_cycle = None if self.busy_views else cycle + SWAP_HOLD + 1
        self.swaps.append(cycle)
        self._event("SWAP")

    # Registers

    def status(self, window=None) -> Access:
        """STATUS with the bits the model knows; IDLE is left to the caller."""
        value = 0
        mask = MASK32 & ~STATUS_IDLE
        if self.pending:
            value |= STATUS_SWAP_PENDING
        busy = self.shadow_busy(window)
        if busy is None:
            mask &= ~STATUS_SHADOW_BUSY
        elif busy:
            value |= STATUS_SHADOW_BUSY
        if self.sets[self.active].valid:
            value |= STATUS_ACTIVE_VALID
        if self.sets[self.shadow].valid:
            value |= STATUS_SHADOW_VALID
        if self.open is not None:
            value |= STATUS_VIEW_OPEN
        value |= self.active * STATUS_ACTIVE_SET
        return Access(value, False, mask)

    def _decide(self, expected: bool | None, dut_error: bool | None) -> bool:
        """Outcome of a request: the model's answer, or the design's where either is allowed."""
        if expected is None:
            return bool(dut_error) if dut_error is not None else True
        return expected

    def _table_size(self) -> int:
        return (self.max_pixels, CURVE_WORDS, COEF_WORDS, 0)[self.table_sel]

    def write(self, addr: int, data: int, strb: int = 0xF, window=None, dut_error: bool | None = None) -> Access:
        """One APB write; window is the (first, last) cycle of the access, if known."""
        addr &= 0xFFC
        data &= MASK32
        if window is not None:
            self.now = max(self.now, window[1])
        if addr not in REGISTER_ADDRESSES or strb != 0xF:
            return self._refuse(True)
        if addr in (REG_ID, REG_MAX_ROW_LEN, REG_MAX_PIXELS, REG_STATUS, REG_ACTIVE_TABLE_ID):
            return Access(None, False)
        if addr == REG_CTRL:
            self.ctrl = data & CTRL_ENABLE
        elif addr == REG_ROW_LEN:
            if not (2 <= data <= self.max_row_len and data * self.num_rows <= self.max_pixels):
                return self._refuse(True)
            self.row_len = data
        elif addr == REG_NUM_ROWS:
            if not (data >= 1 and data * self.row_len <= self.max_pixels):
                return self._refuse(True)
            self.num_rows = data
        elif addr == REG_RATE_SCALE:
            self.rate_scale = data & 0xFFFF
        elif addr == REG_TABLE_SEL:
            if data & 3 == 3:
                return self._refuse(True)
            self.table_sel = data & 3
        elif addr == REG_TABLE_ADDR:
            self.table_addr = data & 0xFFFF
        elif addr == REG_SWAP:
            return self._write_swap(data, window, dut_error)
        elif addr in (REG_TABLE_ID, REG_TABLE_DATA, REG_TABLE_VALID):
            refused = self._busy_window(window)
            if addr == REG_TABLE_DATA and self.table_addr >= self._table_size():
                refused = True
            if self._decide(refused, dut_error):
                return self._refuse(refused)
            shadow = self.sets[self.shadow]
            if addr == REG_TABLE_ID:
                shadow.table_id = data
                shadow.valid = False
            elif addr == REG_TABLE_VALID:
                shadow.valid = bool(data & 1)
            else:
                self._table_write(shadow, data)
                shadow.valid = False
                self.table_addr = (self.table_addr + 1) & 0xFFFF
            return Access(None, refused)
        elif addr == REG_IRQ_STATUS:
            self.irq_status &= ~data & EVENT_MASK
        elif addr == REG_IRQ_ENABLE:
            self.irq_enable = data & EVENT_MASK
        elif addr >= REG_COUNT_BASE:
            self.events[(addr - REG_COUNT_BASE) // 4] = 0
        return Access(None, False)

    def _refuse(self, expected: bool | None) -> Access:
        self._event("REFUSED")
        return Access(None, expected)

    def _write_swap(self, data: int, window, dut_error) -> Access:
        shadow = self.sets[self.shadow]
        if self.pending:
            refused = False
        elif not shadow.valid:
            refused = True
        else:
            refused = self._busy_window(window, ignore_pending=True)
        if not data & 1:
            # A write of 0 requests nothing; whether it is checked like a request is not stated
            if refused is False:
                return Access(None, False)
            refused = None
        if self._decide(refused, dut_error):
            return self._refuse(refused)
        if data & 1 and not self.pending:
            self.pending = True
            self.pending_since = window[1] if window is not None else self.now
        return Access(None, refused)

    def _table_write(self, tables: TableSet, data: int) -> None:
        addr = self.table_addr
        if self.table_sel == TABLE_PIXEL:
            tables.pixel[addr] = data & PIXEL_WORD_MASK
        elif self.table_sel == TABLE_COEF:
            tables.coef[addr] = data & COEF_MASK
        else:
            # One staging register of eight words, shared by every segment
            self.curve_stage[addr % 8] = data & CURVE_MASK
            if addr % 8 == 7:
                segment = addr >> 3
                words = self.curve_stage
                tables.base[segment] = words[0::2]
                tables.step[segment] = words[1::2]

    def _table_read(self, tables: TableSet) -> int:
        addr = self.table_addr
        if self.table_sel == TABLE_PIXEL:
            return int(tables.pixel[addr]) & PIXEL_WORD_MASK
        if self.table_sel == TABLE_COEF:
            return int(tables.coef[addr]) & COEF_MASK
        segment, threshold, odd = addr >> 3, (addr >> 1) & 3, addr & 1
        return int((tables.step if odd else tables.base)[segment, threshold]) & CURVE_MASK

    def read(self, addr: int, window=None, dut_error: bool | None = None) -> Access:
        """One APB read; data None where the model can't tell (a refused table read)."""
        addr &= 0xFFC
        if window is not None:
            self.now = max(self.now, window[1])
        if addr not in REGISTER_ADDRESSES:
            self._event("REFUSED")
            return Access(0, True)
        shadow = self.sets[self.shadow]
        if addr == REG_ID:
            return Access(ID_VALUE, False)
        if addr == REG_MAX_ROW_LEN:
            return Access(self.max_row_len, False)
        if addr == REG_MAX_PIXELS:
            return Access(self.max_pixels, False)
        if addr == REG_CTRL:
            return Access(self.ctrl, False)
        if addr == REG_STATUS:
            return self.status(window)
        if addr == REG_ROW_LEN:
            return Access(self.row_len, False)
        if addr == REG_NUM_ROWS:
            return Access(self.num_rows, False)
        if addr == REG_RATE_SCALE:
            return Access(self.rate_scale, False)
        if addr == REG_TABLE_ID:
            return Access(shadow.table_id, False)
        if addr == REG_ACTIVE_TABLE_ID:
            return Access(self.sets[self.active].table_id, False)
        if addr == REG_SWAP:
            return Access(0, False)
        if addr == REG_TABLE_SEL:
            return Access(self.table_sel, False)
        if addr == REG_TABLE_ADDR:
            return Access(self.table_addr, False)
        if addr == REG_TABLE_VALID:
            return Access(int(shadow.valid), False)
        if addr == REG_TABLE_DATA:
            refused = self._busy_window(window)
            if self.table_addr >= self._table_size():
                refused = True
            if self._decide(refused, dut_error):
                self._event("REFUSED")
                return Access(None, refused, 0)
            value = self._table_read(shadow)
            self.table_addr = (self.table_addr + 1) & 0xFFFF
            return Access(value, refused)
        if addr == REG_IRQ_STATUS:
            return Access(self.irq_status, False)
        if addr == REG_IRQ_ENABLE:
            return Access(self.irq_enable, False)
        return Access(self.counts()[(addr - REG_COUNT_BASE) // 4], False)

    # Stream

    def push(self, data, user, last, cycles=None) -> None:
        """Accepted beats in order: data (uint64), user and last flags, handshake cycles."""
        data = np.asarray(data, dtype=_U64)
        user = np.asarray(user, dtype=bool)
        last = np.asarray(last, dtype=bool)
        marks = np.flatnonzero(user | last)
        start = 0
        for mark in marks.tolist() + [len(data)]:
            if mark > start:
                self._pixels(data[start:mark])
            if mark < len(data):
                cycle = int(cycles[mark]) if cycles is not None else None
                if user[mark]:
                    self._header(int(data[mark]), cycle)
                else:
                    self._trailer(int(data[mark]), cycle)
            start = mark + 1
        if cycles is not None and len(cycles):
            self.now = max(self.now, int(cycles[-1]))

    def beat(self, data: int, user: bool, last: bool, cycle: int | None = None) -> None:
        """One accepted beat."""
        if user:
            self._header(data, cycle)
        elif last:
            self._trailer(data, cycle)
        else:
            self._pixels(np.array([data], dtype=_U64))
        if cycle is not None:
            self.now = max(self.now, cycle)

    def _pixels(self, words: np.ndarray) -> None:
        view = self.open
        if view is None:
            self.orphans += len(words)
            self._event("ORPHAN", len(words))
            return
        view.crc_words.append(words)
        if view.dropped_view:
            return
        out = view.out
        room = out.row_len * out.num_rows - view.taken
        taken = words[: max(room, 0)]
        if len(taken):
            view.words.append(taken)
            view.taken += len(taken)
            self._event("PIXEL_IN", len(taken))
        view.extra += len(words) - len(taken)

    def _header(self, data: int, cycle: int | None) -> None:
        cycle = self.now if cycle is None else cycle
        if self.open is not None:
            if not self.open.dropped_view:
                self.closing_headers.append(cycle)
            self._close(None, cycle)
        if self.pending:
            self._take_swap(cycle)
        tables = self.sets[self.active]
        enabled = bool(self.ctrl & CTRL_ENABLE)
        if not enabled:
            self.dropped_views += 1
            self._event("VIEW_DROPPED")
            self.open = OpenView(None, True, crc_words=[np.array([data], dtype=_U64)])
            return
        self._event("VIEW_IN")
        out = ViewOut(
            number=len(self.views),
            header=data & MASK64,
            row_len=self.row_len,
            num_rows=self.num_rows,
            rate_scale=self.rate_scale,
            set_index=self.active,
            table_id=tables.table_id,
            no_cal=not tables.valid,
            header_cycle=cycle,
        )
        out.tables = tables.copy() if tables.valid else None
        self.views.append(out)
        self.open = OpenView(out, False, crc_words=[np.array([data], dtype=_U64)])

    def _trailer(self, data: int, cycle: int | None) -> None:
        if self.open is None:
            self.orphans += 1
            self._event("ORPHAN")
            return
        self._close(data, cycle)

    def _close(self, trailer: int | None, cycle: int | None) -> None:
        view = self.open
        self.open = None
        if view.dropped_view:
            return
        out = view.out
        out.close_cycle = cycle
        status = 0
        if trailer is None:
            status |= STATUS_UNTERMINATED
        else:
            crc = crc32_words(np.concatenate(view.crc_words))
            if crc != trailer & MASK32:
                status |= STATUS_CRC_ERROR
            else:
                if self.last_good_view is not None and out.view != (self.last_good_view + 1) & MASK32:
                    status |= STATUS_GAP
                self.last_good_view = out.view
        words = np.concatenate(view.words) if view.words else np.zeros(0, dtype=_U64)
        if len(words) < out.row_len * out.num_rows:
            status |= STATUS_SHORT
        if view.extra:
            status |= STATUS_LONG
        if out.no_cal:
            status |= STATUS_NO_CAL
        out.status = status
        out.dropped = min(view.extra, MASK32)
        for bit, name in ((STATUS_CRC_ERROR, "CRC_ERROR"), (STATUS_GAP, "GAP"), (STATUS_SHORT, "SHORT"),
                          (STATUS_LONG, "LONG"), (STATUS_UNTERMINATED, "UNTERMINATED")):
            if status & bit:
                self._event(name)

        self._form(out, words)
        for bit, name in ((FLAG_BAD, "BAD"), (FLAG_SATURATED, "SATURATED"), (FLAG_ORDER, "ORDER"),
                          (FLAG_RANGE, "RANGE"), (FLAG_UNRECOVERED, "UNRECOVERED"), (FLAG_CLIPPED, "CLIPPED")):
            self._event(name, int(np.count_nonzero(out.result.flags & bit)))
        self._event("VIEW_OUT")

    @staticmethod
    def _form(out: ViewOut, words: np.ndarray) -> None:
        """Correct the pixels of a closed view and form its output beats."""
        result = correct_view(pixel_counts(words), out.row_len, out.num_rows, out.rate_scale, out.tables)
        out.result = result
        lo_pixels, hi_pixels = pixel_beats(result)
        header_hi = (out.row_len & 0xFFFF) | ((out.num_rows & 0xFFFF) << 16) | (out.table_id << 32)
        trailer_lo = out.status | (len(words) << 32)
        trailer_hi = out.dropped | (out.view << 32)
        out.lo = np.concatenate([np.array([out.header], dtype=_U64), lo_pixels, np.array([trailer_lo], dtype=_U64)])
        out.hi = np.concatenate([np.array([header_hi], dtype=_U64), hi_pixels, np.array([trailer_hi], dtype=_U64)])
        out.words = words

    def peek_open(self) -> ViewOut | None:
        """The open view's beats as if a header closed it now, without changing the model.

        The pixel beats that the block can have sent so far match these, because a pixel
        leaves only once every neighbour it depends on has arrived.
        """
        view = self.open
        if view is None or view.dropped_view:
            return None
        out = replace(view.out)
        words = np.concatenate(view.words) if view.words else np.zeros(0, dtype=_U64)
        out.status = STATUS_UNTERMINATED
        self._form(out, words)
        return out

    @property
    def view_open(self) -> bool:
        return self.open is not None

    def closed_views(self) -> list[ViewOut]:
        """Accepted views that are closed, so their output is known."""
        if self.open is not None and not self.open.dropped_view:
            return self.views[:-1]
        return self.views
