"""Coder and packer unit tests."""

import time
import zlib
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from tb.runner import SimConfig, run_test
from tb.unit_bench import rng, start_bench

MODULE = Path(__file__).stem

PACK = SimConfig(
    name="unit_pc_pack",
    top="vhc_pc_pack_tb",
    rtl_files=("vhc_pc_pkg.sv", "vhc_crc32.sv", "vhc_pc_code.sv", "vhc_pc_pack.sv"),
    tb_files=("dv/units/pc_pack/vhc_pc_pack_tb.sv",),
    checkers=("vhc_pc_code_chk.sv", "vhc_pc_pack_chk.sv", "vhc_pc_bind_code.sv", "vhc_pc_bind_pack.sv"),
)

# Unit latencies in cycles, from an item in to its events and to its words
CODE_LATENCY = 3
PACK_LATENCY = 3
LATENCY = CODE_LATENCY + PACK_LATENCY

# Bitstream constants of the specification
SYNC = 0x5CA7
VERSION = 1
BLOCK = 16
NUM_K = 24
OPT_RAW = 24
OPT_ZERO = 25
OPT_SHORT = 26
OPT_END = 27
VALUE_W = 24
ESCAPE_Q = 16
WORD_W = 64
MASK64 = (1 << WORD_W) - 1

KIND_HEADER = 0
KIND_SAMPLE = 1
KIND_TRAILER = 2

# Selector item fields, most significant first
ITEM_FIELDS = (
    ("kind", 2),
    ("word", 32),
    ("side_same", 1),
    ("block_first", 1),
    ("option", 5),
    ("block_short", 1),
    ("short_len", 4),
    ("block_side_same", 1),
    ("row_len", 12),
    ("unterminated", 1),
    ("overlong", 1),
    ("count", 16),
)
OUT_WORD_W = 2 + WORD_W

EVENT_ESCAPE = 1
EVENT_ZERO = 2
EVENT_RAW = 4
EVENT_RICE = 8


def pack_item(**fields):
    value = 0
    for name, width in ITEM_FIELDS:
        field_value = fields.get(name, 0)
        assert 0 <= field_value < (1 << width), f"{name}={field_value} does not fit {width} bits"
        value = (value << width) | field_value
    return value


# Reference coder and packer, written from the bitstream section


def bits_of(value, width):
    return format(value, f"0{width}b") if width else ""


def rice_codeword(mapped, k):
    """Rice codeword of m with parameter k, or the escape."""
    quotient = mapped >> k
    if quotient >= ESCAPE_Q:
        return "1" * ESCAPE_Q + bits_of(mapped, VALUE_W)
    return "1" * quotient + "0" + bits_of(mapped & ((1 << k) - 1), k)


def rice_cost(mapped, k):
    quotient = mapped >> k
    return ESCAPE_Q + VALUE_W if quotient >= ESCAPE_Q else quotient + 1 + k


def choose_option(mapped, sides_same, force_raw):
    """Option of one block by the choice rule."""
    if force_raw:
        return OPT_RAW
    if all(m == 0 for m in mapped) and all(sides_same):
        return OPT_ZERO
    best_option = OPT_RAW
    best_cost = VALUE_W * len(mapped)
    for k in range(NUM_K - 1, -1, -1):
        cost = sum(rice_cost(m, k) for m in mapped)
        if cost <= best_cost:
            best_option, best_cost = k, cost
    return best_option


