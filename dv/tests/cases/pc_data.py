"""Projection data classes for the compressor.

phantom: projections of a body phantom with lungs, bones and an insert, Poisson noise.
flat: air views, Poisson noise around the flat target.
dark: tube-off views, electronic noise around 0.
white_noise: uniform values over the 24-bit range with random side fields.
constant: one value and one side field throughout.
alternating: +2^23 - 1 and -2^23 in turn.
random_sides: phantom values with a random side field on every sample.
sparse_sides: phantom values with a random flag byte on about 1% of samples.
escapes: small residuals with escapes at chosen block positions.

Phantom, flat and dark views carry about one bad channel in a thousand, replaced along its
row and flagged as the calibration engine does.
"""

from __future__ import annotations

import hashlib

import numpy as np

VALUE_BITS = 24
VALUE_MIN = -(1 << (VALUE_BITS - 1))
VALUE_MAX = (1 << (VALUE_BITS - 1)) - 1
BLOCK_LEN = 16

# Calibration engine output
FLAT_TARGET = 1 << 19
FLAG_BAD = 1 << 4
FLAG_INTERP = 1 << 6
FLAG_INTERP_FAIL = 1 << 7

# Acquisition
AIR_PHOTONS = 200_000
ELECTRONIC_SIGMA = 2.0
DARK_SIGMA = 3.0
BAD_CHANNEL_FRACTION = 1e-3
SPARSE_SIDE_FRACTION = 0.01
ARC_COLUMNS = 1024
CHIP_COLUMNS = 128
COLUMN_PITCH_MM = 0.5
ROW_PITCH_MM = 0.5

# Phantom ellipsoids: centre (mm), semi-axes (mm), rotation (rad), attenuation (1/mm)
WATER_MU = 0.019
PHANTOM = (
    ((0.0, 0.0, 0.0), (160.0, 120.0, 2000.0), 0.0, WATER_MU),
    ((-60.0, 5.0, 20.0), (45.0, 70.0, 150.0), 0.2, -0.015),
    ((60.0, 5.0, 20.0), (45.0, 70.0, 150.0), -0.2, -0.015),
    ((-75.0, -60.0, 0.0), (15.0, 12.0, 400.0), 0.5, 0.02),
    ((75.0, -60.0, 0.0), (15.0, 12.0, 400.0), -0.5, 0.02),
    ((0.0, -95.0, 0.0), (20.0, 14.0, 400.0), 0.0, 0.025),
    ((20.0, -30.0, 5.0), (10.0, 10.0, 10.0), 0.0, 0.005),
)


def rng_for(name: str) -> np.random.Generator:
    """Return a generator seeded from a readable name."""
    digest = hashlib.sha256(name.encode()).digest()
    return np.random.default_rng(int.from_bytes(digest[:8], "little"))


def pack(values, sides) -> np.ndarray:
    """Pack signed values and side fields into 32-bit sample words."""
    values = np.asarray(values, dtype=np.int64)
    sides = np.broadcast_to(np.asarray(sides, dtype=np.int64), values.shape)
    return (((sides & 0xFF) << VALUE_BITS) | (values & ((1 << VALUE_BITS) - 1))).astype(np.uint32)


