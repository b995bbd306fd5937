"""Table port serving order with writes and reads waiting at once."""

from __future__ import annotations

import random
from dataclasses import dataclass, field
from pathlib import Path
from typing import Callable

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from model import vhc_model as vm
from tb.axi import BURST_INCR
from tb.axi import _bit as axi_bit
from tb.env import VhcEnv
from tb.runner import SimConfig, run_test
from test_tables import entries, region_size

MODULE = Path(__file__).stem
SE_SMALL = SimConfig(build="se", num_conv=4)
DE_SMALL = SimConfig(build="de", num_conv=4)

AXI_IDS = 16
OLD_ENTRY = 0x111111
NEW_ENTRY = 0x222222
HOLD_CYCLES = 48
RUN_LIMIT = 6_000
STREAM_CYCLES = 600
READS_AFTER_RESPONSE = 4
STALE_VARIANTS = ("after_w2_address", "after_w1_response", "after_r1_first_beat")
WINDOW = 24
RANDOM_WRITES = 40
RANDOM_READS = 100
RANDOM_LENGTHS = (1, 1, 1, 2, 3, 4, 4, 6, 8, 12, 16)
PAIR_EVERY = 5
RANDOM_ROUNDS = ((1.0, 1.0), (0.5, 0.7), (0.8, 0.3))
REGIONS = (vm.REGION_DARK, vm.REGION_FLAT, vm.REGION_SLICE)


def check(env: VhcEnv, condition, message: str) -> None:
    if not condition:
        env.scoreboard.error(message)


def shadow_address(env: VhcEnv, region: int, set_index: int, index: int) -> int:
    if region == vm.REGION_SLICE:
        table = vm.TBL_SLICE
    elif region == vm.REGION_DARK:
        table = vm.dark_table(set_index)
    else:
        table = vm.flat_table(set_index)
    return vm.table_address(region, set_index, env.shadow(table), index)


# Port-level master


@dataclass
class Burst:
    """One burst offered at the table port and what the port did with it."""

    write: bool
    name: str
    addr: int
    beats: int
    words: list = field(default_factory=list)
    gate: Callable[[], bool] | None = None
    data_gate: Callable[[], bool] | None = None
    id: int = 0
    number: int = 0
    accepted: int | None = None
    first_beat: int | None = None
    response: int | None = None
    bresp: int | None = None
    data: list = field(default_factory=list)

    def describe(self) -> str:
        kind = "write" if self.write else "read"
        return f"{self.name} ({self.beats}-beat {kind} at {self.addr:#08x}, id {self.id})"


