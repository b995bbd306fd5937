"""Output stream scoreboard."""

from __future__ import annotations

from collections import deque

import numpy as np

from model import vhc_model as vm

MAX_MESSAGES = 40
MAX_SAMPLES_SHOWN = 6


class Scoreboard:
    """Checks every output view against the model, in order."""

    def __init__(self, model: vm.VhcModel, log=print):
        self.model = model
        self.log = log
        self.expected = deque()
        self.errors = []
        self.gaps = []
        self.float_stats = vm.FloatStats()
        self.position = 0
        self.views_checked = 0
        self.samples_checked = 0
        self.sample_mismatches = 0
        self.flag_counts = np.zeros(8, dtype=np.int64)
        self.trailers_seen = []

    # Expectations

    def expect(self, views) -> None:
        for view in views:
            if not view.dropped:
                self.expected.append(view)

    def error(self, message: str) -> None:
        if len(self.errors) < MAX_MESSAGES:
            self.log(f"scoreboard: {message}")
        self.errors.append(message)

    # Checking

    def check(self, sink, final: bool = False) -> None:
        """Check every complete output view received since the last call."""
        data, user, last = sink.arrays(self.position)
        ends = np.flatnonzero(last & ~user)
        start = 0
        for end in ends:
            self._check_view(data[start : end + 1], user[start : end + 1], last[start : end + 1])
            start = end + 1
        self.position += start
        if final:
            self.check_partial(sink)

    def check_partial(self, sink) -> None:
        """Beats after the last trailer must be the open view's header and samples so far."""
        data, user, last = sink.arrays(self.position)
        if data.size == 0:
            return
        model = self.model
        view = model.open_view
        if view is None or view.dropped:
            self.error(f"{data.size} output beats after the last trailer with no open view")
            return
        if self.expected:
            self.error(f"{data.size} output beats after the last trailer, {len(self.expected)} closed views missing")
            return
        received = sum(part[0].size for part in model.open_parts)
        if not user[0] or data[0] != view.header:
            self.error(f"open view {view.index}: first beat {data[0]:#010x} is not its header")
        if data.size - 1 > received or user[1:].any() or last.any():
            self.error(f"open view {view.index}: {data.size - 1} beats after its header, {received} forwarded")

    def _check_view(self, data, user, last) -> None:
        if not self.expected:
            self.error(f"unexpected output view with header {data[0]:#010x} ({data.size} beats)")
            return
        view = self.expected.popleft()
        model = self.model
        name = f"view {view.index} (number {view.view})"
        count = view.samples
        self.trailers_seen.append(int(data[-1]))

        # Framing
        if data.size != count + 2:
            self.error(f"{name}: {data.size} output beats, expected {count + 2}")
        if not user[0] or last[0]:
            self.error(f"{name}: first beat has tuser={int(user[0])} tlast={int(last[0])}")
        if data[0] != view.header:
            self.error(f"{name}: header {data[0]:#010x}, expected {view.header:#010x}")
        if user[1:].any() or last[:-1].any():
            self.error(f"{name}: tuser or tlast inside the view")

        # Banks
        trailer = int(data[-1])
        try:
            tables = model.resolve_tables(view, trailer)
        except vm.ModelError as problem:
            self.error(f"{name}: {problem}")
            model.count("VIEW_OUT")
            return
        except vm.ModelGap as gap:
            self.gaps.append(f"{name}: {gap}")
            self.error(f"{name}: model cannot predict: {gap}")
            model.count("VIEW_OUT")
            return
        expected_trailer = model.expected_trailer(view, tables)
        if trailer != expected_trailer:
            self.error(
                f"{name}: trailer {trailer:#010x}, expected {expected_trailer:#010x} "
                f"(differs in {trailer ^ expected_trailer:#010x})"
            )

        # Samples
        result = model.correct(view, tables)
        model.account_output(result)
        try:
            model.track(view, tables, result)
        except vm.ModelGap as gap:
            self.gaps.append(f"{name}: {gap}")
            self.error(f"{name}: model cannot predict the tracker: {gap}")
        self.views_checked += 1
        got = data[1 : 1 + count] if data.size == count + 2 else None
        if got is None:
            return
        self.samples_checked += count
        for bit in range(8):
            self.flag_counts[bit] += int(np.count_nonzero((got >> (24 + bit)) & 1))
        wrong = np.flatnonzero(got != result.words)
        if wrong.size:
            self.sample_mismatches += int(wrong.size)
            shown = ", ".join(
                f"c{channel} code {int(view.codes[channel]):#07x}: got {int(got[channel]):#010x} "
                f"expected {int(result.words[channel]):#010x}"
                for channel in wrong[:MAX_SAMPLES_SHOWN]
            )
            self.error(f"{name}: {wrong.size} of {count} samples differ ({shown})")
        # Interpolated samples take a neighbour's value, so they have no float64 reference
        plain = (result.words & vm.SMP_INTERP) == 0
        received = vm.to_signed(got.astype(np.int64) & vm.SMP_VALUE_MASK, 24)
        saturated = (got & vm.SMP_SAT_OUT) != 0
        self.float_stats.add(received[plain], result.reference[plain], saturated[plain])

    # Summary

    def report(self) -> str:
        stats = self.float_stats
        return (
            f"{self.views_checked} views and {self.samples_checked} samples checked, "
            f"{self.sample_mismatches} samples differ, {len(self.errors)} errors; "
            f"float64 reference: worst {stats.worst:.4f} LSB over {stats.samples} samples, "
            f"{stats.beyond} beyond 1 LSB, {stats.off_by_one} off the rounded value by 1"
        )
