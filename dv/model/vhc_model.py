"""Vihren-CAL transaction model."""

from __future__ import annotations

import zlib
from collections import deque
from dataclasses import dataclass

import numpy as np

# Geometry
CHAN_PER_CONV = 64
NUM_SLICES = 8
ROW_LEN = 128
VIEW_MOD = 1 << 16
COUNT_MAX = (1 << 32) - 1
HISTORY_CODE_MASK = 0x7FF
HISTORY_RUN_MAX = 31

# Registers
ID_VALUE = 0x56484301
REG_ID = 0x000
REG_BUILD = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_SWAP = 0x010
REG_COMPLETE = 0x014
REG_TABLE_ACTIVE = 0x018
REG_TABLE_VALID = 0x01C
REG_TABLE_OWNER = 0x020
REG_SAT_LEVEL = 0x024
REG_STUCK_VIEWS = 0x028
REG_GAIN_MIN = 0x02C
REG_GAIN_MAX = 0x030
REG_CAP_CFG = 0x040
REG_CAP_FRAMES = 0x044
REG_CAP_CMD = 0x048
REG_CAP_STATUS = 0x04C
REG_CAP_DISCARDED = 0x050
REG_CAP_DISCARD_LIMIT = 0x054
REG_DARK_DISTANCE = 0x058
REG_LEAK_THRESHOLD = 0x05C
REG_LEAK_COUNT = 0x060
REG_REJECT_LIMIT = 0x064
REG_FLAT_TARGET = 0x068
REG_FLAT_MIN = 0x06C
REG_TRK_CFG = 0x080
REG_TRK_OFS_LIMIT = 0x084
REG_TRK_INJ_LIMIT = 0x088
REG_TRK_OFS_STEP = 0x08C
REG_TRK_GAIN_STEP = 0x090
REG_TRK_GAIN_MIN = 0x094
REG_TRK_GAIN_MAX = 0x098
REG_TRK_INJ_TARGET = 0x09C
REG_TRK_INJ_RECIP = 0x0A0
REG_TRK_STATUS = 0x0A4
REG_IRQ_STATUS = 0x100
REG_IRQ_ENABLE = 0x104
REG_COUNT_BASE = 0x200
NUM_EVENTS = 32

CTRL_ENABLE = 1 << 0
CTRL_TRACK_ENABLE = 1 << 1
CTRL_INTERP_ENABLE = 1 << 2

STATUS_VIEW_OPEN = 1 << 0
STATUS_CAPTURE_ACTIVE = 1 << 1
STATUS_TRACKER_BUSY = 1 << 2
STATUS_INPUT_EMPTY = 1 << 3
STATUS_OUTPUT_EMPTY = 1 << 4
STATUS_SWAP_PENDING = 1 << 5

# Read-write registers: field mask and reset value
RW_REGISTERS = {
    REG_CTRL: (0x7, 0x4),
    REG_SAT_LEVEL: (0xFFFFF, 0xFFFFF),
    REG_STUCK_VIEWS: (0x1F, 16),
    REG_GAIN_MIN: (0xFFFFFF, 0x100000),
    REG_GAIN_MAX: (0xFFFFFF, 0xFFFFFF),
    REG_CAP_CFG: (0x13, 0),
    REG_CAP_FRAMES: (0x7FF, 256),
    REG_CAP_DISCARD_LIMIT: (0x7FF, 64),
    REG_DARK_DISTANCE: (0x1FFFF, 0x1000),
    REG_LEAK_THRESHOLD: (0x1FFFF, 0x400),
    REG_LEAK_COUNT: (0x7FF, 0),
    REG_REJECT_LIMIT: (0x3F, 32),
    REG_FLAT_TARGET: (0xFFFFF, 0x80000),
    REG_FLAT_MIN: (0xFFFFF, 0x100),
    REG_TRK_CFG: (0xFF0F, 0x0102),
    REG_TRK_OFS_LIMIT: (0xFFFFF, 0x1000),
    REG_TRK_INJ_LIMIT: (0xFFFFF, 0x1000),
    REG_TRK_OFS_STEP: (0xFFFF, 0x10),
    REG_TRK_GAIN_STEP: (0xFFFFFF, 0x4000),
    REG_TRK_GAIN_MIN: (0xFFFFFF, 0x780000),
    REG_TRK_GAIN_MAX: (0xFFFFFF, 0x880000),
    REG_TRK_INJ_TARGET: (0xFFFFF, 0x40000),
    REG_TRK_INJ_RECIP: (0xFFFFFFFF, 0x20000000),
    REG_IRQ_ENABLE: (0xFFFFFFFF, 0),
}
RO_REGISTERS = (
    REG_ID,
    REG_BUILD,
    REG_STATUS,
    REG_TABLE_ACTIVE,
    REG_TABLE_VALID,
    REG_TABLE_OWNER,
    REG_CAP_STATUS,
    REG_CAP_DISCARDED,
    REG_TRK_STATUS,
)
W1_REGISTERS = (REG_SWAP, REG_COMPLETE, REG_CAP_CMD)

# Events
EVENT_NAMES = (
    "CRC_ERR",
    "GAP",
    "MISSING",
    "SHORT",
    "LONG",
    "NO_TRAILER",
    "ORPHAN",
    "TAG_ERR",
    "SAT",
    "STUCK",
    "KV_SEQ",
    "VIEW_DROPPED",
    "GAIN_CLAMP",
    "AXI_ERROR",
    "AXI_GAIN_BAD",
    "CMD_REFUSED",
    "DARK_OUTLIER",
    "LEAK_FRAME",
    "FRAME_DISCARD",
    "REJECT_LIMIT",
    "FLAT_LOW",
    "FLAT_CLAMP",
    "FLAT_STICKY",
    "CAP_ERROR",
    "ARM_REFUSED",
    "TRK_FROZEN",
    "TRK_SKIP_CONV",
    "INTERP_FAIL",
    "CAP_DONE",
    "TRK_SWAP",
    "VIEW_OUT",
    "VIEW_IN",
)
EV = {name: index for index, name in enumerate(EVENT_NAMES)}