class PortMaster:
    """Drives the five AXI channels of the table port, one cycle at a time.

    Writes and reads go out in the order they are queued, and each address waits for its own
    gate. Write data waits for its burst's data gate and then has random gaps. Any number of
    bursts can be outstanding, as far as the slave accepts them. Every handshake is recorded
    with the number of the clock edge that completed it, so the serving order can be judged
    from the ports alone.
    """

    def __init__(self, dut, rng: random.Random, bready_prob: float = 1.0, rready_prob: float = 1.0, gap_prob: float = 0.0):
        self.dut = dut
        self.rng = rng
        self.bready_prob = bready_prob
        self.rready_prob = rready_prob
        self.gap_prob = gap_prob
        self.writes: list[Burst] = []
        self.reads: list[Burst] = []
        self.read_source: Callable[[], Burst | None] | None = None
        self.read_source_closed = False
        self.errors: list[str] = []
        self.cycle = 0
        self.aw_next = 0
        self.aw_offered = False
        self.w_next = 0
        self.w_beat = 0
        self.w_offered = False
        self.b_next = 0
        self.ar_next = 0
        self.ar_offered = False
        self.r_next = 0
        self.both_waiting = 0
        self.ties = 0
        self.most_reads = 0
        self.most_writes = 0
        self.bready = 0
        self.rready = 0
        self.count = 0

    # Queue

    def write(self, name: str, addr: int, words, gate=None, data_gate=None) -> Burst:
        burst = Burst(True, name, addr, len(words), [int(word) for word in words], gate, data_gate)
        burst.id = len(self.writes) % AXI_IDS
        burst.number = self.count
        self.count += 1
        self.writes.append(burst)
        return burst

    def read(self, name: str, addr: int, beats: int, gate=None) -> Burst:
        burst = Burst(False, name, addr, beats, gate=gate)
        burst.id = (AXI_IDS - 1 - len(self.reads)) % AXI_IDS
        burst.number = self.count
        self.count += 1
        self.reads.append(burst)
        return burst

    def writes_open(self) -> int:
        return sum(1 for burst in self.writes if burst.accepted is not None and burst.response is None)

    def reads_open(self) -> int:
        return sum(1 for burst in self.reads if burst.accepted is not None and burst.response is None)

    def done(self) -> bool:
        if self.read_source is not None:
            return False
        return all(burst.response is not None for burst in self.writes + self.reads)

    # Cycle loop

    async def run(self, limit: int = RUN_LIMIT) -> None:
        """Run until every burst has its response, or fail at the cycle limit."""
        dut = self.dut
        self._idle()
        start = self.cycle
        sampled = None
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if sampled is not None:
                self._complete(sampled)
            if self.done():
                break
            if self.cycle - start > limit:
                self.errors.append(f"watchdog: port not done after {limit} cycles, {self.pending()}")
                break
            self._drive()
            await FallingEdge(dut.clk)
            await ReadOnly()
            sampled = self._sample()
        self._idle()

    def pending(self) -> str:
        waiting = [burst.describe() for burst in self.writes + self.reads if burst.response is None]
        return f"{len(waiting)} bursts without a response: " + ", ".join(waiting[:6])

    def _idle(self) -> None:
        dut = self.dut
        for name in ("awvalid", "wvalid", "wlast", "bready", "arvalid", "rready"):
            getattr(dut, f"s_axi_{name}").value = 0
        dut.s_axi_awsize.value = 3
        dut.s_axi_arsize.value = 3
        dut.s_axi_awburst.value = BURST_INCR
        dut.s_axi_arburst.value = BURST_INCR
        dut.s_axi_wstrb.value = 0xFF

    def _passes(self, gate) -> bool:
        return gate is None or bool(gate())

    def _drive(self) -> None:
        dut = self.dut

        # Write address
        if not self.aw_offered and self.aw_next < len(self.writes) and self._passes(self.writes[self.aw_next].gate):
            burst = self.writes[self.aw_next]
            dut.s_axi_awid.value = burst.id
            dut.s_axi_awaddr.value = burst.addr
            dut.s_axi_awlen.value = burst.beats - 1
            self.aw_offered = True
        dut.s_axi_awvalid.value = int(self.aw_offered)

        # Write data, in the order of the write addresses
        if not self.w_offered and self.w_next < len(self.writes):
            burst = self.writes[self.w_next]
            ready = self._passes(burst.data_gate)
            if ready and self.w_beat and self.rng.random() < self.gap_prob:
                ready = False
            if ready:
                dut.s_axi_wdata.value = burst.words[self.w_beat]
                dut.s_axi_wlast.value = int(self.w_beat == burst.beats - 1)
                self.w_offered = True
        dut.s_axi_wvalid.value = int(self.w_offered)

        # Read address, taking a new burst from the source when the queue is empty
        if self.ar_next == len(self.reads) and self.read_source is not None:
            burst = self.read_source()
            if burst is None and self.read_source_closed:
                self.read_source = None
        if not self.ar_offered and self.ar_next < len(self.reads) and self._passes(self.reads[self.ar_next].gate):
            burst = self.reads[self.ar_next]
            dut.s_axi_arid.value = burst.id
            dut.s_axi_araddr.value = burst.addr
            dut.s_axi_arlen.value = burst.beats - 1
            self.ar_offered = True
        dut.s_axi_arvalid.value = int(self.ar_offered)

        # Response ready
        self.bready = int(self.rng.random() < self.bready_prob)
        self.rready = int(self.rng.random() < self.rready_prob)
        dut.s_axi_bready.value = self.bready
        dut.s_axi_rready.value = self.rready

    def close_source(self) -> None:
        self.read_source_closed = True

    def _bit(self, name: str) -> int:
        return axi_bit(getattr(self.dut, f"s_axi_{name}"))

    def _sample(self) -> dict:
        sample = {
            "aw": self.aw_offered and self._bit("awready"),
            "w": self.w_offered and self._bit("wready"),
            "ar": self.ar_offered and self._bit("arready"),
            "b": False,
            "r": False,
        }
        if self._bit("bvalid"):
            sample["b"] = bool(self.bready)
            sample["bid"] = self._bit("bid")
            sample["bresp"] = self._bit("bresp")
            if self.b_next >= self.aw_next or self.b_next >= self.w_next:
                self.errors.append(f"cycle {self.cycle + 1}: bvalid with no write whose address and data were all accepted")
        if self._bit("rvalid"):
            sample["r"] = bool(self.rready)
            sample["rid"] = self._bit("rid")
            sample["rdata"] = self._bit("rdata")
            sample["rresp"] = self._bit("rresp")
            sample["rlast"] = self._bit("rlast")
            if self.r_next >= self.ar_next:
                self.errors.append(f"cycle {self.cycle + 1}: rvalid with no accepted read")
        return sample

    def _complete(self, sample: dict) -> None:
        cycle = self.cycle
        if sample["aw"]:
            self.writes[self.aw_next].accepted = cycle
            self.aw_next += 1
            self.aw_offered = False
        if sample["w"]:
            self.w_offered = False
            self.w_beat += 1
            if self.w_beat == self.writes[self.w_next].beats:
                self.w_next += 1
                self.w_beat = 0
        if sample["ar"]:
            self.ties += bool(sample["aw"])
            self.reads[self.ar_next].accepted = cycle
            self.ar_next += 1
            self.ar_offered = False
        if sample["b"] and self.b_next < len(self.writes):
            burst = self.writes[self.b_next]
            if sample["bid"] != burst.id:
                self.errors.append(f"cycle {cycle}: bid {sample['bid']} where {burst.describe()} was next")
            burst.response = cycle
            burst.bresp = sample["bresp"]
            self.b_next += 1
        if sample["r"] and self.r_next < len(self.reads):
            burst = self.reads[self.r_next]
            if sample["rid"] != burst.id:
                self.errors.append(f"cycle {cycle}: rid {sample['rid']} where {burst.describe()} was next")
            if burst.first_beat is None:
                burst.first_beat = cycle
            burst.data.append((sample["rdata"], sample["rresp"]))
            last = len(burst.data) == burst.beats
            if sample["rlast"] != last:
                self.errors.append(f"cycle {cycle}: rlast {sample['rlast']} on beat {len(burst.data) - 1} of {burst.describe()}")
            if last:
                burst.response = cycle
                self.r_next += 1

        # Note how much waits at once
        writes = self.writes_open()
        reads = self.reads_open()
        self.most_writes = max(self.most_writes, writes)
        self.most_reads = max(self.most_reads, reads)
        if writes and reads >= 2:
            self.both_waiting += 1