@dataclass
class View:
    """One view as the selector hands it on: mapped residuals, side fields, options per block."""

    header: int
    row_len: int
    mapped: list
    sides: list
    trailer: int = 0
    unterminated: int = 0
    overlong: int = 0
    count: int | None = None
    options: list | None = None
    force_raw: bool = False
    name: str = ""
    side_same: list = field(default_factory=list)

    def __post_init__(self):
        assert len(self.mapped) == len(self.sides)
        previous = 0
        self.side_same = []
        for side in self.sides:
            self.side_same.append(int(side == previous))
            previous = side
        blocks = [range(start, min(start + BLOCK, len(self.mapped))) for start in range(0, len(self.mapped), BLOCK)]
        self.blocks = blocks
        if self.options is None:
            self.options = [
                choose_option([self.mapped[i] for i in block], [self.side_same[i] for i in block], self.force_raw)
                for block in blocks
            ]
        assert len(self.options) == len(blocks)
        if self.count is None:
            self.count = len(self.mapped)

    def items(self):
        """Selector items of the view, in order."""
        items = [pack_item(kind=KIND_HEADER, word=self.header, row_len=self.row_len)]
        for block, option in zip(self.blocks, self.options):
            block_side_same = int(all(self.side_same[i] for i in block))
            short = len(block) < BLOCK
            for index in block:
                items.append(
                    pack_item(
                        kind=KIND_SAMPLE,
                        word=(self.sides[index] << VALUE_W) | self.mapped[index],
                        side_same=self.side_same[index],
                        block_first=int(index == block.start),
                        option=option,
                        block_short=int(short),
                        short_len=len(block) % BLOCK,
                        block_side_same=block_side_same,
                        row_len=self.row_len,
                    )
                )
        items.append(
            pack_item(
                kind=KIND_TRAILER,
                word=self.trailer,
                row_len=self.row_len,
                unterminated=self.unterminated,
                overlong=self.overlong,
                count=self.count,
            )
        )
        return items

    def item_bits(self):
        """Bit string of each item, the END field for the trailer."""
        strings = [""]
        for block, option in zip(self.blocks, self.options):
            block_side_same = all(self.side_same[i] for i in block)
            for index in block:
                text = ""
                if index == block.start:
                    if len(block) < BLOCK:
                        text += bits_of(OPT_SHORT, 5) + bits_of(len(block), 4)
                    text += bits_of(option, 5)
                    if option != OPT_ZERO:
                        text += "1" if block_side_same else "0"
                if option != OPT_ZERO:
                    mapped = self.mapped[index]
                    text += bits_of(mapped, VALUE_W) if option == OPT_RAW else rice_codeword(mapped, option)
                    if not block_side_same:
                        text += "0" if self.side_same[index] else "1" + bits_of(self.sides[index], 8)
                strings.append(text)
        strings.append(bits_of(OPT_END, 5) + str(self.unterminated) + str(self.overlong) + bits_of(self.count, 16))
        return strings

    def events(self):
        """Event bits of each item."""
        events = [0]
        for block, option in zip(self.blocks, self.options):
            for index in block:
                value = 0
                if index == block.start:
                    value |= EVENT_ZERO if option == OPT_ZERO else EVENT_RAW if option == OPT_RAW else EVENT_RICE
                if option < OPT_RAW and (self.mapped[index] >> option) >= ESCAPE_Q:
                    value |= EVENT_ESCAPE
                events.append(value)
        events.append(0)
        return events

    def packet_words(self):
        """Words completed by each item as (first, last, data), and the reservation each releases."""
        header_word = (SYNC << 48) | (VERSION << 44) | (self.row_len << 32) | self.header
        packet = [header_word]
        completed = [[(1, 0, header_word)]]
        pending = ""
        strings = self.item_bits()
        for text in strings[1:-1]:
            pending += text
            words = []
            while len(pending) >= WORD_W:
                words.append(int(pending[:WORD_W], 2))
                pending = pending[WORD_W:]
            packet += words
            completed.append([(0, 0, word) for word in words])
        pending += strings[-1]
        pending += "0" * (-len(pending) % WORD_W)
        words = [int(pending[start : start + WORD_W], 2) for start in range(0, len(pending), WORD_W)]
        packet += words
        crc = zlib.crc32(b"".join(word.to_bytes(8, "little") for word in packet) + self.trailer.to_bytes(4, "little"))
        final = (self.trailer << 32) | crc
        packet.append(final)
        completed.append([(0, 0, word) for word in words] + [(0, 1, final)])
        releases = [1] * (len(completed) - 1) + [3]
        return completed, releases, packet


def predicted_mapped(values, row_len):
    """Mapped residuals of signed 24-bit values by the median edge predictor."""
    modulus = 1 << VALUE_W
    mapped = []
    for index, value in enumerate(values):
        row, column = divmod(index, row_len)
        if index == 0:
            prediction = 0
        elif row == 0:
            prediction = values[index - 1]
        elif column == 0:
            prediction = values[index - row_len]
        else:
            west, north, north_west = values[index - 1], values[index - row_len], values[index - row_len - 1]
            if north_west >= max(west, north):
                prediction = min(west, north)
            elif north_west <= min(west, north):
                prediction = max(west, north)
            else:
                prediction = west + north - north_west
        residual = (value - prediction) % modulus
        if residual >= modulus // 2:
            residual -= modulus
        mapped.append(2 * residual if residual >= 0 else -2 * residual - 1)
    return mapped


