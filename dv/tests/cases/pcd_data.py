"""Photon-counting test data: counts, curves, tables and bad-pixel maps.

Counts follow a detector with dead time: a pixel sees n photons in a view and counts
m = n exp(-n tau) of them (paralyzable) or m = n / (1 + n tau) (non-paralyzable), drawn as
Poisson counts, with the higher thresholds thinned from the lower ones so that
C0 >= C1 >= C2 >= C3. A counter stops at 65,535.

Curves map the rate index u (the measured rate times the dead time, scaled so that u = 2^16
is the normalized rate RATE_TOP) to the factor k = n / m. Software would compute them from
calibration scans; here they come from the same two dead-time models, with per-threshold
spectral terms, and a measured style with noise and dips.
"""

from __future__ import annotations

import hashlib

import numpy as np

THRESHOLDS = 4
SEGMENTS = 256
COUNT_MAX = 0xFFFF
CURVE_ONE = 1 << 16
CURVE_MAX = (1 << 18) - 1
STEP_MIN = -(1 << 17)
STEP_MAX = (1 << 17) - 1
COEF_ONE = 1 << 14
COEF_MIN = -(1 << 15)
COEF_MAX = (1 << 15) - 1
DEAD_TIME_MAX = 0xFFF

# Normalized measured rate at u = 2^16, and the share of counts above each threshold
RATE_TOP = 0.3
THRESHOLD_SHARES = (1.0, 0.72, 0.45, 0.2)
SPECTRAL_SHIFT = (0.0, 0.25, 0.5, 0.8)

BAD_KINDS = ("none", "alone", "pairs", "row_ends", "whole_rows", "all")


def rng_for(name: str) -> np.random.Generator:
    """A generator seeded from a readable name."""
    digest = hashlib.sha256(name.encode()).digest()
    return np.random.default_rng(int.from_bytes(digest[:8], "little"))


# Dead-time models


def lambert_w0(x) -> np.ndarray:
    """Principal branch of the Lambert W function for -1/e <= x <= 0."""
    x = np.asarray(x, dtype=np.float64)
    w = np.where(x > -0.3, x - x * x, -1.0 + np.sqrt(np.maximum(2.0 * (1.0 + np.e * x), 0.0)))
    for _ in range(60):
        e = np.exp(w)
        f = w * e - x
        w = w - f / np.maximum(e * (w + 1.0) - (w + 2.0) * f / (2.0 * w + 2.0 + 1e-300), 1e-300)
    return w


def true_rate(measured, model: str) -> np.ndarray:
    """n tau from the measured m tau."""
    measured = np.asarray(measured, dtype=np.float64)
    if model == "paralyzable":
        return -lambert_w0(-np.minimum(measured, 1.0 / np.e))
    return measured / (1.0 - np.minimum(measured, 0.99))


def measured_rate(true, model: str) -> np.ndarray:
    """m tau from the true n tau."""
    true = np.asarray(true, dtype=np.float64)
    if model == "paralyzable":
        return true * np.exp(-true)
    return true / (1.0 + true)


# Curves


def curve_from_points(points) -> tuple[np.ndarray, np.ndarray]:
    """K and D (256 x 4 integers, 16 fraction bits) from k at u = 256 j for j = 0 to 256."""
    points = np.asarray(points, dtype=np.float64)
    fixed = np.clip(np.rint(points * CURVE_ONE), 0, CURVE_MAX).astype(np.int64)
    base = fixed[:SEGMENTS]
    step = np.clip(fixed[1:] - fixed[:SEGMENTS], STEP_MIN, STEP_MAX)
    return base, step


def model_curves(model: str = "paralyzable") -> tuple[np.ndarray, np.ndarray]:
    """Curves of a dead-time model with a spectral term per threshold."""
    measured = RATE_TOP * np.arange(SEGMENTS + 1) / SEGMENTS
    true = true_rate(measured, model)
    base_factor = np.where(measured > 0, true / np.maximum(measured, 1e-300), 1.0)
    points = np.stack([base_factor / (1.0 + shift * (true - measured)) for shift in SPECTRAL_SHIFT], axis=1)
    return curve_from_points(points)


def measured_curves(name: str, model: str = "paralyzable") -> tuple[np.ndarray, np.ndarray]:
    """Curves as a calibration scan gives them: the model with noise and a few dips."""
    rng = rng_for(name)
    measured = RATE_TOP * np.arange(SEGMENTS + 1) / SEGMENTS
    true = true_rate(measured, model)
    base_factor = np.where(measured > 0, true / np.maximum(measured, 1e-300), 1.0)
    points = np.stack([base_factor / (1.0 + shift * (true - measured)) for shift in SPECTRAL_SHIFT], axis=1)
    points *= 1.0 + rng.normal(0.0, 0.003, points.shape)
    for _ in range(6):
        start = int(rng.integers(0, SEGMENTS - 8))
        points[start : start + 4] *= 1.0 - 0.02 * rng.random()
    return curve_from_points(points)