# Output trailer status
TRL_CRC_ERR = 1 << 0
TRL_SHORT = 1 << 1
TRL_LONG = 1 << 2
TRL_NO_TRAILER = 1 << 3
TRL_GAP = 1 << 4
TRL_KV_SEQ = 1 << 5
TRL_DARK_BANK = 1 << 6
TRL_FLAT_BANK = 1 << 7
TRL_SLICE_BANK = 1 << 8
TRL_SET = 1 << 9
TRL_DARK_VALID = 1 << 10
TRL_FLAT_VALID = 1 << 11
TRL_SLICE_VALID = 1 << 12
TRL_UNUSABLE = TRL_CRC_ERR | TRL_SHORT | TRL_LONG | TRL_NO_TRAILER

# Output sample flags
SMP_VALUE_MASK = 0xFFFFFF
SMP_SAT_IN = 1 << 24
SMP_STUCK = 1 << 25
SMP_TAG_ERR = 1 << 26
SMP_UNCAL = 1 << 27
SMP_BAD = 1 << 28
SMP_SAT_OUT = 1 << 29
SMP_INTERP = 1 << 30
SMP_INTERP_F = 1 << 31
VALUE_MIN = -(1 << 23)
VALUE_MAX = (1 << 23) - 1

# Tables in the SWAP, COMPLETE and status bit layout
TBL_DARK0 = 0
TBL_FLAT0 = 1
TBL_DARK1 = 2
TBL_FLAT1 = 3
TBL_SLICE = 4
NUM_TABLES = 5
TABLE_NAMES = ("dark0", "flat0", "dark1", "flat1", "slice")

# Table formats and identity values
OFFSET_MASK = 0xFFFFFF
GAIN_MASK = 0xFFFFFF
FLAT_BAD_BIT = 31
SLICE_OFFSET_MASK = 0xFFFF
SLICE_GAIN_SHIFT = 32
SLICE_GAIN_MASK = 0xFFFFFF
IDENTITY_GAIN = 1 << 22
IDENTITY_SLICE_GAIN = 1 << 23

# Table port
REGION_DARK = 0
REGION_FLAT = 1
REGION_SLICE = 2
REGION_MASK = 3
RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3
BURST_INCR = 1
AXI_SIZE_64 = 3

# Capture state and result codes
CAP_IDLE = 0
CAP_ARMED = 1
CAP_PASS = 2
CAP_DONE = 3
CAP_FAILED = 4
RESULT_NONE = 0
RESULT_OK = 1
RESULT_NO_PRIOR = 2
RESULT_BUSY = 3
RESULT_BAD_CONFIG = 4
RESULT_DISCARD_LIMIT = 5
RESULT_ABORTED = 6
CAP_MODE_DARK_MEAN = 0
CAP_MODE_DARK_MIN = 1
CAP_MODE_FLAT = 2


class ModelError(AssertionError):
    """The design did something the specification does not allow."""


class ModelGap(RuntimeError):
    """The model cannot predict this case (unbuilt unit or unknown memory content)."""


# Stream words


def crc32_words(words) -> int:
    """CRC-32 of 32-bit beats taken least significant byte first."""
    return zlib.crc32(np.asarray(words, dtype="<u4").tobytes())


def header_word(view: int, kv: int = 0, reserved: int = 0) -> int:
    return (view & 0xFFFF) | ((kv & 1) << 16) | ((reserved & 0x7FFF) << 17)


def slice_of(channels, view: int):
    return (np.asarray(channels) + view) & 7


def sample_words(codes, view: int, tags=None, reserved=None) -> np.ndarray:
    """Sample beats for channels 0.. of a view, tags computed unless given."""
    codes = np.asarray(codes, dtype=np.int64) & 0xFFFFF
    if tags is None:
        tags = slice_of(np.arange(codes.size), view)
    words = codes | ((np.asarray(tags, dtype=np.int64) & 7) << 20)
    if reserved is not None:
        words |= (np.asarray(reserved, dtype=np.int64) & 0x1FF) << 23
    return words.astype(np.uint32)


@dataclass
class Beats:
    """A run of input or output beats."""

    data: np.ndarray
    user: np.ndarray
    last: np.ndarray

    @staticmethod
    def empty() -> Beats:
        return Beats(np.zeros(0, np.uint32), np.zeros(0, bool), np.zeros(0, bool))

    @staticmethod
    def concat(parts) -> Beats:
        parts = list(parts)
        if not parts:
            return Beats.empty()
        return Beats(
            np.concatenate([part.data for part in parts]).astype(np.uint32),
            np.concatenate([part.user for part in parts]).astype(bool),
            np.concatenate([part.last for part in parts]).astype(bool),
        )

    def __len__(self) -> int:
        return int(self.data.size)


def view_beats(
    view: int,
    codes,
    kv: int = 0,
    tags=None,
    header=None,
    crc=None,
    trailer: bool = True,
) -> Beats:
    """Frame a view: header, samples and (unless told not to) the CRC trailer."""
    head = header_word(view, kv) if header is None else header
    samples = sample_words(codes, view, tags)
    words = np.concatenate([np.array([head], np.uint32), samples])
    if trailer:
        words = np.concatenate([words, np.array([crc32_words(words) if crc is None else crc], np.uint32)])
    size = words.size
    user = np.zeros(size, bool)
    user[0] = True
    last = np.zeros(size, bool)
    if trailer:
        last[-1] = True
    return Beats(words, user, last)


def loose_beats(words, last: bool = False) -> Beats:
    """Beats with tuser low, for orphans and hand-made framing."""
    words = np.asarray(words, dtype=np.uint32)
    return Beats(words, np.zeros(words.size, bool), np.full(words.size, last, bool))


# Table words


def table_address(region: int, set_index: int, bank: int, index: int) -> int:
    return (region << 20) | (set_index << 19) | (bank << 18) | (index << 3)


def to_signed(value, bits: int):
    value = np.asarray(value, dtype=np.int64) & ((1 << bits) - 1)
    return np.where(value >= 1 << (bits - 1), value - (1 << bits), value)


