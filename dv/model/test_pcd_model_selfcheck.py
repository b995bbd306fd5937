"""Photon-counting model checks."""

from __future__ import annotations

import sys
import zlib
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import vhc_pcd_model as pm  # noqa: E402
from model.vhc_pcd_float import float_view, worst_error  # noqa: E402
from tests.cases import pcd_data  # noqa: E402

MAX_ROW_LEN = 16
MAX_PIXELS = 256
ACCURACY_BOUND = 0.8125


def log(message: str) -> None:
    print(f"pcd model: {message}", flush=True)


# Independent scalar reference, one pixel at a time in plain integers


def floor_shift(value: int, shift: int) -> int:
    return value >> shift


def reference_view(counts, row_len, num_rows, rate_scale, tables):
    """y and flags of every received pixel, written from the specification's text."""
    counts = [[int(value) for value in pixel] for pixel in counts]
    count = len(counts)
    no_cal = tables is None or not tables.valid
    cp_own, invalid, flags = [], [], []
    for p, c in enumerate(counts):
        flag = 0
        if no_cal:
            dead_time, bad = 0, 0
        else:
            dead_time, bad = int(tables.pixel[p]) & 0xFFF, (int(tables.pixel[p]) >> 12) & 1
        saturated = any(value == 65535 for value in c)
        order = any(c[b] < c[b + 1] for b in range(3))
        u = floor_shift(c[0] * dead_time * rate_scale, 24)
        out_of_range = u >= 65536
        values = [0, 0, 0, 0]
        if not out_of_range:
            j, f = u >> 8, u % 256
            for b in range(4):
                if no_cal:
                    k = 1 << 24
                else:
                    base = int(tables.base[j, b])
                    step = int(tables.step[j, b])
                    step = step - (1 << 18) if step >= 1 << 17 else step
                    k = min(max(base * 256 + step * f, 0), (1 << 26) - 1)
                values[b] = floor_shift(c[b] * k + (1 << 12), 13)
        flag |= bad * pm.FLAG_BAD | saturated * pm.FLAG_SATURATED | order * pm.FLAG_ORDER
        flag |= out_of_range * pm.FLAG_RANGE | (pm.FLAG_NO_CAL if no_cal else 0)
        cp_own.append(values)
        invalid.append(bool(bad or saturated or order or out_of_range))
        flags.append(flag)

    # Repair
    final, unrecovered = [], []
    for p in range(count):
        r, c = divmod(p, row_len)
        if not invalid[p]:
            final.append(cp_own[p])
            unrecovered.append(False)
            continue
        sides = []
        if c > 0 and not invalid[p - 1]:
            sides.append(cp_own[p - 1])
        if c + 1 < row_len and p + 1 < count and not invalid[p + 1]:
            sides.append(cp_own[p + 1])
        if len(sides) == 2:
            final.append([(sides[0][b] + sides[1][b] + 1) >> 1 for b in range(4)])
        elif len(sides) == 1:
            final.append(list(sides[0]))
        else:
            final.append([0, 0, 0, 0])
        unrecovered.append(not sides)
        flags[p] |= pm.FLAG_INTERPOLATED if sides else pm.FLAG_UNRECOVERED

    # Neighbour sums, matrix, rounding and saturation
    if no_cal:
        m = [[(1 << 14) if b == i else 0 for i in range(4)] for b in range(4)]
        kk = [[0] * 4 for _ in range(4)]
    else:
        raw = [int(value) - (1 << 16) if int(value) >= 1 << 15 else int(value) for value in tables.coef]
        m = [[raw[4 * b + i] for i in range(4)] for b in range(4)]
        kk = [[raw[16 + 4 * b + i] for i in range(4)] for b in range(4)]
    ys = []
    for p in range(count):
        r, c = divmod(p, row_len)
        neighbours = [
            (r, c - 1, c > 0),
            (r, c + 1, c < row_len - 1),
            (r - 1, c, r > 0),
            (r + 1, c, r < num_rows - 1),
        ]
        total = [0, 0, 0, 0]
        for nr, nc, inside in neighbours:
            q = nr * row_len + nc
            if inside and q < count and not unrecovered[q]:
                use = final[q]
            else:
                use = final[p]
                flags[p] |= pm.FLAG_SUBSTITUTED
            total = [total[b] + use[b] for b in range(4)]
        y = []
        for b in range(4):
            acc = sum(m[b][i] * final[p][i] for i in range(4)) - sum(kk[b][i] * total[i] for i in range(4))
            value = (acc + (1 << 20)) >> 21
            limited = min(max(value, -(1 << 23)), (1 << 23) - 1)
            if limited != value:
                flags[p] |= pm.FLAG_CLIPPED
            y.append(limited)
        ys.append(y)
    return np.array(ys, dtype=np.int64).reshape(-1, 4), np.array(flags, dtype=np.int64)