def _rows(num_samples: int, row_len: int) -> int:
    return max(1, -(-num_samples // row_len))


def line_integrals(rows: int, row_len: int, angle: float, first_column: int) -> np.ndarray:
    """Attenuation line integrals of the phantom on a rows x row_len detector patch."""
    column = first_column + np.arange(row_len) - (ARC_COLUMNS - 1) / 2
    offset = column * COLUMN_PITCH_MM
    height = (np.arange(rows) - (rows - 1) / 2) * ROW_PITCH_MM
    offset, height = np.meshgrid(offset, height)
    direction = np.array([np.cos(angle), np.sin(angle), 0.0])
    normal = np.array([-np.sin(angle), np.cos(angle), 0.0])
    total = np.zeros_like(offset)

    for centre, axes, rotation, mu in PHANTOM:
        # Map the rays into the ellipsoid's unit-sphere frame
        cos_r, sin_r = np.cos(rotation), np.sin(rotation)
        to_local = np.array([[cos_r, sin_r, 0.0], [-sin_r, cos_r, 0.0], [0.0, 0.0, 1.0]])
        scale = 1.0 / np.asarray(axes)
        start = (
            offset[..., None] * normal
            + height[..., None] * np.array([0.0, 0.0, 1.0])
            - np.asarray(centre)
        )
        start = (start @ to_local.T) * scale
        step = (to_local @ direction) * scale

        # Solve for the chord through the unit sphere
        step_sq = step @ step
        along = start @ step
        discriminant = along**2 - step_sq * ((start * start).sum(axis=-1) - 1.0)
        chord = 2.0 * np.sqrt(np.clip(discriminant, 0.0, None)) / step_sq
        total += mu * chord
    return total


def _interpolate_bad(grid: np.ndarray, bad: np.ndarray) -> np.ndarray:
    """Replace bad channels along their row and return the side fields that flag them."""
    good = ~bad
    padded = np.pad(grid, ((0, 0), (1, 1)))
    good_padded = np.pad(good, ((0, 0), (1, 1)))
    left, right = padded[:, :-2], padded[:, 2:]
    left_good, right_good = good_padded[:, :-2], good_padded[:, 2:]

    # Average two good neighbours, take one, or keep the own value
    both = bad & left_good & right_good
    one = bad & (left_good ^ right_good)
    grid[both] = np.floor_divide(left + right + 1, 2)[both]
    grid[one] = np.where(left_good, left, right)[one]
    sides = np.zeros_like(grid)
    sides[bad] = FLAG_BAD | FLAG_INTERP
    sides[bad & ~left_good & ~right_good] = FLAG_BAD | FLAG_INTERP_FAIL
    return sides


def _counts_to_values(rng: np.random.Generator, expected_counts: np.ndarray) -> np.ndarray:
    counts = rng.poisson(expected_counts)
    values = counts * (FLAT_TARGET / AIR_PHOTONS) + rng.normal(0.0, ELECTRONIC_SIGMA, counts.shape)
    return np.clip(np.rint(values), VALUE_MIN, VALUE_MAX).astype(np.int64)


def _finish(rng, grid: np.ndarray, num_samples: int) -> np.ndarray:
    sides = _interpolate_bad(grid, rng.random(grid.shape) < BAD_CHANNEL_FRACTION)
    return pack(grid.ravel()[:num_samples], sides.ravel()[:num_samples])


def phantom(
    name: str,
    num_samples: int,
    row_len: int = 128,
    angle: float | None = None,
    first_column: int | None = None,
) -> np.ndarray:
    rng = rng_for(name)
    if angle is None:
        angle = rng.uniform(0.0, np.pi)
    if first_column is None:
        first_column = CHIP_COLUMNS * int(rng.integers(0, ARC_COLUMNS // CHIP_COLUMNS))
    integrals = line_integrals(_rows(num_samples, row_len), row_len, angle, first_column)
    grid = _counts_to_values(rng, AIR_PHOTONS * np.exp(-integrals))
    return _finish(rng, grid, num_samples)


def flat(name: str, num_samples: int, row_len: int = 128) -> np.ndarray:
    rng = rng_for(name)
    shape = (_rows(num_samples, row_len), row_len)
    grid = _counts_to_values(rng, np.full(shape, float(AIR_PHOTONS)))
    return _finish(rng, grid, num_samples)


def dark(name: str, num_samples: int, row_len: int = 128) -> np.ndarray:
    rng = rng_for(name)
    shape = (_rows(num_samples, row_len), row_len)
    grid = np.rint(rng.normal(0.0, DARK_SIGMA, shape)).astype(np.int64)
    return _finish(rng, grid, num_samples)


def white_noise(name: str, num_samples: int, row_len: int = 128) -> np.ndarray:
    rng = rng_for(name)
    values = rng.integers(VALUE_MIN, VALUE_MAX + 1, num_samples)
    return pack(values, rng.integers(0, 256, num_samples))


def constant(
    name: str, num_samples: int, row_len: int = 128, value: int = 0, side: int = 0
) -> np.ndarray:
    return pack(np.full(num_samples, value), side)


def alternating(name: str, num_samples: int, row_len: int = 128, side: int = 0) -> np.ndarray:
    values = np.where(np.arange(num_samples) % 2 == 0, VALUE_MAX, VALUE_MIN)
    return pack(values, side)


def random_sides(name: str, num_samples: int, row_len: int = 128) -> np.ndarray:
    words = phantom(name, num_samples, row_len).astype(np.int64)
    sides = rng_for(name + "/sides").integers(0, 256, num_samples)
    return pack(words, sides)


def sparse_sides(name: str, num_samples: int, row_len: int = 128) -> np.ndarray:
    words = phantom(name, num_samples, row_len).astype(np.int64)
    rng = rng_for(name + "/sides")
    flagged = rng.random(num_samples) < SPARSE_SIDE_FRACTION
    sides = np.where(flagged, rng.integers(1, 256, num_samples), words >> VALUE_BITS)
    return pack(words, sides)


def values_from_residuals(residuals, row_len: int) -> np.ndarray:
    """Build the values whose prediction residuals are the given ones."""
    values = np.zeros(len(residuals), dtype=np.int64)
    for index, residual in enumerate(np.asarray(residuals, dtype=np.int64)):
        row, column = divmod(index, row_len)
        if index == 0:
            predicted = 0
        elif row == 0:
            predicted = values[index - 1]
        elif column == 0:
            predicted = values[index - row_len]
        else:
            west = values[index - 1]
            north = values[index - row_len]
            north_west = values[index - row_len - 1]
            if north_west >= max(west, north):
                predicted = min(west, north)
            elif north_west <= min(west, north):
                predicted = max(west, north)
            else:
                predicted = west + north - north_west
        wrapped = (predicted + residual - VALUE_MIN) % (1 << VALUE_BITS) + VALUE_MIN
        values[index] = wrapped
    return values


def escapes(
    name: str,
    num_samples: int,
    row_len: int = 128,
    positions=(0,),
    blocks=None,
) -> np.ndarray:
    """Small residuals, with a residual of 2^20 to 2^22 in magnitude at the given block positions.

    A Rice option that codes such a residual without the escape costs at least 18 bits a
    sample, so with up to five positions a block Rice 0 with escapes is cheaper than it and
    than RAW, and every chosen position is coded as an escape.
    """
    rng = rng_for(name)
    residuals = rng.integers(-3, 4, num_samples)
    index = np.arange(num_samples)
    chosen = np.isin(index % BLOCK_LEN, np.atleast_1d(positions))
    if blocks is not None:
        chosen &= np.isin(index // BLOCK_LEN, np.atleast_1d(blocks))
    large = rng.integers(1 << 20, 1 << 22, num_samples) * rng.choice([-1, 1], num_samples)
    residuals = np.where(chosen, large, residuals)
    return pack(values_from_residuals(residuals, row_len), 0)


DATA_CLASSES = {
    "phantom": phantom,
    "flat": flat,
    "dark": dark,
    "white_noise": white_noise,
    "constant": constant,
    "alternating": alternating,
    "random_sides": random_sides,
    "sparse_sides": sparse_sides,
    "escapes": escapes,
}