def dark_words(offsets) -> np.ndarray:
    return np.asarray(offsets, dtype=np.uint64) & np.uint64(OFFSET_MASK)


def flat_words(gains, bad=None) -> np.ndarray:
    words = np.asarray(gains, dtype=np.uint64) & np.uint64(GAIN_MASK)
    if bad is not None:
        words |= np.asarray(bad, dtype=np.uint64) << np.uint64(FLAT_BAD_BIT)
    return words


def slice_words(offsets, gains) -> np.ndarray:
    low = np.asarray(offsets, dtype=np.int64).astype(np.uint64) & np.uint64(SLICE_OFFSET_MASK)
    high = (np.asarray(gains, dtype=np.uint64) & np.uint64(SLICE_GAIN_MASK)) << np.uint64(SLICE_GAIN_SHIFT)
    return low | high


# Records


@dataclass
class InputView:
    """One view as ingest sees it, before the tables are applied."""

    index: int
    header: int
    view: int
    kv: int
    set: int
    dropped: bool
    words: np.ndarray
    tag_err: np.ndarray
    sat_in: np.ndarray
    stuck: np.ndarray
    status: int = 0
    closed: bool = False
    gain_min: int = 0
    gain_max: int = 0
    interp_enable: bool = True
    track_open: bool = False
    tracking: object = None

    @property
    def samples(self) -> int:
        return int(self.words.size)

    @property
    def codes(self) -> np.ndarray:
        return (self.words & 0xFFFFF).astype(np.int64)


@dataclass
class TableImage:
    """Content of one table bank, frozen when a swap of it was requested."""

    values: dict
    written: dict


@dataclass
class SwapRecord:
    table: int
    bank: int
    valid: bool
    image: TableImage
    may_from: int
    must_from: int | None = None


@dataclass
class ViewTables:
    """Tables a view used, as its trailer reports them and the model accepts them."""

    set: int
    banks: tuple
    valid: tuple
    offset: np.ndarray | None = None
    gain: np.ndarray | None = None
    bad: np.ndarray | None = None
    slice_offset: np.ndarray | None = None
    slice_gain: np.ndarray | None = None


@dataclass
class CorrectResult:
    words: np.ndarray
    value: np.ndarray
    reference: np.ndarray
    gain_clamp: int = 0
    interp_fail: int = 0
    corrected: np.ndarray | None = None


@dataclass
class CaptureState:
    state: int = CAP_IDLE
    result: int = RESULT_NONE
    accepted: int = 0
    discarded: int = 0
    mode: int = 0
    set: int = 0


def dark_table(set_index: int) -> int:
    return TBL_DARK0 + 2 * set_index


def flat_table(set_index: int) -> int:
    return TBL_FLAT0 + 2 * set_index