def bitwise_crc32(data: bytes) -> int:
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def random_tables(
    name: str, extremes: bool = True, bad_share: float = 0.1, table_id: int = 7, capacity: int = MAX_PIXELS
) -> pm.TableSet:
    rng = pcd_data.rng_for(name)
    base, step = pcd_data.random_curves(f"{name}/curves", extremes)
    m, k = pcd_data.random_matrices(f"{name}/matrices", extremes)
    dead = rng.integers(0, 4096, capacity)
    bad = (rng.random(capacity) < bad_share).astype(np.int64)
    return pm.make_tables(capacity, dead, bad, base, step, m, k, table_id=table_id)


def check_against_reference(counts, row_len, num_rows, rate_scale, tables) -> pm.PixelResult:
    result = pm.correct_view(counts, row_len, num_rows, rate_scale, tables)
    y, flags = reference_view(counts, row_len, num_rows, rate_scale, tables)
    assert np.array_equal(result.y, y), "y differs from the scalar reference"
    assert np.array_equal(result.flags, flags), "flags differ from the scalar reference"
    return result


# Identity and a worked pixel


def test_identity_gives_sixteen_c():
    counts = pcd_data.random_counts("identity", 16 * 16)
    result = check_against_reference(counts, 16, 16, 0xFFFF, None)
    assert np.array_equal(result.y, 16 * counts)
    assert np.all(result.flags & pm.FLAG_NO_CAL)
    invalid_set = pm.make_tables(MAX_PIXELS, 4095, 1, valid=False)
    again = pm.correct_view(counts, 16, 16, 0xFFFF, invalid_set)
    assert np.array_equal(again.y, result.y) and np.array_equal(again.flags, result.flags)
    log("identity: y = 16 C over 256 pixels, NO_CAL on every pixel")


def test_identity_repairs_saturated_and_order():
    counts = np.array([[100, 90, 80, 70], [65535, 5, 4, 3], [300, 200, 100, 0], [10, 20, 5, 1]])
    result = check_against_reference(counts, 4, 1, 0, None)
    assert result.y[1].tolist() == [16 * 200, 16 * 145, 16 * 90, 16 * 35]
    assert result.y[3].tolist() == [16 * 300, 16 * 200, 16 * 100, 0]
    assert result.flags[1] & pm.FLAG_SATURATED and result.flags[1] & pm.FLAG_INTERPOLATED
    assert result.flags[3] & pm.FLAG_ORDER and result.flags[3] & pm.FLAG_INTERPOLATED