# Views


def worked_examples():
    """The four worked examples of the specification with their packets."""
    first = View(0x00000001, 4, predicted_mapped([5, 7, 6, 6], 4), [0] * 4, trailer=0x12345678, name="example 1")
    second = View(0x00000002, 128, predicted_mapped([0] * 15 + [1000], 128), [0] * 16, name="example 2")
    third = View(0x00000003, 128, [], [], name="example 3")
    fourth = View(
        0x00000004, 128, predicted_mapped([0] * 17, 128), [0] * 16 + [0x20], unterminated=1, name="example 4"
    )
    packets = [
        [0x5CA7100400000001, 0xD207F31360002000, 0x123456785F4F9CC3],
        [0x5CA7108000000002, 0x040007FFF8003E86, 0xC001000000000000, 0x00000000E7B4EA38],
        [0x5CA7108000000003, 0xD800000000000000, 0x00000000B98C2314],
        [0x5CA7108000000004, 0xCE84048370008800, 0x000000002633004E],
    ]
    return [first, second, third, fourth], packets


def escape_views(generator):
    """An escape at every position of full and short blocks, with and without side bits."""
    views = []
    for length in (BLOCK, 2 * BLOCK, 7, 1, 15):
        for position in range(min(length, BLOCK)):
            k = int(generator.integers(0, 8))
            mapped = [int(generator.integers(0, 1 << k)) for _ in range(length)]
            mapped[position] = int(generator.integers(ESCAPE_Q << k, 1 << VALUE_W))
            if length > BLOCK:
                mapped[BLOCK + position] = (1 << VALUE_W) - 1
            sides = [0] * length
            if position % 2:
                sides[position] = int(generator.integers(1, 256))
            options = [k] * len(range(0, length, BLOCK))
            views.append(View(0x100 + position, 128, mapped, sides, trailer=0xE5C0 + length, options=options))

    # Largest item: short block header, escape and a changed side field, 64 bits
    views.append(View(0x1FF, 2, [(1 << VALUE_W) - 1], [0xA5], trailer=0xFFFFFFFF, options=[0], name="64-bit item"))
    return views


def option_views(generator):
    """Every option on full and short blocks, and every short length."""
    views = []
    for option in range(NUM_K):
        for length in (BLOCK, 5):
            mapped = [int(generator.integers(0, 1 << min(option + 3, VALUE_W))) for _ in range(length)]
            sides = [int(generator.integers(0, 4)) for _ in range(length)]
            views.append(View(option, 64, mapped, sides, trailer=0xC0DE0000 | option, options=[option]))
    for length in (BLOCK, 3):
        mapped = [int(generator.integers(0, 1 << VALUE_W)) for _ in range(length)]
        views.append(View(0x24, 64, mapped, [0] * length, trailer=1, options=[OPT_RAW]))
        views.append(View(0x25, 64, [0] * length, [0] * length, trailer=2, options=[OPT_ZERO]))
    for length in range(1, BLOCK):
        for extra in (0, BLOCK, 2 * BLOCK):
            total = length + extra
            mapped = [int(m) for m in generator.geometric(0.1, total) - 1]
            sides = [int(s) for s in generator.integers(0, 2, total) * 0x40]
            views.append(View(0x300 + total, 128, mapped, sides, trailer=0x500 + total, name=f"short {length}"))
    return views


def zero_views():
    """ZERO blocks, full and short, and next to coded blocks."""
    views = []
    for length in (BLOCK, 2 * BLOCK, 3 * BLOCK + 4, 9):
        views.append(View(0x400 + length, 128, [0] * length, [0] * length, trailer=0x600 + length))
    mapped = [0] * BLOCK + [5] + [0] * (BLOCK - 1) + [0] * BLOCK
    sides = [0x11] * len(mapped)
    views.append(View(0x450, 128, mapped, sides, trailer=0x650))
    views.append(View(0x451, 128, [0] * 20, [0x30] * 20, trailer=0x651))
    views.append(View(0x452, 128, [0] * 20, [0] * 20, trailer=0x652, force_raw=True))
    return views