class VhcModel:
    """Ingest, tables, registers, events and correction of one block."""

    def __init__(
        self,
        num_sets: int,
        num_conv: int,
        capture_built: bool = False,
        tracker_built: bool = False,
        badchan_built: bool = False,
    ):
        if capture_built:
            raise ModelGap("the capture engines are not modelled yet")
        assert num_sets in (1, 2)
        assert 2 <= num_conv <= 512 and num_conv % 2 == 0
        self.num_sets = num_sets
        self.num_conv = num_conv
        self.num_chan = CHAN_PER_CONV * num_conv
        self.num_slice_entries = NUM_SLICES * num_conv
        self.num_mask_words = (num_conv + 63) // 64
        self.capture_built = capture_built
        self.tracker_built = tracker_built
        self.badchan_built = badchan_built
        self.table_exists = 0x13 if num_sets == 1 else 0x1F

        # Memories keep their content across reset
        shape = (num_sets, 2, self.num_chan)
        slice_shape = (num_sets, 2, self.num_slice_entries)
        self.dark_offset = np.zeros(shape, np.int64)
        self.dark_written = np.zeros(shape, bool)
        self.flat_gain = np.zeros(shape, np.int64)
        self.flat_bad = np.zeros(shape, bool)
        self.flat_written = np.zeros(shape, bool)
        self.slice_offset = np.zeros(slice_shape, np.int64)
        self.slice_gain = np.zeros(slice_shape, np.int64)
        self.slice_written = np.zeros(slice_shape, bool)
        self.history_code = np.zeros((2, self.num_chan), np.int64)
        self.history_run = np.zeros((2, self.num_chan), np.int64)
        self.tracker = None
        self.reset()
        if tracker_built:
            from model.vhc_tracker_model import TrackerModel

            self.tracker = TrackerModel(self)

    # Reset

    def reset(self) -> None:
        """Return every piece of control state to its reset value."""
        self.regs = {offset: reset for offset, (_, reset) in RW_REGISTERS.items()}
        self.counts = [0] * NUM_EVENTS
        self.irq_status = 0
        self.mask_words = [self._mask_reset(word) for word in range(self.num_mask_words)]

        # Real-time table state
        self.active = [0] * NUM_TABLES
        self.complete = [[False, False] for _ in range(NUM_TABLES)]
        self.slice_complete = [[False, False] for _ in range(self.num_sets)]
        self.slice_half_written = [[False, False] for _ in range(self.num_sets)]
        self.pending = [False] * NUM_TABLES
        self.capture = CaptureState()

        # Table state along the view sequence
        self.view_bank = [0] * NUM_TABLES
        self.view_valid = [False] * NUM_TABLES
        self.view_valid[TBL_SLICE] = (False,) * self.num_sets
        self.view_image = [None] * NUM_TABLES
        self.swap_records = [deque() for _ in range(NUM_TABLES)]
        self.first_unfinished_view = 0

        # Ingest state
        self.in_view = False
        self.open_view = None
        self.open_crc = 0
        self.open_received = 0
        self.open_long = False
        self.open_parts = []
        self.expected_view = None
        self.previous_kv = None
        self.views_opened = 0
        self.primed = [False, False]
        self.views = []
        if self.tracker is not None:
            self.tracker.reset()

    def _mask_reset(self, word: int) -> int:
        count = min(64, self.num_conv - 64 * word)
        return (1 << count) - 1

    # Events

    def count(self, event, amount: int = 1) -> None:
        index = EV[event] if isinstance(event, str) else event
        if amount <= 0:
            return
        self.counts[index] = min(COUNT_MAX, self.counts[index] + int(amount))
        self.irq_status |= 1 << index

    @property
    def irq(self) -> bool:
        return bool(self.irq_status & self.regs[REG_IRQ_ENABLE])

    # Register fields

    @property
    def enable(self) -> bool:
        return bool(self.regs[REG_CTRL] & CTRL_ENABLE)

    @property
    def track_enable(self) -> bool:
        return bool(self.regs[REG_CTRL] & CTRL_TRACK_ENABLE)

    @property
    def interp_enable(self) -> bool:
        return bool(self.regs[REG_CTRL] & CTRL_INTERP_ENABLE)

    # Ownership

    def _capture_armed(self) -> bool:
        return self.capture.state in (CAP_ARMED, CAP_PASS)

    def _captured_table(self) -> int:
        if self.capture.mode == CAP_MODE_FLAT:
            return flat_table(self.capture.set)
        return dark_table(self.capture.set)

    def owned_bits(self) -> int:
        bits = 0
        if self._capture_armed():
            bits |= 1 << self._captured_table()
        if self.track_enable:
            bits |= 1 << TBL_SLICE
        return bits & self.table_exists

    def locked_bits(self) -> int:
        if not self._capture_armed():
            return 0
        return (1 << dark_table(self.capture.set)) & self.table_exists

    def _complete_state(self, table: int, bank: int):
        """Complete bit of a bank, or for the slice table a tuple with one bit per set."""
        if table == TBL_SLICE:
            return tuple(self.slice_complete[set_index][bank] for set_index in range(self.num_sets))
        return self.complete[table][bank]

    def valid_bits(self) -> int:
        """TABLE_VALID: bits 0 to 3 the channel tables, 4 + set the slice table of each set."""
        bits = 0
        for table in range(TBL_SLICE):
            if self.complete[table][self.active[table]]:
                bits |= 1 << table
        bits &= self.table_exists
        for set_index, complete in enumerate(self._complete_state(TBL_SLICE, self.active[TBL_SLICE])):
            if complete:
                bits |= 1 << (TBL_SLICE + set_index)
        return bits

    def table_valid(self, table: int) -> bool:
        return bool(self.valid_bits() >> table & 1)

    # Register port

    def _known_register(self, offset: int) -> bool:
        if offset in RW_REGISTERS or offset in RO_REGISTERS or offset in W1_REGISTERS:
            return True
        if offset == REG_IRQ_STATUS:
            return True
        return REG_COUNT_BASE <= offset < REG_COUNT_BASE + 4 * NUM_EVENTS

    def status_value(self, idle: bool = True) -> int:
        """STATUS with both FIFOs empty, as it reads while the block is idle."""
        value = 0
        if self.in_view:
            value |= STATUS_VIEW_OPEN
        if self._capture_armed():
            value |= STATUS_CAPTURE_ACTIVE
        if idle:
            value |= STATUS_INPUT_EMPTY | STATUS_OUTPUT_EMPTY
        if any(self.pending):
            value |= STATUS_SWAP_PENDING
        return value

    def apb_read(self, addr: int) -> tuple[int, bool]:
        """Read one register; the value is the idle value for the dynamic ones."""
        offset = addr & 0xFFC
        if not self._known_register(offset):
            return 0, True
        if offset in RW_REGISTERS:
            return self.regs[offset], False
        if offset >= REG_COUNT_BASE:
            return self.counts[(offset - REG_COUNT_BASE) // 4], False
        if offset == REG_ID:
            return ID_VALUE, False
        if offset == REG_BUILD:
            return self.num_sets | (self.num_conv << 16), False
        if offset == REG_STATUS:
            return self.status_value(), False
        if offset == REG_SWAP:
            return sum(1 << table for table in range(NUM_TABLES) if self.pending[table]), False
        if offset == REG_COMPLETE:
            bits = 0
            for table in range(TBL_SLICE):
                if self.complete[table][1 - self.active[table]]:
                    bits |= 1 << table
            if all(self._complete_state(TBL_SLICE, 1 - self.active[TBL_SLICE])):
                bits |= 1 << TBL_SLICE
            return bits & self.table_exists, False
        if offset == REG_TABLE_ACTIVE:
            return sum(self.active[table] << table for table in range(NUM_TABLES)) & self.table_exists, False
        if offset == REG_TABLE_VALID:
            return self.valid_bits(), False
        if offset == REG_TABLE_OWNER:
            return self.owned_bits() | (self.locked_bits() << 8), False
        if offset == REG_CAP_CMD:
            return 0, False
        if offset == REG_CAP_STATUS:
            cap = self.capture
            return cap.state | (cap.result << 4) | (cap.accepted << 16), False
        if offset == REG_CAP_DISCARDED:
            return self.capture.discarded, False
        if offset == REG_TRK_STATUS:
            return 0, False
        if offset == REG_IRQ_STATUS:
            return self.irq_status, False
        raise AssertionError(f"register {offset:#05x} has no read rule")

    def unspecified_bits(self, addr: int) -> int:
        """Read bits whose value the specification leaves open."""
        return 0

    def apb_write(self, addr: int, data: int, strb: int = 0xF) -> bool:
        """Write one register; returns pslverr."""
        offset = addr & 0xFFC
        data &= 0xFFFFFFFF
        if not self._known_register(offset) or strb != 0xF:
            return True
        if offset in RW_REGISTERS:
            mask, _ = RW_REGISTERS[offset]
            value = data & mask
            if offset == REG_TRK_CFG:
                interval = (value >> 8) & 0xFF
                if interval % 2 == 0:
                    interval += 1
                value = (value & 0xF) | (interval << 8)
            self.regs[offset] = value
            if offset == REG_CTRL and self.tracker is not None and not value & CTRL_TRACK_ENABLE:
                self.tracker.stopped()
        elif offset >= REG_COUNT_BASE:
            self.counts[(offset - REG_COUNT_BASE) // 4] = 0
        elif offset == REG_IRQ_STATUS:
            self.irq_status &= ~data
        elif offset == REG_SWAP:
            self._request_swaps(data)
        elif offset == REG_COMPLETE:
            self._mark_complete(data)
        elif offset == REG_CAP_CMD:
            self._capture_command(data)
        return False

    # Swaps

    def _request_swaps(self, data: int) -> None:
        refused = False
        blocked = self.owned_bits() | self.locked_bits()
        for table in range(NUM_TABLES):
            if not (data & self.table_exists) >> table & 1:
                continue
            if blocked >> table & 1:
                refused = True
                continue
            if self.pending[table]:
                continue
            self.pending[table] = True
            shadow = 1 - self.active[table]
            self.swap_records[table].append(
                SwapRecord(
                    table=table,
                    bank=shadow,
                    valid=self._complete_state(table, shadow),
                    image=self._image(table, shadow),
                    may_from=self.first_unfinished_view,
                )
            )
        if refused:
            self.count("CMD_REFUSED")

    def _mark_complete(self, data: int) -> None:
        refused = False
        owned = self.owned_bits()
        for table in range(NUM_TABLES):
            if not (data & self.table_exists) >> table & 1:
                continue
            if owned >> table & 1:
                refused = True
                continue
            shadow = 1 - self.active[table]
            if table == TBL_SLICE:
                # Only a half written since reset can be marked complete
                for set_index in range(self.num_sets):
                    if self.slice_half_written[set_index][shadow]:
                        self.slice_complete[set_index][shadow] = True
            else:
                self.complete[table][shadow] = True
            if self.pending[table] and self.swap_records[table]:
                self.swap_records[table][-1].valid = self._complete_state(table, shadow)
        if refused:
            self.count("CMD_REFUSED")

    def take_swaps(self, bits: int, must_from: int) -> None:
        """The design showed these swaps taken; views from must_from on use the new banks."""
        for table in range(NUM_TABLES):
            if bits >> table & 1 and self.pending[table]:
                self.pending[table] = False
                self.active[table] ^= 1
                records = self.swap_records[table]
                if records and records[-1].must_from is None:
                    records[-1].must_from = must_from

    def settle(self) -> None:
        """Take every pending swap, as the block does when no view is open."""
        self.take_swaps((1 << NUM_TABLES) - 1, self.views_opened)

    def _image(self, table: int, bank: int) -> TableImage:
        if table == TBL_SLICE:
            return TableImage(
                values={
                    "offset": self.slice_offset[:, bank].copy(),
                    "gain": self.slice_gain[:, bank].copy(),
                },
                written={"slice": self.slice_written[:, bank].copy()},
            )
        set_index = table // 2
        if table % 2 == 0:
            return TableImage(
                values={"offset": self.dark_offset[set_index, bank].copy()},
                written={"dark": self.dark_written[set_index, bank].copy()},
            )
        return TableImage(
            values={
                "gain": self.flat_gain[set_index, bank].copy(),
                "bad": self.flat_bad[set_index, bank].copy(),
            },
            written={"flat": self.flat_written[set_index, bank].copy()},
        )

    def _view_valid(self, table: int, set_index: int) -> bool:
        valid = self.view_valid[table]
        return bool(valid[set_index] if table == TBL_SLICE else valid)

    def _apply_record(self, table: int) -> None:
        record = self.swap_records[table].popleft()
        self.view_bank[table] = record.bank
        self.view_valid[table] = record.valid
        self.view_image[table] = record.image

    def resolve_tables(self, view: InputView, trailer: int) -> ViewTables:
        """Accept the banks a view reports if the swap rules allow them; return their content."""
        index = view.index
        for table in range(NUM_TABLES):
            records = self.swap_records[table]
            while records and records[0].must_from is not None and records[0].must_from <= index:
                self._apply_record(table)

        reported_set = trailer >> 9 & 1
        if reported_set != view.set:
            raise ModelError(f"view {index}: trailer SET {reported_set}, expected {view.set}")
        used = (
            (dark_table(view.set), trailer >> 6 & 1, trailer >> 10 & 1),
            (flat_table(view.set), trailer >> 7 & 1, trailer >> 11 & 1),
            (TBL_SLICE, trailer >> 8 & 1, trailer >> 12 & 1),
        )
        for table, bank, valid in used:
            if bank != self.view_bank[table]:
                records = self.swap_records[table]
                if records and records[0].may_from <= index and records[0].bank == bank:
                    self._apply_record(table)
                else:
                    window = [(rec.bank, rec.may_from, rec.must_from) for rec in records]
                    raise ModelError(
                        f"view {index}: {TABLE_NAMES[table]} bank {bank} not allowed "
                        f"(current {self.view_bank[table]}, pending bank/may/must {window})"
                    )
            expected_valid = self._view_valid(table, view.set)
            if bool(valid) != expected_valid:
                raise ModelError(
                    f"view {index}: {TABLE_NAMES[table]} valid {valid} on bank {bank}, "
                    f"expected {int(expected_valid)}"
                )

        slice_valid = self._view_valid(TBL_SLICE, view.set)
        tables = ViewTables(
            set=view.set,
            banks=tuple(bank for _, bank, _ in used),
            valid=(self.view_valid[used[0][0]], self.view_valid[used[1][0]], slice_valid),
        )
        count = view.samples
        dark, flat = dark_table(view.set), flat_table(view.set)
        if self.view_valid[dark]:
            image = self._need(self.view_image[dark], "dark", slice(0, count), index)
            tables.offset = image.values["offset"][:count]
        if self.view_valid[flat]:
            image = self._need(self.view_image[flat], "flat", slice(0, count), index)
            tables.gain = image.values["gain"][:count]
            tables.bad = image.values["bad"][:count]
        if slice_valid:
            converters = (count + CHAN_PER_CONV - 1) // CHAN_PER_CONV
            image = self.view_image[TBL_SLICE]
            if image is None or not image.written["slice"][view.set, : NUM_SLICES * converters].all():
                raise ModelGap(f"view {index}: valid slice table with entries never written")
            tables.slice_offset = image.values["offset"][view.set]
            tables.slice_gain = image.values["gain"][view.set]
        return tables

    @staticmethod
    def _need(image, name, span, index):
        if image is None or not image.written[name][span].all():
            raise ModelGap(f"view {index}: valid {name} table with entries never written")
        return image

    # Captures (register side)

    def _capture_command(self, data: int) -> None:
        if data & 1:
            self._arm()
        if data & 2 and self.capture.state == CAP_ARMED:
            self.capture.state = CAP_IDLE
            self.capture.result = RESULT_ABORTED

    def _arm(self) -> None:
        config = self.regs[REG_CAP_CFG]
        mode = config & 3
        set_index = config >> 4 & 1
        frames = self.regs[REG_CAP_FRAMES]
        cap = self.capture
        reason = None
        if self._capture_armed():
            reason = RESULT_BUSY
        elif mode == 3 or set_index >= self.num_sets or not 64 <= frames <= 1024:
            reason = RESULT_BAD_CONFIG
        else:
            target = flat_table(set_index) if mode == CAP_MODE_FLAT else dark_table(set_index)
            if self.pending[target] or self.pending[dark_table(set_index)]:
                reason = RESULT_BUSY
            elif mode != CAP_MODE_DARK_MIN and not self.table_valid(dark_table(set_index)):
                reason = RESULT_NO_PRIOR
        if reason is not None:
            cap.result = reason
            self.count("ARM_REFUSED")
            return
        self.capture = CaptureState(state=CAP_ARMED, result=RESULT_NONE, mode=mode, set=set_index)

    # Table port

    def decode(self, addr: int):
        """Region, set, bank and index of a table address, or None when undefined."""
        if addr >> 23 & 1 or addr & 7:
            return None
        region = addr >> 20 & 7
        set_index = addr >> 19 & 1
        bank = addr >> 18 & 1
        index = addr >> 3 & 0x7FFF
        if region in (REGION_DARK, REGION_FLAT):
            size = self.num_chan
        elif region == REGION_SLICE:
            size = self.num_slice_entries
        elif region == REGION_MASK:
            if set_index or bank:
                return None
            size = self.num_mask_words
        else:
            return None
        if set_index >= self.num_sets or index >= size:
            return None
        return region, set_index, bank, index

    @staticmethod
    def _table_of(region: int, set_index: int) -> int:
        if region == REGION_SLICE:
            return TBL_SLICE
        return dark_table(set_index) if region == REGION_DARK else flat_table(set_index)

    def axi_write(self, addr: int, words, burst: int = BURST_INCR, size: int = AXI_SIZE_64, strb=0xFF) -> int:
        """One write burst; returns the burst's response."""
        words = [int(word) & ((1 << 64) - 1) for word in words]
        strobes = list(strb) if isinstance(strb, (list, tuple)) else [strb] * len(words)
        worst = RESP_OKAY
        for beat, (word, strobe) in enumerate(zip(words, strobes)):
            if burst != BURST_INCR or size != AXI_SIZE_64:
                resp = RESP_SLVERR
            else:
                resp = self._write_beat((addr + 8 * beat) & 0xFFFFFF, word, strobe)
            if resp != RESP_OKAY:
                self.count("AXI_ERROR")
            worst = max(worst, resp)
        return worst

    def _write_beat(self, addr: int, word: int, strobe: int) -> int:
        decoded = self.decode(addr)
        if decoded is None:
            return RESP_DECERR
        if strobe != 0xFF:
            return RESP_SLVERR
        region, set_index, bank, index = decoded
        if region == REGION_MASK:
            self.mask_words[index] = word & self._mask_reset(index)
            return RESP_OKAY
        table = self._table_of(region, set_index)
        if bank == self.active[table] or self.owned_bits() >> table & 1 or self.pending[table]:
            return RESP_SLVERR
        if region == REGION_DARK:
            self.dark_offset[set_index, bank, index] = word & OFFSET_MASK
            self.dark_written[set_index, bank, index] = True
        elif region == REGION_FLAT:
            gain = word & GAIN_MASK
            bad = bool(word >> FLAT_BAD_BIT & 1)
            if not self.regs[REG_GAIN_MIN] <= gain <= self.regs[REG_GAIN_MAX]:
                bad = True
                self.count("AXI_GAIN_BAD")
            self.flat_gain[set_index, bank, index] = gain
            self.flat_bad[set_index, bank, index] = bad
            self.flat_written[set_index, bank, index] = True
        else:
            self.slice_offset[set_index, bank, index] = word & SLICE_OFFSET_MASK
            self.slice_gain[set_index, bank, index] = word >> SLICE_GAIN_SHIFT & SLICE_GAIN_MASK
            self.slice_written[set_index, bank, index] = True
            self.slice_half_written[set_index][bank] = True
            self.slice_complete[set_index][bank] = False
            return RESP_OKAY
        self.complete[table][bank] = False
        return RESP_OKAY

    def axi_read(self, addr: int, nbeats: int, burst: int = BURST_INCR, size: int = AXI_SIZE_64):
        """One read burst; returns [(data or None when the memory was never written, rresp)]."""
        beats = []
        for beat in range(nbeats):
            if burst != BURST_INCR or size != AXI_SIZE_64:
                beats.append((0, RESP_SLVERR))
                self.count("AXI_ERROR")
                continue
            decoded = self.decode((addr + 8 * beat) & 0xFFFFFF)
            if decoded is None:
                beats.append((0, RESP_DECERR))
                self.count("AXI_ERROR")
                continue
            beats.append((self.stored_entry(*decoded), RESP_OKAY))
        return beats

    def stored_entry(self, region: int, set_index: int, bank: int, index: int):
        if region == REGION_MASK:
            return self.mask_words[index]
        if region == REGION_DARK:
            if not self.dark_written[set_index, bank, index]:
                return None
            return int(self.dark_offset[set_index, bank, index])
        if region == REGION_FLAT:
            if not self.flat_written[set_index, bank, index]:
                return None
            gain = int(self.flat_gain[set_index, bank, index])
            return gain | (int(self.flat_bad[set_index, bank, index]) << FLAT_BAD_BIT)
        if not self.slice_written[set_index, bank, index]:
            return None
        offset = int(self.slice_offset[set_index, bank, index])
        return offset | (int(self.slice_gain[set_index, bank, index]) << SLICE_GAIN_SHIFT)

    # Ingest

    def ingest(self, beats: Beats) -> list[InputView]:
        """Run input beats, in the order the block accepts them, through framing and checks."""
        data = np.asarray(beats.data, dtype=np.uint32)
        user = np.asarray(beats.user, dtype=bool)
        last = np.asarray(beats.last, dtype=bool) & ~user
        closed = []
        framing = np.flatnonzero(user | last)
        start = 0
        for position in list(framing) + [data.size]:
            if position > start:
                self._samples(data[start:position])
            if position == data.size:
                break
            if user[position]:
                if self.in_view:
                    closed.append(self._close(None))
                self._open(int(data[position]))
            elif self.in_view:
                closed.append(self._close(int(data[position])))
            else:
                self.count("ORPHAN")
            start = position + 1
        return closed

    def _open(self, word: int) -> None:
        index = self.views_opened
        self.views_opened += 1
        view_number = word & 0xFFFF
        kv = word >> 16 & 1
        status = 0
        if self.num_sets == 2 and self.previous_kv is not None and self.previous_kv == kv:
            status |= TRL_KV_SEQ
            self.count("KV_SEQ")
        self.previous_kv = kv
        dropped = not self.enable
        self.count("VIEW_IN")
        if dropped:
            self.count("VIEW_DROPPED")
        if self.capture.state == CAP_ARMED and not self.capture_built:
            raise ModelGap("views during an armed capture need the capture model")
        if self.track_enable and not self.tracker_built:
            raise ModelGap("views with tracking enabled need the tracker model")
        self.open_view = InputView(
            index=index,
            header=word,
            view=view_number,
            kv=kv,
            set=kv if self.num_sets == 2 else 0,
            dropped=dropped,
            words=np.zeros(0, np.uint32),
            tag_err=np.zeros(0, bool),
            sat_in=np.zeros(0, bool),
            stuck=np.zeros(0, bool),
            status=status,
            gain_min=self.regs[REG_GAIN_MIN],
            gain_max=self.regs[REG_GAIN_MAX],
            interp_enable=self.interp_enable,
            track_open=self.track_enable,
        )
        self.in_view = True
        self.open_crc = zlib.crc32(np.array([word], "<u4").tobytes())
        self.open_received = 0
        self.open_long = False
        self.open_parts = []

    def _samples(self, words: np.ndarray) -> None:
        if not self.in_view:
            self.count("ORPHAN", words.size)
            return
        self.open_crc = zlib.crc32(words.astype("<u4").tobytes(), self.open_crc)
        first = self.open_received
        room = max(0, self.num_chan - first)
        forwarded = words[:room]
        if words.size > room:
            self.open_long = True
        self.open_received += words.size
        if forwarded.size == 0:
            return

        # Checks
        view = self.open_view
        channels = np.arange(first, first + forwarded.size)
        codes = (forwarded & 0xFFFFF).astype(np.int64)
        tags = (forwarded >> 20 & 7).astype(np.int64)
        tag_err = tags != ((channels + view.view) & 7)
        sat_in = codes >= self.regs[REG_SAT_LEVEL]

        # Stuck history
        own = view.index % 2
        other = 1 - own
        low = codes & HISTORY_CODE_MASK
        if self.primed[other]:
            previous_code = self.history_code[other, channels]
            previous_run = self.history_run[other, channels]
            run = np.where(previous_code == low, np.minimum(previous_run + 1, HISTORY_RUN_MAX), 0)
        else:
            run = np.zeros(forwarded.size, np.int64)
        stuck_views = self.regs[REG_STUCK_VIEWS]
        stuck = (run >= stuck_views) if stuck_views else np.zeros(forwarded.size, bool)
        self.history_code[own, channels] = low
        self.history_run[own, channels] = run

        self.count("TAG_ERR", int(tag_err.sum()))
        self.count("SAT", int(sat_in.sum()))
        self.count("STUCK", int(stuck.sum()))
        self.open_parts.append((forwarded.astype(np.uint32), tag_err, sat_in, stuck))

    def _close(self, trailer_word) -> InputView:
        view = self.open_view
        parts = self.open_parts
        if parts:
            view.words = np.concatenate([part[0] for part in parts])
            view.tag_err = np.concatenate([part[1] for part in parts])
            view.sat_in = np.concatenate([part[2] for part in parts])
            view.stuck = np.concatenate([part[3] for part in parts])
        status = view.status
        if view.samples < self.num_chan:
            status |= TRL_SHORT
            self.count("SHORT")
        if self.open_long:
            status |= TRL_LONG
            self.count("LONG")
        if trailer_word is None:
            status |= TRL_NO_TRAILER
            self.count("NO_TRAILER")
            self._advance_expected()
        elif trailer_word != self.open_crc:
            status |= TRL_CRC_ERR
            self.count("CRC_ERR")
            self._advance_expected()
        else:
            if self.expected_view is not None and view.view != self.expected_view:
                status |= TRL_GAP
                self.count("GAP")
                self.count("MISSING", (view.view - self.expected_view) % VIEW_MOD)
            self.expected_view = (view.view + 1) % VIEW_MOD
        if view.samples == self.num_chan:
            self.primed[view.index % 2] = True
        view.status = status
        view.closed = True
        if self.tracker is not None:
            view.tracking = self.tracker.snapshot(view)
        self.in_view = False
        self.open_view = None
        self.open_parts = []
        self.views.append(view)
        return view

    def _advance_expected(self) -> None:
        if self.expected_view is not None:
            self.expected_view = (self.expected_view + 1) % VIEW_MOD

    # Correction

    def expected_trailer(self, view: InputView, tables: ViewTables) -> int:
        word = view.status & 0x3F
        word |= tables.banks[0] << 6 | tables.banks[1] << 7 | tables.banks[2] << 8
        word |= view.set << 9
        word |= int(tables.valid[0]) << 10 | int(tables.valid[1]) << 11 | int(tables.valid[2]) << 12
        return word | view.samples << 16

    def correct(self, view: InputView, tables: ViewTables) -> CorrectResult:
        """Exact integer correction of one view, flags included, plus the float64 reference."""
        count = view.samples
        channels = np.arange(count)
        code = view.codes
        if tables.offset is not None:
            offset = tables.offset.astype(np.int64)
        else:
            offset = np.zeros(count, np.int64)
        if tables.gain is not None:
            gain = tables.gain.astype(np.int64)
            bad = tables.bad.astype(bool)
        else:
            gain = np.full(count, IDENTITY_GAIN, np.int64)
            bad = np.zeros(count, bool)
        entry = (channels // CHAN_PER_CONV) * NUM_SLICES + ((channels + view.view) & 7)
        if tables.slice_offset is not None:
            slice_offset = to_signed(tables.slice_offset[entry], 16)
            slice_gain = tables.slice_gain[entry].astype(np.int64)
        else:
            slice_offset = np.zeros(count, np.int64)
            slice_gain = np.full(count, IDENTITY_SLICE_GAIN, np.int64)

        # Integer datapath
        diff = 16 * code - offset - slice_offset
        scaled = (diff * slice_gain + (1 << 20)) >> 21
        full = (scaled * gain + (1 << 27)) >> 28
        value = np.clip(full, VALUE_MIN, VALUE_MAX)
        sat_out = value != full

        # Real-valued reference
        reference = (
            (code - offset / 16.0 - slice_offset / 16.0)
            * (slice_gain / float(1 << 23))
            * (gain / float(1 << 22))
        )

        # Flags
        outside = (gain < view.gain_min) | (gain > view.gain_max)
        flat_valid = tables.gain is not None
        flagged_bad = flat_valid & (bad | outside)
        gain_clamp = int((flat_valid & ~bad & outside).sum())
        uncal = not all(tables.valid)
        flags = np.zeros(count, np.int64)
        flags |= np.where(view.sat_in, SMP_SAT_IN, 0)
        flags |= np.where(view.stuck, SMP_STUCK, 0)
        flags |= np.where(view.tag_err, SMP_TAG_ERR, 0)
        flags |= SMP_UNCAL if uncal else 0
        flags |= np.where(flagged_bad, SMP_BAD, 0)
        flags |= np.where(sat_out, SMP_SAT_OUT, 0)

        # Bad-channel handler
        corrected = value
        interp_fail = 0
        if self.badchan_built and view.interp_enable:
            needs = flagged_bad | view.stuck | view.tag_err
            value, replaced, failed = interpolate_rows(value, needs)
            flags |= np.where(replaced, SMP_INTERP, 0)
            flags |= np.where(failed, SMP_INTERP_F, 0)
            interp_fail = int(failed.sum())

        words = ((value & SMP_VALUE_MASK) | flags).astype(np.uint32)
        return CorrectResult(
            words=words,
            value=value,
            reference=reference,
            gain_clamp=gain_clamp,
            interp_fail=interp_fail,
            corrected=corrected,
        )

    def account_output(self, result: CorrectResult) -> None:
        """Count the events of a view that left the block."""
        self.count("GAIN_CLAMP", result.gain_clamp)
        self.count("INTERP_FAIL", result.interp_fail)
        self.count("VIEW_OUT")

    def track(self, view: InputView, tables: ViewTables, result: CorrectResult):
        """Hand a view that left the block to the tracker; returns its decision."""
        if self.tracker is None:
            return None
        return self.tracker.observe(view, tables, result)


def interpolate_rows(value: np.ndarray, needs: np.ndarray):
    """Replace bad channels by their nearest good neighbours within each row."""
    count = value.size
    value = value.copy()
    replaced = np.zeros(count, bool)
    failed = np.zeros(count, bool)
    for start in range(0, count, ROW_LEN):
        stop = min(count, start + ROW_LEN)
        row = value[start:stop].copy()
        bad = needs[start:stop]
        if not bad.any():
            continue
        position = np.arange(stop - start)
        left = np.maximum.accumulate(np.where(bad, -1, position))
        right = np.minimum.accumulate(np.where(bad, stop - start, position)[::-1])[::-1]
        has_left = left >= 0
        has_right = right < stop - start
        left_value = row[np.clip(left, 0, None)]
        right_value = row[np.clip(right, None, stop - start - 1)]
        both = (left_value + right_value + 1) >> 1
        new = np.where(has_left & has_right, both, np.where(has_left, left_value, right_value))
        fix = bad & (has_left | has_right)
        row_out = np.where(fix, new, row)
        value[start:stop] = row_out
        replaced[start:stop] = fix
        failed[start:stop] = bad & ~(has_left | has_right)
    return value, replaced, failed


@dataclass
class FloatStats:
    """Distance of the integer results from the real-valued result, computed in float64.

    A saturated sample is judged against the real value clipped to the output range, and
    every other sample against the real value itself. ``beyond`` counts samples more than
    1 LSB from it, and ``off_by_one`` those that differ by 1 from the real value rounded.
    """

    samples: int = 0
    worst: float = 0.0
    off_by_one: int = 0
    beyond: int = 0

    def add(self, value: np.ndarray, reference: np.ndarray, saturated: np.ndarray) -> None:
        value = np.asarray(value, np.int64)
        judged = np.where(saturated, np.clip(reference, VALUE_MIN, VALUE_MAX), reference)
        error = np.abs(value - judged)
        rounded = np.abs(value - np.clip(np.floor(reference + 0.5), VALUE_MIN, VALUE_MAX))
        self.samples += int(value.size)
        if value.size:
            self.worst = max(self.worst, float(error.max()))
        self.off_by_one += int((rounded == 1).sum())
        self.beyond += int((error > 1.0).sum())
