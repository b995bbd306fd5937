"""Converter model for tracker stimulus."""

from __future__ import annotations

from dataclasses import dataclass

import numpy as np

from model import vhc_model as vm

FULL_SCALE = (1 << 20) - 1
SHIELDED = (0, 1)
INJECTION = 63
SIGNAL_RANGE = (20_000, 300_000)


@dataclass
class Residuals:
    """Remaining slice error of one set's slice table, per converter and slice."""

    gain: np.ndarray
    offset: np.ndarray

    @property
    def worst_gain(self) -> float:
        return float(np.abs(self.gain).max())

    @property
    def worst_offset(self) -> float:
        return float(np.abs(self.offset).max())


class Converters:
    """Channels of every converter with their true slice offsets and gains.

    Channel c in view v is converted by slice s = (c + v) mod 8 of converter c / 64 and
    reads its pedestal + o(s) + g(s) * charge + noise, rounded and clipped to the code
    range. The shielded channels get no charge. The injection channel gets a fixed charge,
    sized so that it corrects to the injection target through the flat gain given here,
    while injection is on. Every other channel gets a random signal, or the flat level of
    its pixel in a flat frame.
    """

    def __init__(
        self,
        num_conv: int,
        rng: np.random.Generator,
        target: int,
        pedestal16=None,
        flat_gain=None,
        shielded_noise: float = 1.0,
        injection_noise: float = 4.0,
        signal_noise: float = 2.0,
    ):
        self.num_conv = num_conv
        self.num_chan = vm.CHAN_PER_CONV * num_conv
        self.rng = rng
        self.target = target
        count = self.num_chan
        self.channels = np.arange(count)
        self.local = self.channels % vm.CHAN_PER_CONV
        self.converter = self.channels // vm.CHAN_PER_CONV
        self.shielded = np.isin(self.local, SHIELDED)
        self.injection_channel = self.local == INJECTION
        self.pedestal16 = (
            np.asarray(pedestal16, np.int64) if pedestal16 is not None else rng.integers(16 * 800, 16 * 3000, count)
        )
        self.flat_gain = (
            np.asarray(flat_gain, np.int64) if flat_gain is not None else np.full(count, vm.IDENTITY_GAIN, np.int64)
        )
        self.charge = target * vm.IDENTITY_GAIN / self.flat_gain.astype(np.float64)
        self.pixel = rng.uniform(0.97, 1.03, count)
        self.noise = np.where(
            self.shielded, shielded_noise, np.where(self.injection_channel, injection_noise, signal_noise)
        )
        self.true_offset = np.zeros((num_conv, vm.NUM_SLICES))
        self.true_gain = np.ones((num_conv, vm.NUM_SLICES))
        self.stuck = {}
        self.outlier_share = 0.0
        self.outliers = 0

    # Drift

    def step(self, gain_steps=None, offset_steps=None) -> None:
        """Apply steps, given as {(converter, slice): relative gain step or offset step in LSB}."""
        for (conv, slice_index), amount in (gain_steps or {}).items():
            self.true_gain[conv, slice_index] *= 1.0 + amount
        for (conv, slice_index), amount in (offset_steps or {}).items():
            self.true_offset[conv, slice_index] += amount

    # Views

    def codes(self, view_number: int, injection: bool = True, flat_level: float | None = None) -> np.ndarray:
        """Codes of one view; flat_level gives a flat frame, injection=False a dark one."""
        slices = (self.channels + view_number) % vm.NUM_SLICES
        offset = self.true_offset[self.converter, slices]
        gain = self.true_gain[self.converter, slices]
        if flat_level is not None:
            signal = flat_level * self.pixel
        elif injection:
            signal = self.rng.uniform(*SIGNAL_RANGE, self.num_chan)
        else:
            signal = np.zeros(self.num_chan)
        signal = np.where(self.shielded, 0.0, signal)
        signal = np.where(self.injection_channel, self.charge if injection else 0.0, signal)
        level = self.pedestal16 / 16.0 + offset + gain * signal
        noisy = level + self.rng.normal(0.0, 1.0, self.num_chan) * self.noise
        codes = np.clip(np.rint(noisy), 0, FULL_SCALE - 1).astype(np.int64)
        for channel, code in self.stuck.items():
            codes[channel] = code
        if self.outlier_share:
            codes = self._outliers(codes)
        return codes

    def _outliers(self, codes: np.ndarray) -> np.ndarray:
        """Spikes beyond every tracker limit, or full-scale codes, on reference readings."""
        reference = np.flatnonzero(self.shielded | self.injection_channel)
        hit = reference[self.rng.random(reference.size) < self.outlier_share]
        hit = np.array([channel for channel in hit if channel not in self.stuck], dtype=np.int64)
        if hit.size:
            spike = self.rng.integers(6_000, 60_000, hit.size)
            full = self.rng.random(hit.size) < 0.5
            codes[hit] = np.where(full, FULL_SCALE, np.minimum(codes[hit] + spike, FULL_SCALE - 1))
            self.outliers += int(hit.size)
        return codes

    # Residuals

    def residuals(self, slice_offset, slice_gain, dark16=None, flat_gain=None) -> Residuals:
        """Noise-free slice error left by one set's slice table.

        The gain residual is the relative error of the corrected injection reading against
        the injection target, which the tracker drives to zero. The offset residual, in LSB,
        is the mean of what the two shielded channels still read after correction.
        """
        dark16 = np.zeros(self.num_chan) if dark16 is None else np.asarray(dark16, np.float64)
        flat_gain = self.flat_gain if flat_gain is None else np.asarray(flat_gain, np.float64)
        slice_offset = vm.to_signed(np.asarray(slice_offset, np.int64), 16).reshape(self.num_conv, vm.NUM_SLICES)
        slice_gain = np.asarray(slice_gain, np.float64).reshape(self.num_conv, vm.NUM_SLICES)
        base = vm.CHAN_PER_CONV * np.arange(self.num_conv)[:, None]
        injection = base + INJECTION
        level = (
            (self.pedestal16[injection] - dark16[injection]) / 16.0
            + self.true_offset
            + self.true_gain * self.charge[injection]
            - slice_offset / 16.0
        )
        corrected = level * slice_gain / (1 << 23) * flat_gain[injection] / (1 << 22)
        gain = corrected / self.target - 1.0
        shielded = [
            (self.pedestal16[base + local] - dark16[base + local]) / 16.0 + self.true_offset - slice_offset / 16.0
            for local in SHIELDED
        ]
        return Residuals(gain=gain, offset=(shielded[0] + shielded[1]) / 2.0)


def format_residuals(residuals: Residuals, label: str) -> list[str]:
    """One line per converter: gain residual in percent and offset residual in LSB per slice."""
    lines = []
    for conv in range(residuals.gain.shape[0]):
        gains = " ".join(f"{100 * value:+.5f}" for value in residuals.gain[conv])
        offsets = " ".join(f"{value:+.2f}" for value in residuals.offset[conv])
        lines.append(f"{label} converter {conv}: gain % [{gains}] offset LSB [{offsets}]")
    return lines