def random_curves(name: str, extremes: bool = True) -> tuple[np.ndarray, np.ndarray]:
    """K and D anywhere in their ranges, the range ends included, so the clamp of k acts."""
    rng = rng_for(name)
    base = rng.integers(0, CURVE_MAX + 1, (SEGMENTS, THRESHOLDS))
    step = rng.integers(STEP_MIN, STEP_MAX + 1, (SEGMENTS, THRESHOLDS))
    if extremes:
        picks = rng.random((SEGMENTS, THRESHOLDS))
        base = np.where(picks < 0.15, CURVE_MAX, np.where(picks < 0.3, 0, base))
        picks = rng.random((SEGMENTS, THRESHOLDS))
        step = np.where(picks < 0.15, STEP_MAX, np.where(picks < 0.3, STEP_MIN, step))
    return base.astype(np.int64), step.astype(np.int64)


# Coefficients


def sharing_matrices(strength: float = 0.04) -> tuple[np.ndarray, np.ndarray]:
    """M and K for charge sharing: y = C' - K S with a small share taken from the neighbours."""
    m = np.eye(THRESHOLDS) * (1.0 + 4 * strength)
    k = np.full((THRESHOLDS, THRESHOLDS), strength / 4) + np.eye(THRESHOLDS) * strength * 0.75
    return to_coef(m), to_coef(k)


def energy_bin_matrices() -> tuple[np.ndarray, np.ndarray]:
    """M giving energy-bin counts (C_b - C_(b+1)) and a small K."""
    m = np.eye(THRESHOLDS) - np.eye(THRESHOLDS, k=1)
    k = 0.01 * (np.eye(THRESHOLDS) - np.eye(THRESHOLDS, k=1))
    return to_coef(m), to_coef(k)


def to_coef(values) -> np.ndarray:
    return np.clip(np.rint(np.asarray(values) * COEF_ONE), COEF_MIN, COEF_MAX).astype(np.int64)


def random_matrices(name: str, extremes: bool = True) -> tuple[np.ndarray, np.ndarray]:
    """M and K anywhere in their range, with -2 and 2 - 2^-14 in a share of the entries."""
    rng = rng_for(name)
    m = rng.integers(COEF_MIN, COEF_MAX + 1, (THRESHOLDS, THRESHOLDS))
    k = rng.integers(COEF_MIN, COEF_MAX + 1, (THRESHOLDS, THRESHOLDS))
    if extremes:
        for matrix in (m, k):
            picks = rng.random(matrix.shape)
            matrix[picks < 0.2] = COEF_MIN
            matrix[(picks >= 0.2) & (picks < 0.4)] = COEF_MAX
    return m.astype(np.int64), k.astype(np.int64)


# Pixel tables


def dead_times(name: str, count: int, mean: int = 2000, spread: float = 0.1) -> np.ndarray:
    """Per-pixel DEAD_TIME around a mean."""
    rng = rng_for(name)
    values = np.rint(mean * (1.0 + spread * rng.standard_normal(count)))
    return np.clip(values, 1, DEAD_TIME_MAX).astype(np.int64)