# Judging the order and the data


def order_faults(master: PortMaster) -> list[str]:
    """Pairs of a write and a read served against the order of their address handshakes.

    A read whose AR came after a write's AW, or in the same cycle, must return no beat up to
    that write's B, and a write whose AW came after a read's AR must get no B up to that read's
    last beat.
    """
    faults = []
    for write in master.writes:
        if write.accepted is None:
            continue
        for read in master.reads:
            if read.accepted is None:
                continue
            if write.accepted <= read.accepted:
                if read.first_beat is not None and (write.response is None or read.first_beat <= write.response):
                    faults.append(
                        f"{read.describe()}, AR in cycle {read.accepted}, returned a beat in cycle {read.first_beat} "
                        f"while {write.describe()}, AW in cycle {write.accepted}, had its B in cycle {write.response}"
                    )
            elif write.response is not None and (read.response is None or write.response <= read.response):
                faults.append(
                    f"{write.describe()}, AW in cycle {write.accepted}, had its B in cycle {write.response} "
                    f"while {read.describe()}, AR in cycle {read.accepted}, ended in cycle {read.response}"
                )
    return faults


def check_port(env: VhcEnv, master: PortMaster, label: str) -> int:
    """Check protocol, order, responses and read data; the model takes the bursts in AW and AR order."""
    for problem in master.errors:
        check(env, False, f"{label}: {problem}")
    faults = order_faults(master)
    for fault in faults[:6]:
        check(env, False, f"{label}: served out of order: {fault}")
    check(env, not faults, f"{label}: {len(faults)} write and read pairs served out of order")

    bursts = [burst for burst in master.writes + master.reads if burst.accepted is not None]
    bursts.sort(key=lambda burst: (burst.accepted, not burst.write, burst.number))
    beats_checked = 0
    for burst in bursts:
        if burst.write:
            want = env.model.axi_write(burst.addr, burst.words)
            if burst.response is not None:
                check(env, burst.bresp == want, f"{label}: {burst.describe()}: bresp {burst.bresp}, expected {want}")
            continue
        expected = env.model.axi_read(burst.addr, burst.beats)
        for number, ((data, resp), (want, want_resp)) in enumerate(zip(burst.data, expected)):
            check(env, want is not None, f"{label}: {burst.describe()} beat {number} reads an entry never written")
            if resp != want_resp or (want is not None and data != want):
                check(env, False, f"{label}: {burst.describe()} beat {number}: {data:#x}/{resp}, expected {want:#x}/{want_resp}")
            beats_checked += 1
    return beats_checked