def tiny_views(generator, count):
    """Views of no sample and one sample, some unterminated."""
    views = []
    for index in range(count):
        unterminated = int(generator.random() < 0.25)
        trailer = 0 if unterminated else int(generator.integers(0, 1 << 32))
        header = int(generator.integers(0, 1 << 32))
        row_len = int(generator.integers(2, 4096))
        if index % 2 == 0:
            views.append(View(header, row_len, [], [], trailer=trailer, unterminated=unterminated))
            continue
        mapped = [int(generator.integers(0, 1 << int(generator.integers(1, VALUE_W + 1))))]
        sides = [int(generator.integers(0, 256)) if generator.random() < 0.5 else 0]
        options = [int(generator.integers(0, OPT_RAW + 1))] if generator.random() < 0.5 else None
        views.append(View(header, row_len, mapped, sides, trailer=trailer, unterminated=unterminated, options=options))
    return views


def status_views():
    """Close fields at their extremes. The coder only copies them, so the count need not match."""
    return [
        View(0x700, 128, [1, 2, 3], [0, 0, 0], trailer=0, unterminated=1, overlong=1, count=0xFFFF),
        View(0x701, 128, [], [], trailer=0, unterminated=1, overlong=1, count=0xFFFF),
        View(0x702, 128, [7] * 40, [0] * 40, trailer=0xFFFFFFFF, count=0xFFFF),
    ]


def random_views(generator, count):
    """Random lengths, value scales, side patterns and option policies."""
    views = []
    for _ in range(count):
        length = int(generator.choice([0, 1, 2, 15, 16, 17, int(generator.integers(0, 120))]))
        scale = int(generator.integers(0, VALUE_W + 1))
        mapped = [int(m) for m in generator.integers(0, 1 << scale, length)]
        if generator.random() < 0.2:
            mapped = [m if generator.random() < 0.9 else (1 << VALUE_W) - 1 for m in mapped]
        side_mode = generator.integers(0, 3)
        if side_mode == 0:
            sides = [0] * length
        elif side_mode == 1:
            sides = [int(s) for s in generator.integers(0, 256, length)]
        else:
            sides = list(np.cumsum(generator.random(length) < 0.05) % 256)
            sides = [int(s) for s in sides]
        options = None
        force_raw = generator.random() < 0.05
        if generator.random() < 0.3:
            options = [int(generator.integers(0, OPT_RAW + 1)) for _ in range(0, length, BLOCK)]
        unterminated = int(generator.random() < 0.1)
        views.append(
            View(
                int(generator.integers(0, 1 << 32)),
                int(generator.integers(2, 4096)),
                mapped,
                sides,
                trailer=0 if unterminated else int(generator.integers(0, 1 << 32)),
                unterminated=unterminated,
                options=options,
                force_raw=force_raw,
            )
        )
    return views


# Schedule and expected outputs


class Schedule:
    """Cycle-by-cycle input, with the expected words, releases and events of each item."""

    def __init__(self, garbage):
        self.garbage = garbage
        self.valid = []
        self.item = []
        self.reset = []
        self.item_cycle = []
        self.item_words = []
        self.item_release = []
        self.item_events = []

    def add_view(self, view, gaps):
        items = view.items()
        completed, releases, _ = view.packet_words()
        events = view.events()
        assert len(items) == len(completed) == len(events)
        for item, words, release, event, gap in zip(items, completed, releases, events, gaps(len(items))):
            self.idle(int(gap))
            self.item_cycle.append(len(self.valid))
            self.item_words.append(words)
            self.item_release.append(release)
            self.item_events.append(event)
            self.valid.append(1)
            self.item.append(item)
            self.reset.append(0)

    def idle(self, cycles, reset=False):
        for _ in range(cycles):
            self.valid.append(int(reset))
            self.item.append(int(self.garbage.integers(0, 1 << 62)) if reset else 0)
            self.reset.append(int(reset))

    def expected(self):
        """Expected outputs of every cycle. An item is lost when a reset falls within its latency."""
        cycles = len(self.valid) + LATENCY + 2
        in_reset = np.concatenate(([0], np.cumsum(self.reset + [0] * (LATENCY + 2))))
        count = np.zeros(cycles, dtype=np.int64)
        release = np.zeros(cycles, dtype=np.int64)
        events = np.zeros(cycles, dtype=np.int64)
        words = [[] for _ in range(cycles)]
        lost = 0
        for cycle, item_words, item_release, item_events in zip(
            self.item_cycle, self.item_words, self.item_release, self.item_events
        ):
            if in_reset[cycle + CODE_LATENCY] == in_reset[cycle]:
                events[cycle + CODE_LATENCY] = item_events
            if in_reset[cycle + LATENCY] != in_reset[cycle]:
                lost += 1
                continue
            count[cycle + LATENCY] = len(item_words)
            release[cycle + LATENCY] = item_release
            words[cycle + LATENCY] = item_words
        return count, release, events, words, lost