def test_hand_worked_pixel():
    """Centre of a 3 x 3 view, every step worked out by hand.

    DEAD_TIME is 1000 everywhere and RATE_SCALE 0x8000. The centre has C = (3000, 2000, 1000,
    500), so u = 3000 x 1000 x 32768 / 2^24 = 5859.375, floored to 5859: segment 22,
    fraction 227. Segment 22 of threshold b has K = 65536 + 1024 b and D = 512 - 256 b, so
    k_b = 256 K + 227 D = 16,893,440, 17,097,472, 17,301,504 and 17,505,536, and
    C'_b = C_b k_b / 8192 rounded = 6,186,562.5 -> 6,186,563 (a tie rounds up),
    4,174,187.5 -> 4,174,188, 2,112,000 exactly, and 1,068,453.125 -> 1,068,453.
    The neighbours have C = (1000, 800, 600, 400) and u = 1953 (segment 7, where K = 65536
    and D = 0), so their C' is 2048 C and S = 4 x 2048 C = (8,192,000, ...).
    With M = I except M[0][1] = -0.5, K[0][0] = 1/16 and K[3][2] = -1/8:
    A_0 = 16384 x 6,186,563 - 8192 x 4,174,188 - 1024 x 8,192,000 = 58,777,092,096,
    / 2^21 = 28,027.10 -> 28,027. A_1 = 16384 x 4,174,188 -> 32,610.84 -> 32,611.
    A_2 = 16384 x 2,112,000 -> 16,500 exactly. A_3 = 16384 x 1,068,453 + 2048 x 4,915,200
    = 27,571,863,552 -> 13,147.29 -> 13,147.
    """
    row_len, num_rows = 3, 3
    counts = np.tile([1000, 800, 600, 400], (9, 1))
    counts[4] = [3000, 2000, 1000, 500]
    base = np.full((256, 4), 65536, dtype=np.int64)
    step = np.zeros((256, 4), dtype=np.int64)
    for b in range(4):
        base[22, b] = 65536 + 1024 * b
        step[22, b] = 512 - 256 * b
    m = np.eye(4, dtype=np.int64) * 16384
    m[0, 1] = -8192
    k = np.zeros((4, 4), dtype=np.int64)
    k[0, 0] = 1024
    k[3, 2] = -2048
    tables = pm.make_tables(MAX_PIXELS, 1000, 0, base, step, m, k)
    result = check_against_reference(counts, row_len, num_rows, 0x8000, tables)

    # Rate index, factors and C'
    assert int(result.rate[4]) == 5859 and int(result.segment[4]) == 22 and int(result.fraction[4]) == 227
    assert result.gain[4].tolist() == [16_893_440, 17_097_472, 17_301_504, 17_505_536]
    assert result.cp[4].tolist() == [6_186_563, 4_174_188, 2_112_000, 1_068_453]
    assert result.cp[0].tolist() == [2_048_000, 1_638_400, 1_228_800, 819_200]

    # Neighbour sum, matrix and rounding
    assert result.sum[4].tolist() == [8_192_000, 6_553_600, 4_915_200, 3_276_800]
    assert result.acc[4].tolist() == [58_777_092_096, 68_389_896_192, 34_603_008_000, 27_571_863_552]
    assert result.y[4].tolist() == [28_027, 32_611, 16_500, 13_147]
    assert result.flags[4] == 0
    log(f"worked pixel: y = {result.y[4].tolist()}")


# Repair and substitution


def simple_tables(bad_positions, capacity=MAX_PIXELS, m=None, k=None) -> pm.TableSet:
    bad = np.zeros(capacity, dtype=np.int64)
    bad[list(bad_positions)] = 1
    return pm.make_tables(capacity, 0, bad, m=m, k=k)


def test_repair_cases():
    row_len, num_rows = 4, 3
    counts = np.array([[100 * (p + 1), 50 * (p + 1), 20 * (p + 1), p + 1] for p in range(12)])
    # Row 0: bad at column 1 (mean), row 1: bad at both ends (one side each), row 2: all bad
    tables = simple_tables([1, 4, 7, 8, 9, 10, 11])
    result = check_against_reference(counts, row_len, num_rows, 0, tables)
    cp = result.cp // 2048
    assert cp[1].tolist() == [200, 100, 40, 2]  # mean of pixels 0 and 2: (100 + 300) / 2
    assert cp[4].tolist() == counts[5].tolist()
    assert cp[7].tolist() == counts[6].tolist()
    assert np.all(result.cp[8:] == 0)
    assert np.all(result.flags[8:] & pm.FLAG_UNRECOVERED)
    assert np.all(result.flags[[1, 4, 7]] & pm.FLAG_INTERPOLATED)

    # Rounding of the mean: C' of 2048 x 3 + 1 and 2048 x 4 via a factor just above one
    base = np.full((256, 4), 65537, dtype=np.int64)
    tables = pm.make_tables(MAX_PIXELS, 0, [0, 1, 0] + [0] * (MAX_PIXELS - 3), base=base)
    counts = np.array([[3, 3, 3, 3], [9, 9, 9, 9], [4, 4, 4, 4]])
    result = check_against_reference(counts, 3, 1, 0, tables)
    own = [(3 * (65537 * 256) + 4096) >> 13, (4 * (65537 * 256) + 4096) >> 13]
    assert result.cp[1, 0] == (own[0] + own[1] + 1) >> 1