def bad_map(kind: str, row_len: int, num_rows: int, name: str = "bad", capacity: int | None = None) -> np.ndarray:
    """A bad-pixel map of capacity entries (row_len x num_rows by default).

    Kinds: none, alone (isolated pixels), pairs (two adjacent in a row), row_ends (the first
    and last pixel of rows), whole_rows (every pixel of some rows), all.
    """
    rng = rng_for(name)
    pixels = row_len * num_rows
    grid = np.zeros((num_rows, row_len), dtype=bool)
    if kind == "alone":
        for row in range(num_rows):
            for column in range(1 + (row % 3), row_len - 1, 4):
                grid[row, column] = rng.random() < 0.7
    elif kind == "pairs":
        for row in range(num_rows):
            start = int(rng.integers(0, max(row_len - 1, 1)))
            grid[row, start : start + 2] = True
            if row % 2 and row_len >= 6:
                grid[row, 0:2] = True
                grid[row, row_len - 2 :] = True
    elif kind == "row_ends":
        grid[:, 0] = True
        grid[::2, -1] = True
        grid[1::3, 1] = True
    elif kind == "whole_rows":
        grid[:: max(num_rows // 2, 1)] = True
        if num_rows > 2:
            grid[num_rows - 1] = True
            grid[1, ::2] = True
    elif kind == "all":
        grid[:] = True
    elif kind != "none":
        raise ValueError(f"unknown bad map {kind}")
    result = np.zeros(capacity or pixels, dtype=np.int64)
    result[:pixels] = grid.reshape(-1)
    return result


def pixel_table(dead_time, bad, capacity: int) -> np.ndarray:
    """Pixel table words (13 bits) of capacity entries."""
    words = np.zeros(capacity, dtype=np.int64)
    dead_time = np.asarray(dead_time, dtype=np.int64)
    bad = np.asarray(bad, dtype=np.int64)
    words[: dead_time.size] = dead_time & DEAD_TIME_MAX
    words[: bad.size] |= (bad & 1) << 12
    return words


def rate_scale_for(dead_time_mean: float, full_scale_count: float) -> int:
    """RATE_SCALE that puts u = 2^16 at C0 = full_scale_count for the mean dead time."""
    value = round((1 << 40) / (full_scale_count * dead_time_mean))
    return int(min(max(value, 1), 0xFFFF))


# Counts


def thin(rng: np.random.Generator, c0: np.ndarray, shares) -> np.ndarray:
    """Counts above every threshold from C0 by binomial thinning, so C0 >= C1 >= C2 >= C3."""
    shares = np.broadcast_to(np.asarray(shares, dtype=np.float64), (c0.size, THRESHOLDS))
    counts = np.zeros((c0.size, THRESHOLDS), dtype=np.int64)
    counts[:, 0] = c0
    for b in range(1, THRESHOLDS):
        ratio = np.clip(shares[:, b] / np.maximum(shares[:, b - 1], 1e-12), 0.0, 1.0)
        counts[:, b] = rng.binomial(counts[:, b - 1], ratio)
    return counts


def flux_counts(
    name: str,
    true_rate_norm,
    dead_time,
    full_scale_count: float,
    model: str = "paralyzable",
) -> np.ndarray:
    """Poisson counts of pixels with true normalized rates n tau (one per pixel).

    full_scale_count is the C0 at which the measured normalized rate reaches RATE_TOP for
    the mean dead time (where u reaches 2^16), and dead_time scales tau per pixel.
    """
    rng = rng_for(name)
    true_rate_norm = np.asarray(true_rate_norm, dtype=np.float64)
    dead_time = np.asarray(dead_time, dtype=np.float64)
    tau_scale = dead_time / dead_time.mean() if dead_time.size else dead_time
    true_scaled = true_rate_norm * tau_scale
    measured = measured_rate(true_scaled, model)
    expected = measured / np.maximum(tau_scale, 1e-12) * (full_scale_count / RATE_TOP)
    c0 = np.minimum(rng.poisson(expected), COUNT_MAX)
    shares = np.array(THRESHOLD_SHARES)[None, :] * (1.0 + np.array(SPECTRAL_SHIFT)[None, :] * true_scaled[:, None])
    shares = np.minimum(shares, 1.0)
    shares[:, 0] = 1.0
    return thin(rng, c0, shares)


def flux_sweep(count: int, top: float = 1.6) -> np.ndarray:
    """True normalized rates from zero to past the out-of-range point over count pixels.

    The measured rate reaches RATE_TOP at n tau of about 0.49 (paralyzable); top 1.6 goes past
    it and past the paralyzable maximum at n tau = 1.
    """
    return np.linspace(0.0, top, count)


def random_counts(name: str, count: int, high: int = COUNT_MAX - 1) -> np.ndarray:
    """Valid ordered counts over the whole range (log-uniform C0), 0 and high included."""
    rng = rng_for(name)
    c0 = np.rint(np.exp(rng.uniform(0.0, np.log(high + 1.0), count)) - 1.0).astype(np.int64)
    c0[rng.random(count) < 0.05] = 0
    c0[rng.random(count) < 0.05] = high
    shares = np.array(THRESHOLD_SHARES)
    return thin(rng, np.clip(c0, 0, min(high, COUNT_MAX - 1)), shares)


def inject(counts: np.ndarray, cause: str, positions) -> np.ndarray:
    """Make the pixels at positions invalid by cause: saturated (one counter at 65,535, order
    kept) or order (C_b < C_(b+1) for one b)."""
    counts = counts.copy()
    for number, position in enumerate(np.atleast_1d(positions).tolist()):
        if cause == "saturated":
            top = number % THRESHOLDS
            counts[position, : top + 1] = COUNT_MAX
        elif cause == "order":
            b = number % (THRESHOLDS - 1)
            counts[position, b + 1] = counts[position, b] + 1 + number % 7
            counts[position, b + 1] = min(counts[position, b + 1], COUNT_MAX - 1)
            if counts[position, b] >= counts[position, b + 1]:
                counts[position, b] = counts[position, b + 1] - 1
        else:
            raise ValueError(f"unknown cause {cause}")
    return counts
