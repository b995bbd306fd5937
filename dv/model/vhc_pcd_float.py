"""Photon-counting correction engine float64 evaluation."""

from __future__ import annotations

import numpy as np

from model.vhc_pcd_model import (
    COEF_FRAC,
    COUNT_MAX,
    DEAD_TIME_MASK,
    GAIN_FRAC,
    PIXEL_BAD_BIT,
    THRESHOLDS,
    Y_FRAC,
    Y_MAX,
    Y_MIN,
    TableSet,
    neighbour_layout,
    pileup,
)


def float_view(counts, row_len: int, num_rows: int, rate_scale: int, tables: TableSet | None) -> np.ndarray:
    """y of every received pixel in output LSBs (2^-4 counts), evaluated in float64.

    The rate index, segment and fraction are the specified integers, and so is k (it is
    formed exactly, clamp included). C' = C k, the repair mean, S and y are real numbers; only
    the saturation of y is kept.
    """
    counts = np.asarray(counts, dtype=np.int64).reshape(-1, THRESHOLDS)
    count = len(counts)
    no_cal = tables is None or not tables.valid
    index, _, _, has_left, has_right, has_above, has_below = neighbour_layout(count, row_len, num_rows)

    # Take the same validity decisions as the block
    saturated = (counts == COUNT_MAX).any(axis=1)
    order = (counts[:, :-1] < counts[:, 1:]).any(axis=1)
    if no_cal:
        dead_time = np.zeros(count, dtype=np.int64)
        bad = np.zeros(count, dtype=bool)
    else:
        dead_time = tables.pixel[index] & DEAD_TIME_MASK
        bad = ((tables.pixel[index] >> PIXEL_BAD_BIT) & 1).astype(bool)
    _, _, _, out_of_range, gain, _ = pileup(counts, dead_time, rate_scale, None if no_cal else tables)
    invalid = bad | saturated | order | out_of_range
    valid = ~invalid

    # Scale without rounding
    cp_own = counts.astype(np.float64) * (gain.astype(np.float64) / 2.0**GAIN_FRAC)
    cp_own[out_of_range] = 0.0

    # Repair with the exact mean
    left_ok = np.zeros(count, dtype=bool)
    right_ok = np.zeros(count, dtype=bool)
    left_ok[1:] = has_left[1:] & valid[:-1]
    right_ok[:-1] = has_right[:-1] & valid[1:]
    left_cp = np.zeros_like(cp_own)
    right_cp = np.zeros_like(cp_own)
    left_cp[1:] = cp_own[:-1]
    right_cp[:-1] = cp_own[1:]
    replacement = np.where(
        (left_ok & right_ok)[:, None],
        (left_cp + right_cp) / 2.0,
        np.where(left_ok[:, None], left_cp, np.where(right_ok[:, None], right_cp, 0.0)),
    )
    cp = np.where(invalid[:, None], replacement, cp_own)
    unrecovered = invalid & ~(left_ok | right_ok)

    # Sum the neighbours with the same substitutions
    total = np.zeros_like(cp)
    for present, offset in ((has_left, -1), (has_right, 1), (has_above, -row_len), (has_below, row_len)):
        source = np.clip(index + offset, 0, max(count - 1, 0))
        usable = present.copy()
        usable[present] &= ~unrecovered[source[present]]
        total += np.where(usable[:, None], cp[source], cp) if count else cp

    # Apply the matrices and saturate
    if no_cal:
        m_matrix = np.eye(4)
        k_matrix = np.zeros((4, 4))
    else:
        m_raw, k_raw = tables.matrices()
        m_matrix = m_raw / 2.0**COEF_FRAC
        k_matrix = k_raw / 2.0**COEF_FRAC
    y = (cp @ m_matrix.T - total @ k_matrix.T) * 2.0**Y_FRAC
    return np.clip(y, Y_MIN, Y_MAX)


def worst_error(y_int, y_float) -> float:
    """Largest |integer y - float64 y| in output LSBs."""
    y_int = np.asarray(y_int, dtype=np.float64)
    if y_int.size == 0:
        return 0.0
    return float(np.abs(y_int - np.asarray(y_float)).max())