def new_master(env: VhcEnv, name: str, **options) -> PortMaster:
    return PortMaster(env.dut, random.Random(f"{env.seed}/{name}"), **options)


# Case 1: a read that arrives after a write whose data is held back


async def stale_read_round(env: VhcEnv, set_index: int, variant: str, index: int) -> None:
    label = f"set {set_index} {variant}"

    def entry(offset: int) -> int:
        return shadow_address(env, vm.REGION_DARK, set_index, index + offset)

    # Seed the dark shadow
    seed = [OLD_ENTRY] + [int(word) & vm.OFFSET_MASK for word in entries(env, vm.REGION_DARK, 7)]
    await env.axi_write(entry(0), seed)
    await RisingEdge(env.dut.clk)

    # Queue W1, R1, W2 and R2 with the gates of the case
    master = new_master(env, f"stale/{label}")
    w1_words = [int(word) for word in entries(env, vm.REGION_DARK, 4)]
    w1 = master.write("W1", entry(4), w1_words)
    r1 = master.read("R1", entry(1), 1, gate=lambda: w1.accepted is not None and master.cycle >= w1.accepted + 1)
    w2 = master.write("W2", entry(0), [NEW_ENTRY], gate=lambda: r1.accepted is not None)
    w1.data_gate = lambda: w2.accepted is not None
    w2.data_gate = lambda: w2.accepted is not None and master.cycle >= w2.accepted + HOLD_CYCLES
    if variant == "after_w2_address":
        r2_gate = lambda: w2.accepted is not None
    elif variant == "after_w1_response":
        r2_gate = lambda: w1.response is not None
    else:
        r2_gate = lambda: r1.first_beat is not None
    r2 = master.read("R2", entry(0), 1, gate=r2_gate)
    await master.run()

    # Make sure the stimulus formed the case
    formed = (
        None not in (w1.accepted, r1.accepted, w2.accepted, r2.accepted, w1.response)
        and r1.accepted == w1.accepted + 2
        and r1.accepted < w2.accepted < w1.response
        and (r1.first_beat is None or w2.accepted < r1.first_beat)
        and r2.accepted > w2.accepted
    )
    check(env, formed, f"{label}: stimulus did not form the case: W1 AW {w1.accepted} B {w1.response}, R1 AR {r1.accepted} "
          f"first beat {r1.first_beat}, W2 AW {w2.accepted}, R2 AR {r2.accepted}")

    # Expected: W2 before R2, and R2 sees the new entry
    got = r2.data[0][0] if r2.data else None
    env.log.info(
        f"order: {label}: W1 AW {w1.accepted} B {w1.response}, R1 AR {r1.accepted} beat {r1.first_beat}, "
        f"W2 AW {w2.accepted} B {w2.response}, R2 AR {r2.accepted} beat {r2.first_beat}, R2 data "
        + (f"{got:#x}" if got is not None else "none")
    )
    check(env, w2.response is not None and r2.first_beat is not None and w2.response < r2.first_beat,
          f"{label}: R2 (AR cycle {r2.accepted}) returned in cycle {r2.first_beat}, W2 (AW cycle {w2.accepted}) had its B in cycle {w2.response}")
    check(env, got == NEW_ENTRY, f"{label}: R2 returned " + (f"{got:#x}" if got is not None else "nothing") + f", expected {NEW_ENTRY:#x}")
    check_port(env, master, label)


@cocotb.test()
async def stale_read(dut):
    """A read accepted after a write whose data is held back waits for that write.

    W1 takes service and holds its data, R1 waits behind it, then W2 is accepted with its data
    held back 48 cycles. R2 of W2's entry is offered right after W2's address (so the slave
    takes it when it has room), after W1's response, or after R1's beat. W2 must be served
    before R2, and R2 must return W2's data.
    """
    env = VhcEnv(dut)
    await env.start()
    rng = random.Random(f"{env.seed}/stale")
    env.log.info(f"order: {env.build.upper()} with {env.num_conv} converters, stale read case")
    for set_index in range(env.num_sets):
        for variant in STALE_VARIANTS:
            index = rng.randrange(env.num_chan - 8)
            await stale_read_round(env, set_index, variant, index)
    await env.finish()