def test_repair_pairs_and_short_view():
    counts = np.tile([400, 300, 200, 100], (7, 1))
    counts[0] = [800, 600, 400, 200]
    counts[3] = [40, 30, 20, 10]
    tables = simple_tables([1, 2, 6])
    # ROW_LEN 8, one row, seven pixels received: pixel 6 has no received right neighbour
    result = check_against_reference(counts, 8, 1, 0, tables)
    assert (result.cp[1] // 2048).tolist() == counts[0].tolist()
    assert (result.cp[2] // 2048).tolist() == counts[3].tolist()
    assert (result.cp[6] // 2048).tolist() == counts[5].tolist()


def test_substitution_at_each_edge():
    row_len, num_rows = 4, 3
    counts = np.array([[10 * (p + 1)] * 4 for p in range(12)])
    result = check_against_reference(counts, row_len, num_rows, 0, simple_tables([]))
    cp = result.cp[:, 0] // 2048
    sums = result.sum[:, 0] // 2048
    substituted = (result.flags & pm.FLAG_SUBSTITUTED) != 0
    for p in range(12):
        r, c = divmod(p, row_len)
        expected = 0
        missing = False
        for nr, nc in ((r, c - 1), (r, c + 1), (r - 1, c), (r + 1, c)):
            if 0 <= nr < num_rows and 0 <= nc < row_len:
                expected += cp[nr * row_len + nc]
            else:
                expected += cp[p]
                missing = True
        assert sums[p] == expected, f"pixel {p}"
        assert substituted[p] == missing
    assert not substituted[5] and not substituted[6]

    # A short view: the pixels above the missing ones lose their lower neighbour
    short = check_against_reference(counts[:6], row_len, num_rows, 0, simple_tables([]))
    assert short.sum[2, 0] // 2048 == cp[1] + cp[3] + cp[2] + cp[6 - 4]
    assert short.sum[1, 0] // 2048 == cp[0] + cp[2] + cp[1] + cp[5]
    assert short.sum[5, 0] // 2048 == cp[4] + cp[5] + cp[1] + cp[5]
    assert short.flags[2] & pm.FLAG_SUBSTITUTED and short.flags[5] & pm.FLAG_SUBSTITUTED

    # An unrecovered neighbour counts as missing
    tables = simple_tables([4, 5, 6, 7])
    lost = check_against_reference(counts, row_len, num_rows, 0, tables)
    assert lost.sum[1, 0] // 2048 == cp[0] + cp[2] + 2 * cp[1]
    assert lost.sum[9, 0] // 2048 == cp[8] + cp[10] + 2 * cp[9]


def test_single_row_and_two_columns():
    for row_len, num_rows in ((2, 1), (2, 2), (16, 1), (2, 8)):
        counts = pcd_data.random_counts(f"narrow/{row_len}/{num_rows}", row_len * num_rows)
        tables = random_tables(f"narrow/{row_len}", extremes=False, bad_share=0.3)
        for received in (row_len * num_rows, max(row_len * num_rows - 1, 1), 1):
            check_against_reference(counts[:received], row_len, num_rows, 3000, tables)


# Against the scalar reference over random data


@pytest.mark.parametrize("seed", range(6))
def test_random_views_match_reference(seed):
    rng = pcd_data.rng_for(f"random views {seed}")
    row_len = int(rng.choice([2, 3, 4, 8, 16]))
    num_rows = int(rng.integers(1, MAX_PIXELS // row_len + 1))
    num_rows = min(num_rows, 12)
    received = int(rng.integers(0, row_len * num_rows + 1))
    counts = pcd_data.random_counts(f"random views {seed}/counts", received)
    counts = pcd_data.inject(counts, "saturated", rng.integers(0, max(received, 1), received // 20))
    counts = pcd_data.inject(counts, "order", rng.integers(0, max(received, 1), received // 20))
    tables = random_tables(f"random views {seed}", extremes=seed % 2 == 0)
    rate_scale = int(rng.integers(0, 1 << 16))
    result = check_against_reference(counts, row_len, num_rows, rate_scale, tables)
    causes = {name: int(np.count_nonzero(result.flags & (1 << bit))) for bit, name in enumerate(pm.FLAG_NAMES)}
    log(f"random view {seed}: {row_len} x {num_rows}, {received} pixels, flags {causes}")


def test_clamps_and_clipping_reached():
    tables = random_tables("clamps", extremes=True, bad_share=0.0, capacity=4096)
    counts = pcd_data.random_counts("clamps/counts", 4096)
    counts = np.maximum(counts, 1)
    counts = np.sort(counts, axis=1)[:, ::-1]
    result = pm.correct_view(counts, 16, 256, 40000, tables)
    ok = ~result.invalid
    assert np.any(result.gain[ok] == 0), "k never clamped at 0"
    assert np.any(result.gain[ok] == pm.GAIN_MAX), "k never clamped at 2^26 - 1"
    assert np.any(result.flags & pm.FLAG_CLIPPED)
    assert np.any(result.y == pm.Y_MAX) and np.any(result.y == pm.Y_MIN)


# Accuracy against float64


@pytest.mark.parametrize("seed", range(8))
def test_accuracy_bound(seed):
    extremes = seed % 2 == 0
    rng = pcd_data.rng_for(f"accuracy {seed}")
    tables = random_tables(f"accuracy {seed}", extremes=extremes, bad_share=0.15, capacity=4096)
    m, k = pcd_data.random_matrices(f"accuracy {seed}/mk", extremes=True)
    if seed >= 4:
        # Coefficients of magnitude 2 only, the bound's own worst case
        m = np.where(rng.random((4, 4)) < 0.5, pcd_data.COEF_MIN, pcd_data.COEF_MAX)
        k = np.where(rng.random((4, 4)) < 0.5, pcd_data.COEF_MIN, pcd_data.COEF_MAX)
    tables = pm.make_tables(4096, tables.dead_time, tables.bad, tables.base, tables.step, m, k)
    counts = pcd_data.random_counts(f"accuracy {seed}/counts", 4096, high=2000 if seed % 3 == 0 else 65534)
    counts = pcd_data.inject(counts, "order", rng.integers(0, 4096, 40))
    rate_scale = int(rng.integers(0, 1 << 16))
    result = pm.correct_view(counts, 16, 256, rate_scale, tables)
    y_float = float_view(counts, 16, 256, rate_scale, tables)
    error = worst_error(result.y, y_float)
    log(f"accuracy {seed}: worst error {error:.4f} LSB over {counts.size} values, bound {ACCURACY_BOUND}")
    assert error <= ACCURACY_BOUND


def test_accuracy_flux_sweep():
    for model in ("paralyzable", "nonparalyzable"):
        base, step = pcd_data.model_curves(model)
        m, k = pcd_data.sharing_matrices()
        dead = pcd_data.dead_times(f"sweep/{model}", MAX_PIXELS * 16)
        tables = pm.make_tables(MAX_PIXELS * 16, dead, 0, base, step, m, k)
        counts = pcd_data.flux_counts(f"sweep/{model}", pcd_data.flux_sweep(4096), dead, 20000, model)
        rate_scale = pcd_data.rate_scale_for(dead.mean(), 20000)
        result = pm.correct_view(counts, 16, 256, rate_scale, tables)
        error = worst_error(result.y, float_view(counts, 16, 256, rate_scale, tables))
        out_of_range = int(np.count_nonzero(result.flags & pm.FLAG_RANGE))
        log(f"flux sweep {model}: worst error {error:.4f} LSB, {out_of_range} pixels out of range")
        assert out_of_range > 100 and out_of_range < 4000
        assert error <= ACCURACY_BOUND


# CRC and beats


def test_crc_known_bytes():
    assert zlib.crc32(b"123456789") == 0xCBF43926
    words = np.array([0x0807060504030201, 0x100F0E0D0C0B0A09], dtype=np.uint64)
    expected = zlib.crc32(bytes(range(1, 17)))
    assert pm.crc32_words(words) == expected == bitwise_crc32(bytes(range(1, 17)))
    header = pm.header_word(0x12345678, 0xCAFEF00D)
    pixels = pm.pixel_words([[1, 2, 3, 4], [0xFFFF, 0, 0x8000, 1]])
    data = header.to_bytes(8, "little") + b"".join(int(word).to_bytes(8, "little") for word in pixels)
    assert data[:4] == bytes([0x78, 0x56, 0x34, 0x12])
    assert data[8:10] == bytes([1, 0])
    trailer = pm.trailer_word(header, pixels, upper=0x55)
    assert trailer & 0xFFFFFFFF == bitwise_crc32(data) and trailer >> 32 == 0x55
    assert pm.trailer_word(header, pixels, corrupt=True) & 0xFFFFFFFF != bitwise_crc32(data)


def test_beat_packing_round_trip():
    result = pm.correct_view(pcd_data.random_counts("pack", 64), 8, 8, 0, None)
    result.y[:] = np.array([[-(1 << 23), (1 << 23) - 1, -1, 12345]])
    result.flags[:] = 0x1FF
    lo, hi = pm.pixel_beats(result)
    y, c0, flags = pm.split_pixel_beats(lo, hi)
    assert np.array_equal(y, result.y) and np.array_equal(c0, result.counts[:, 0]) and np.all(flags == 0x1FF)
    value = pm.beat_value(lo[0], hi[0])
    assert value & 0xFFFFFF == 0x800000 and (value >> 24) & 0xFFFFFF == 0x7FFFFF
    assert (value >> 48) & 0xFFFFFF == 0xFFFFFF and (value >> 72) & 0xFFFFFF == 12345
    assert (value >> 96) & 0xFFFF == result.counts[0, 0] and value >> 112 == 0x1FF


# Framing


def view_beats(view, counts, trailer="good", upper=0):
    header = pm.header_word(view, upper)
    words = pm.pixel_words(counts)
    data = [header] + [int(word) for word in words]
    user = [True] + [False] * len(words)
    last = [False] * (1 + len(words))
    if trailer is not None:
        data.append(pm.trailer_word(header, words, corrupt=trailer == "bad"))
        user.append(False)
        last.append(True)
    return np.array(data, dtype=np.uint64), np.array(user), np.array(last)


def stream_model(row_len=4, num_rows=2) -> pm.PcdModel:
    model = pm.PcdModel(MAX_ROW_LEN, MAX_PIXELS, count_w=8)
    assert not model.write(pm.REG_ROW_LEN, row_len).error
    assert not model.write(pm.REG_NUM_ROWS, num_rows).error
    assert not model.write(pm.REG_CTRL, 1).error
    return model


def push_view(model, *args, **kwargs):
    model.push(*view_beats(*args, **kwargs))


def trailer_fields(view: pm.ViewOut):
    lo, hi = int(view.lo[-1]), int(view.hi[-1])
    return lo & 0xFF, lo >> 32, hi & 0xFFFFFFFF, hi >> 32


def test_framing_statuses():
    model = stream_model()
    counts = pcd_data.random_counts("framing", 12)
    push_view(model, 10, counts[:8])
    push_view(model, 11, counts[:5])
    push_view(model, 13, counts[:12])
    push_view(model, 14, counts[:8], trailer="bad")
    push_view(model, 15, counts[:3], trailer=None)
    push_view(model, 15, counts[:8])
    model.push(np.array([1, 5], dtype=np.uint64), [False, False], [False, True])
    views = model.closed_views()
    statuses = [trailer_fields(view)[0] for view in views]
    assert statuses == [
        pm.STATUS_NO_CAL,
        pm.STATUS_SHORT | pm.STATUS_NO_CAL,
        pm.STATUS_GAP | pm.STATUS_LONG | pm.STATUS_NO_CAL,
        pm.STATUS_CRC_ERROR | pm.STATUS_NO_CAL,
        pm.STATUS_UNTERMINATED | pm.STATUS_SHORT | pm.STATUS_NO_CAL,
        pm.STATUS_GAP | pm.STATUS_NO_CAL,
    ], [pm.status_names(status) for status in statuses]
    assert trailer_fields(views[2])[1:] == (8, 4, 13)
    assert trailer_fields(views[1])[1:] == (5, 0, 11)
    assert [view.beat_count for view in views] == [10, 7, 10, 10, 5, 10]
    counts_now = model.counts()
    assert counts_now[pm.EV["ORPHAN"]] == 2
    assert counts_now[pm.EV["VIEW_IN"]] == 6 and counts_now[pm.EV["VIEW_OUT"]] == 6
    assert counts_now[pm.EV["GAP"]] == 2 and counts_now[pm.EV["SHORT"]] == 2
    assert counts_now[pm.EV["LONG"]] == 1 and counts_now[pm.EV["UNTERMINATED"]] == 1
    assert counts_now[pm.EV["PIXEL_IN"]] == min(8 + 5 + 8 + 8 + 3 + 8, 255)


def test_gap_rules():
    model = stream_model()
    counts = pcd_data.random_counts("gap", 8)
    push_view(model, 0xFFFFFFFF, counts, trailer="bad")
    push_view(model, 0xFFFFFFFF, counts)
    push_view(model, 0, counts)
    push_view(model, 7, counts, trailer=None)
    push_view(model, 1, counts)
    push_view(model, 3, counts, trailer="bad")
    push_view(model, 3, counts)
    statuses = [trailer_fields(view)[0] & 0x1F for view in model.views]
    assert statuses == [pm.STATUS_CRC_ERROR, 0, 0, pm.STATUS_UNTERMINATED, 0, pm.STATUS_CRC_ERROR, pm.STATUS_GAP]


def test_dropped_views_and_orphans():
    model = stream_model()
    counts = pcd_data.random_counts("dropped", 8)
    assert not model.write(pm.REG_CTRL, 0).error
    push_view(model, 1, counts)
    push_view(model, 2, counts, trailer=None)
    assert not model.write(pm.REG_CTRL, 1).error
    push_view(model, 3, counts)
    push_view(model, 5, counts)
    assert len(model.views) == 2
    assert trailer_fields(model.views[1])[0] & pm.STATUS_GAP
    counts_now = model.counts()
    assert counts_now[pm.EV["VIEW_DROPPED"]] == 2 and counts_now[pm.EV["UNTERMINATED"]] == 0
    assert counts_now[pm.EV["ORPHAN"]] == 0


# Registers and table sets


def upload(model: pm.PcdModel, tables: pm.TableSet) -> None:
    for table in (pm.TABLE_PIXEL, pm.TABLE_CURVE, pm.TABLE_COEF):
        assert not model.write(pm.REG_TABLE_SEL, table).error
        assert not model.write(pm.REG_TABLE_ADDR, 0).error
        for word in tables.port_words(table).tolist():
            assert not model.write(pm.REG_TABLE_DATA, word).error
    assert not model.write(pm.REG_TABLE_ID, tables.table_id).error
    assert not model.write(pm.REG_TABLE_VALID, 1).error


def test_table_port_and_swap():
    model = stream_model(16, 16)
    tables = random_tables("port", table_id=0xABCD)
    assert model.write(pm.REG_SWAP, 1).error  # the shadow is not valid
    upload(model, tables)
    shadow = model.sets[model.shadow]
    assert np.array_equal(shadow.pixel, tables.pixel) and np.array_equal(shadow.base, tables.base)
    assert np.array_equal(shadow.step, tables.step) and np.array_equal(shadow.coef, tables.coef)
    assert model.read(pm.REG_TABLE_VALID).data == 1

    # Read back through the port, with the address moving on
    model.write(pm.REG_TABLE_SEL, pm.TABLE_CURVE)
    model.write(pm.REG_TABLE_ADDR, 2040)
    words = [model.read(pm.REG_TABLE_DATA).data for _ in range(8)]
    assert words == tables.curve_words()[2040:].tolist()
    assert model.read(pm.REG_TABLE_DATA).error and model.read(pm.REG_TABLE_ADDR).data == 2048

    # A curve segment is stored only at its eighth word
    model.write(pm.REG_TABLE_ADDR, 8)
    for value in range(7):
        model.write(pm.REG_TABLE_DATA, 1000 + value)
    assert model.read(pm.REG_TABLE_VALID).data == 0
    assert model.sets[model.shadow].base[1].tolist() == tables.base[1].tolist()
    model.write(pm.REG_TABLE_DATA, 0x3FFFF | 0xFFFC0000)
    assert model.sets[model.shadow].base[1].tolist() == [1000, 1002, 1004, 1006]
    assert model.sets[model.shadow].step[1].tolist() == [1001, 1003, 1005, 0x3FFFF]
    model.write(pm.REG_TABLE_VALID, 1)

    # A view on set 0 before the swap, still in flight when the swap is taken
    counts = pcd_data.random_counts("swap", 256)
    model.push(*view_beats(1, counts), cycles=np.arange(50, 50 + 258))
    assert model.views[0].no_cal and model.views[0].set_index == 0

    # Swap pending until the next header, then the old set is busy
    assert not model.write(pm.REG_SWAP, 1, window=(400, 401)).error
    assert model.status().data & pm.STATUS_SWAP_PENDING
    assert model.write(pm.REG_TABLE_DATA, 0, window=(402, 403)).error
    assert model.write(pm.REG_TABLE_ID, 0, window=(404, 405)).error
    assert not model.write(pm.REG_SWAP, 1, window=(406, 407)).error
    model.push(*view_beats(2, counts), cycles=np.arange(500, 500 + 258))
    assert model.views[1].table_id == 0xABCD and model.views[1].set_index == 1
    assert not model.views[1].no_cal
    assert model.read(pm.REG_ACTIVE_TABLE_ID).data == 0xABCD
    assert model.write(pm.REG_TABLE_VALID, 1, window=(502, 503)).error
    assert model.write(pm.REG_TABLE_VALID, 1, window=(800, 801), dut_error=True).error is None
    assert model.write(pm.REG_SWAP, 1, window=(802, 803)).error is True  # set 0 is not valid
    model.view_left(0, 900)
    assert model.write(pm.REG_TABLE_VALID, 0, window=(900, 901), dut_error=False).error is None
    assert model.read(pm.REG_TABLE_VALID).data == 0
    assert model.write(pm.REG_TABLE_VALID, 0, window=(901, 902)).error is False
    assert model.counts()[pm.EV["SWAP"]] == 1
    assert model.counts()[pm.EV["REFUSED"]] == 7

    # With nothing in flight, a swap holds the old set for four cycles only
    model.write(pm.REG_TABLE_VALID, 1, window=(903, 904))
    model.view_left(1, 1000)
    assert not model.write(pm.REG_SWAP, 1, window=(1001, 1002)).error
    model.push(*view_beats(3, counts), cycles=np.arange(1100, 1100 + 258))
    model.view_left(2, 1400)
    assert model.write(pm.REG_TABLE_VALID, 1, window=(1101, 1104)).error
    assert model.write(pm.REG_TABLE_VALID, 1, window=(1104, 1105)).error is None
    assert model.write(pm.REG_TABLE_VALID, 1, window=(1105, 1106)).error is False


def test_register_checks():
    model = pm.PcdModel(MAX_ROW_LEN, MAX_PIXELS, count_w=8)
    assert model.read(pm.REG_ROW_LEN).data == 16 and model.read(pm.REG_NUM_ROWS).data == 16
    assert model.write(pm.REG_ROW_LEN, 1).error and model.write(pm.REG_ROW_LEN, 17).error
    assert model.write(pm.REG_ROW_LEN, 0x10008).error
    assert not model.write(pm.REG_ROW_LEN, 8).error
    assert model.write(pm.REG_NUM_ROWS, 33).error and not model.write(pm.REG_NUM_ROWS, 32).error
    assert model.write(pm.REG_ROW_LEN, 16).error
    assert model.write(pm.REG_TABLE_SEL, 3).error
    assert model.write(pm.REG_CTRL, 1, strb=0x7).error and model.read(pm.REG_CTRL).data == 0
    assert model.read(0x00C).error and model.write(0x248, 0).error
    assert not model.write(pm.REG_ID, 0).error and model.read(pm.REG_ID).data == pm.ID_VALUE
    assert model.read(pm.REG_RATE_SCALE).data == 0
    model.write(pm.REG_RATE_SCALE, 0x12345678)
    assert model.read(pm.REG_RATE_SCALE).data == 0x5678
    count = model.counts()[pm.EV["REFUSED"]]
    assert count == 9, count
    assert model.irq_status == 1 << pm.EV["REFUSED"] and not model.irq
    model.write(pm.REG_IRQ_ENABLE, 0xFFFFFFFF)
    assert model.irq and model.read(pm.REG_IRQ_ENABLE).data == pm.EVENT_MASK
    model.write(pm.REG_IRQ_STATUS, 1 << pm.EV["REFUSED"])
    assert not model.irq
    for _ in range(300):
        model.read(0x00C)
    assert model.read(pm.REG_COUNT_BASE + 4 * pm.EV["REFUSED"]).data == 255
    model.write(pm.REG_COUNT_BASE + 4 * pm.EV["REFUSED"], 0)
    assert model.read(pm.REG_COUNT_BASE + 4 * pm.EV["REFUSED"]).data == 0


def test_stream_uses_view_tables():
    model = stream_model(16, 16)
    tables = random_tables("stream tables", table_id=5)
    upload(model, tables)
    model.write(pm.REG_SWAP, 1)
    model.write(pm.REG_RATE_SCALE, 20000)
    counts = pcd_data.random_counts("stream tables/counts", 256)
    push_view(model, 1, counts)
    view = model.views[0]
    y, flags = reference_view(counts, 16, 16, 20000, tables)
    got_y, got_c0, got_flags = pm.split_pixel_beats(view.lo[1:-1], view.hi[1:-1])
    assert np.array_equal(got_y, y) and np.array_equal(got_flags, flags)
    assert np.array_equal(got_c0, counts[:, 0])
    header_hi = int(view.hi[0])
    assert header_hi == 16 | (16 << 16) | (5 << 32)


def test_full_size_speed():
    import time

    model = pm.PcdModel()
    model.write(pm.REG_CTRL, 1)
    counts = pcd_data.flux_counts("speed", pcd_data.flux_sweep(16384), np.full(16384, 2000), 20000)
    start = time.perf_counter()
    for view in range(4):
        push_view(model, view, counts)
    elapsed = time.perf_counter() - start
    log(f"four full-size views in {elapsed:.2f} s")
    assert elapsed < 10