def gaps_back_to_back(count):
    return np.zeros(count, dtype=np.int64)


def gaps_random(generator):
    def gaps(count):
        values = generator.geometric(0.7, count) - 1
        values[generator.random(count) < 0.01] = 20
        return values

    return gaps


# Bench


BENCH_INPUTS = ("in_valid", "in_item")
RESET_LOW_OUTPUTS = ("out_word_count", "out_release")


async def drive(dut, schedule, report_every=5_000):
    """Drive the schedule at falling edges and sample the outputs of every cycle."""
    in_valid = dut.in_valid
    in_item = dut.in_item
    rst_n = dut.rst_n
    out_word_count = dut.out_word_count
    out_words = dut.out_words
    out_release = dut.out_release
    out_events = dut.out_events
    falling = FallingEdge(dut.clk)
    cycles = len(schedule.valid) + LATENCY + 2
    valid_list = schedule.valid + [0] * (LATENCY + 2)
    item_list = schedule.item + [0] * (LATENCY + 2)
    reset_list = schedule.reset + [0] * (LATENCY + 2)

    seen_count = []
    seen_release = []
    seen_events = []
    seen_words = []
    level_reset = 0
    started = time.monotonic()
    for cycle in range(cycles):
        await falling
        count = out_word_count.value.to_unsigned()
        seen_count.append(count)
        seen_release.append(out_release.value.to_unsigned())
        seen_events.append(out_events.value.to_unsigned())
        seen_words.append(out_words.value.to_unsigned() if count else 0)

        reset = reset_list[cycle]
        if reset != level_reset:
            rst_n.value = 1 - reset
            level_reset = reset
        in_valid.value = valid_list[cycle]
        in_item.value = item_list[cycle]

        if cycle and cycle % report_every == 0:
            dut._log.info("cycle %d of %d, %.1f s", cycle, cycles, time.monotonic() - started)

    dut._log.info("drove %d cycles in %.1f s", cycles, time.monotonic() - started)
    return seen_count, seen_release, seen_events, seen_words


def unpack_words(flat, count):
    words = []
    for index in range(count):
        value = (flat >> (index * OUT_WORD_W)) & ((1 << OUT_WORD_W) - 1)
        words.append((value >> (WORD_W + 1), (value >> WORD_W) & 1, value & MASK64))
    return words


def check(dut, schedule, seen):
    """Compare every cycle with the reference; return a list of failures."""
    seen_count, seen_release, seen_events, seen_words = seen
    count, release, events, words, lost = schedule.expected()
    failures = []
    for cycle in range(len(seen_count)):
        if seen_release[cycle] != release[cycle]:
            failures.append(f"cycle {cycle}: release {seen_release[cycle]}, expected {release[cycle]}")
        if seen_events[cycle] != events[cycle]:
            failures.append(f"cycle {cycle}: events {seen_events[cycle]:#x}, expected {events[cycle]:#x}")
        if seen_count[cycle] != count[cycle]:
            failures.append(f"cycle {cycle}: {seen_count[cycle]} words, expected {count[cycle]}")
            continue
        got = unpack_words(seen_words[cycle], seen_count[cycle])
        for index, (have, want) in enumerate(zip(got, words[cycle])):
            if have != want:
                failures.append(
                    f"cycle {cycle} word {index}: first {have[0]} last {have[1]} data {have[2]:016X}, "
                    f"expected first {want[0]} last {want[1]} data {want[2]:016X}"
                )
        if len(failures) > 20:
            break
    packets = int(np.count_nonzero(release == 3))
    dut._log.info(
        "%d items, %d lost to reset, %d packets, %d words, %d cycles with three words, %d escapes",
        len(schedule.item_cycle),
        lost,
        packets,
        int(count.sum()),
        int(np.count_nonzero(count == 3)),
        int(np.count_nonzero(events & EVENT_ESCAPE)),
    )
    return failures