# Case 2: a write behind a stream of reads


@cocotb.test()
async def write_held_off(dut):
    """A write accepted while reads wait is served before every read accepted after it.

    A 16-beat read is in service and a 4-beat read waits when a 1-beat write is accepted
    with its data offered at once. From then on a new 4-beat read is offered whenever the AR
    channel is free, until four reads have followed the write's response or 600 cycles have
    passed. The write must be served right after the 4-beat read.
    """
    env = VhcEnv(dut)
    await env.start()
    rng = random.Random(f"{env.seed}/held_off")
    env.log.info(f"order: {env.build.upper()} with {env.num_conv} converters, write behind a read stream")
    for set_index in range(env.num_sets):
        label = f"set {set_index}"
        index = rng.randrange(8, env.num_chan - 24)

        def entry(offset: int, set_index=set_index, index=index) -> int:
            return shadow_address(env, vm.REGION_DARK, set_index, index + offset)

        await env.axi_write(entry(-8), entries(env, vm.REGION_DARK, 24).tolist())
        await RisingEdge(dut.clk)

        master = new_master(env, f"held_off/{label}")
        r16 = master.read("R16", entry(-8), 16)
        r4 = master.read("R4", entry(0), 4, gate=lambda: r16.accepted is not None)
        write = master.write("W", entry(0), [int(entries(env, vm.REGION_DARK, 1)[0])], gate=lambda: r4.accepted is not None)
        later = []

        # Offer a new read whenever the AR channel is free
        def next_read(master=master, write=write, later=later):
            if write.accepted is None:
                return None
            followed = sum(1 for burst in later if write.response is not None and burst.accepted is not None and burst.accepted > write.response)
            if followed >= READS_AFTER_RESPONSE or master.cycle - write.accepted > STREAM_CYCLES:
                master.close_source()
                return None
            burst = master.read(f"S{len(later)}", entry(rng.randrange(-3, 1)), 4)
            later.append(burst)
            return burst

        master.read_source = next_read
        await master.run()

        formed = (
            None not in (r16.accepted, r4.accepted, write.accepted)
            and (r16.response is None or write.accepted < r16.response)
            and (r4.first_beat is None or write.accepted < r4.first_beat)
        )
        check(env, formed, f"{label}: stimulus did not form the case: R16 AR {r16.accepted} end {r16.response}, "
              f"R4 AR {r4.accepted} first beat {r4.first_beat}, W AW {write.accepted}")
        served_before = [burst.name for burst in later if burst.first_beat is not None and write.response is not None and burst.first_beat < write.response]
        latency = None if write.response is None or write.accepted is None else write.response - write.accepted
        env.log.info(
            f"order: {label}: W AW {write.accepted} B {write.response} ({latency} cycles), R4 ended {r4.response}, "
            f"{len(later)} reads offered after the AW, {len(served_before)} of them served before the B"
        )
        check(env, write.response is not None and r4.response is not None and write.response > r4.response,
              f"{label}: write B in cycle {write.response} not after the 4-beat read ended in cycle {r4.response}")
        check(env, not served_before, f"{label}: write B {latency} cycles after its AW, after {len(served_before)} reads accepted later: {served_before[:4]}")
        check_port(env, master, label)
    await env.finish()


# Random traffic


def random_burst(env: VhcEnv, rng: random.Random, windows: dict) -> tuple[int, int, int, int]:
    """Region, set, first index and length of a burst inside one of the seeded windows."""
    region, set_index = rng.choice(sorted(windows))
    start = windows[(region, set_index)]
    length = min(rng.choice(RANDOM_LENGTHS), WINDOW)
    first = start + rng.randrange(WINDOW - length + 1)
    return region, set_index, first, length


@cocotb.test()
async def random_order(dut):
    """Random writes and reads of shadow banks with several bursts waiting at once.

    Writes and reads of random lengths meet on small windows of every shadow table, with
    random gaps between addresses, random write data delays (some data ahead of its address,
    some held back tens of cycles) and random bready and rready. Every fifth write is offered
    together with a read of its own entries once every earlier burst has its response. Every
    write and read pair must be served in the order of its address handshakes, and every read
    beat must match the model fed in that order.
    """
    env = VhcEnv(dut)
    await env.start()
    rng = random.Random(f"{env.seed}/random")
    env.log.info(f"order: {env.build.upper()} with {env.num_conv} converters, random traffic")

    # Seed one window of every shadow table
    windows = {}
    for set_index in range(env.num_sets):
        for region in REGIONS:
            start = rng.randrange(region_size(env, region) - WINDOW + 1)
            windows[(region, set_index)] = start
            await env.axi_write(shadow_address(env, region, set_index, start), entries(env, region, WINDOW).tolist())

    total_beats = 0
    busy = 0
    ties = 0
    for round_number, (bready_prob, rready_prob) in enumerate(RANDOM_ROUNDS):
        label = f"round {round_number}"
        await RisingEdge(dut.clk)
        master = new_master(env, f"random/{label}", bready_prob=bready_prob, rready_prob=rready_prob, gap_prob=0.2)

        # Offer some writes and reads together to an idle port, so that their addresses can meet in one cycle
        pairs = {number: number * RANDOM_READS // RANDOM_WRITES for number in range(PAIR_EVERY - 1, RANDOM_WRITES, PAIR_EVERY)}
        paired_reads = {}

        def idle_before(writes: int, reads: int, master=master) -> bool:
            return all(burst.response is not None for burst in master.writes[:writes] + master.reads[:reads])

        # Queue the writes, with gaps after the previous address and data delays
        previous = None
        for number in range(RANDOM_WRITES):
            region, set_index, first, length = random_burst(env, rng, windows)
            gap = rng.choice((0, 0, 1, 2, 4, 8, 30))
            delay = rng.choice((None, 0, 0, 0, 1, 3, 20, 45))
            words = entries(env, region, length).tolist()
            gate = None if previous is None else (lambda previous=previous, gap=gap: previous.accepted is not None and master.cycle >= previous.accepted + gap)
            if number in pairs:
                gate = lambda number=number: idle_before(number, pairs[number])
                paired_reads[pairs[number]] = (shadow_address(env, region, set_index, first), length, gate)
            burst = master.write(f"W{number}", shadow_address(env, region, set_index, first), words, gate=gate)
            if delay is not None:
                burst.data_gate = lambda burst=burst, delay=delay: burst.accepted is not None and master.cycle >= burst.accepted + delay
            previous = burst

        # Queue the reads
        previous = None
        for number in range(RANDOM_READS):
            region, set_index, first, length = random_burst(env, rng, windows)
            gap = rng.choice((0, 0, 0, 1, 2, 5))
            gate = None if previous is None else (lambda previous=previous, gap=gap: previous.accepted is not None and master.cycle >= previous.accepted + gap)
            addr = shadow_address(env, region, set_index, first)
            if number in paired_reads:
                addr, length, gate = paired_reads[number]
            previous = master.read(f"R{number}", addr, length, gate=gate)

        await master.run()
        beats = check_port(env, master, label)
        total_beats += beats
        busy += master.both_waiting
        ties += master.ties
        env.log.info(
            f"order: {label} (bready {bready_prob}, rready {rready_prob}): {len(master.writes)} writes and "
            f"{len(master.reads)} reads in {master.cycle} cycles, {beats} read beats checked, at most "
            f"{master.most_writes} writes and {master.most_reads} reads waiting at once, "
            f"{master.both_waiting} cycles with a write and two reads outstanding, "
            f"{master.ties} AW and AR handshakes in one cycle"
        )
        check(env, master.most_writes >= 2 and master.most_reads >= 2, f"{label}: at most {master.most_writes} writes and {master.most_reads} reads were outstanding at once")
    check(env, busy > 0, "no cycle had a write and two reads outstanding at once")
    check(env, ties > 0, "no AW and AR handshakes fell in one cycle")
    env.log.info(f"order: {total_beats} read beats checked in {len(RANDOM_ROUNDS)} rounds")
    await env.finish()


# pytest entry points


def test_stale_read_se():
    run_test(SE_SMALL, MODULE, "stale_read", seed="table_order_stale_se")


def test_stale_read_de():
    run_test(DE_SMALL, MODULE, "stale_read", seed="table_order_stale_de")


def test_write_held_off_se():
    run_test(SE_SMALL, MODULE, "write_held_off", seed="table_order_held_off_se")


def test_write_held_off_de():
    run_test(DE_SMALL, MODULE, "write_held_off", seed="table_order_held_off_de")


def test_random_order_se():
    run_test(SE_SMALL, MODULE, "random_order", seed="table_order_random_se")


def test_random_order_de():
    run_test(DE_SMALL, MODULE, "random_order", seed="table_order_random_de")