@cocotb.test()
async def pack_views(dut):
    """Worked examples, escapes, every option, short and ZERO blocks, tiny and random views."""
    generator = rng("views")
    schedule = Schedule(rng("garbage"))

    # Check the reference against the worked examples first
    examples, packets = worked_examples()
    for view, packet in zip(examples, packets):
        _, _, words = view.packet_words()
        assert words == packet, f"reference gives {[f'{w:016X}' for w in words]} for {view.name}"
    dut._log.info("reference reproduces the %d worked examples", len(examples))

    groups = [
        ("worked examples", examples, gaps_back_to_back),
        ("escapes", escape_views(generator), gaps_random(generator)),
        ("options and short lengths", option_views(generator), gaps_back_to_back),
        ("zero blocks", zero_views(), gaps_random(generator)),
        ("status fields", status_views(), gaps_back_to_back),
        ("tiny views back to back", tiny_views(generator, 400), gaps_back_to_back),
        ("random views", random_views(generator, 800), gaps_random(generator)),
        ("tiny views with gaps", tiny_views(generator, 200), gaps_random(generator)),
        ("worked examples again", examples, gaps_random(generator)),
    ]
    for name, views, gaps in groups:
        start_cycle = len(schedule.valid)
        for view in views:
            schedule.add_view(view, gaps)
        dut._log.info("%s: %d views from cycle %d", name, len(views), start_cycle)

    await start_bench(dut, BENCH_INPUTS, RESET_LOW_OUTPUTS)
    seen = await drive(dut, schedule)
    failures = check(dut, schedule, seen)
    assert not failures, "\n".join(failures)

    # Compare the worked examples word for word with the specification
    seen_count, _, _, seen_words = seen
    stream = []
    for cycle, count in enumerate(seen_count):
        stream += [word for _, _, word in unpack_words(seen_words[cycle], count)]
    for packet in packets:
        assert stream[: len(packet)] == packet, f"first packets {[f'{w:016X}' for w in stream[:4]]}"
        stream = stream[len(packet) :]
    dut._log.info("worked examples match the specification")


@cocotb.test()
async def pack_reset_in_traffic(dut):
    """Reset in mid-packet with items in flight, then a view in the first cycle after reset."""
    generator = rng("reset")
    schedule = Schedule(rng("reset_garbage"))
    for round_index in range(4):
        for view in random_views(generator, 3):
            schedule.add_view(view, gaps_random(generator))
        long_view = View(0x800 + round_index, 128, [int(m) for m in generator.integers(0, 1 << 20, 40)], [0] * 40)
        items = long_view.items()
        schedule.add_view(long_view, gaps_back_to_back)

        # Cut the last view short by dropping the schedule back into its middle
        cut = len(items) // 2 + round_index
        for _ in range(len(items) - cut):
            schedule.valid.pop()
            schedule.item.pop()
            schedule.reset.pop()
            schedule.item_cycle.pop()
            schedule.item_words.pop()
            schedule.item_release.pop()
            schedule.item_events.pop()
        schedule.idle(round_index, reset=False)
        schedule.idle(2 + round_index, reset=True)
    for view in worked_examples()[0]:
        schedule.add_view(view, gaps_back_to_back)

    await start_bench(dut, BENCH_INPUTS, RESET_LOW_OUTPUTS)
    seen = await drive(dut, schedule)
    failures = check(dut, schedule, seen)
    _, _, _, _, lost = schedule.expected()
    assert lost > 0, "no item was in flight at a reset"
    assert not failures, "\n".join(failures)


def test_pc_pack_views():
    run_test(PACK, MODULE, "pack_views", seed="pc_pack_views")


def test_pc_pack_reset_in_traffic():
    run_test(PACK, MODULE, "pack_reset_in_traffic", seed="pc_pack_reset_in_traffic")
