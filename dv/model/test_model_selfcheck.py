"""Model checks against hand-worked cases."""

import sys
import zlib
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import vhc_model as vm  # noqa: E402

NUM_CONV = 2
NUM_CHAN = 64 * NUM_CONV


def bitwise_crc32(data: bytes) -> int:
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def one_sample(x, offset, slice_offset, slice_gain, gain):
    """Correct one sample in channel 0 of view 0 with the given table entries."""
    model = vm.VhcModel(1, NUM_CONV)
    model.regs[vm.REG_CTRL] |= vm.CTRL_ENABLE
    model.regs[vm.REG_GAIN_MIN] = 0
    views = model.ingest(vm.view_beats(0, [x]))
    view = views[0]
    tables = vm.ViewTables(
        set=0,
        banks=(0, 0, 0),
        valid=(True, True, True),
        offset=np.array([offset]),
        gain=np.array([gain]),
        bad=np.array([False]),
        slice_offset=np.array([slice_offset & 0xFFFF] + [0] * 15),
        slice_gain=np.array([slice_gain] + [1 << 23] * 15),
    )
    result = model.correct(view, tables)
    return int(result.value[0]), int(result.words[0]), float(result.reference[0])


# CRC


def test_crc_check_value():
    print("crc: check value of '123456789'")
    assert zlib.crc32(b"123456789") == 0xCBF43926
    assert bitwise_crc32(b"123456789") == 0xCBF43926


def test_crc_of_beats_is_little_endian():
    print("crc: beats enter least significant byte first")
    assert vm.crc32_words([0x34333231, 0x38373635]) == zlib.crc32(b"12345678")
    rng = np.random.default_rng(7)
    words = rng.integers(0, 1 << 32, 50, dtype=np.uint64).astype(np.uint32)
    assert vm.crc32_words(words) == bitwise_crc32(words.astype("<u4").tobytes())


# Arithmetic


def test_identity_is_exact():
    value, word, reference = one_sample(1000, 0, 0, 1 << 23, 1 << 22)
    assert value == 1000 and reference == 1000.0
    assert word == 1000


def test_half_lsb_rounds_up():
    # 0 - 0.5 rounds up to 0; 0 - 1.5 rounds up to -1; 0 - 1 is -1 exactly
    assert one_sample(0, 8, 0, 1 << 23, 1 << 22)[0] == 0
    assert one_sample(0, 24, 0, 1 << 23, 1 << 22)[0] == -1
    value, word, _ = one_sample(0, 16, 0, 1 << 23, 1 << 22)
    assert value == -1 and word & vm.SMP_VALUE_MASK == 0xFFFFFF


def test_mixed_case_by_hand():
    # (5000 - 100.5 + 1.5) * 1.5 * 0.5 = 3675.75, which rounds to 3676
    value, _, reference = one_sample(5000, 16 * 100 + 8, -24, 3 << 22, 1 << 21)
    assert reference == 3675.75
    assert value == 3676


def test_largest_gains_without_slice_offset_do_not_saturate():
    # (2^20 - 1) * 2 * (1 - 2^-24) * 4 * (1 - 2^-24) = 8388599.000001, below 2^23 - 1
    value, word, reference = one_sample((1 << 20) - 1, 0, 0, (1 << 24) - 1, (1 << 24) - 1)
    assert 8388599 < reference < 8388599.001
    assert value == 8388599
    assert not word & vm.SMP_SAT_OUT


def test_saturation_both_ways():
    value, word, _ = one_sample((1 << 20) - 1, 0, -32768, (1 << 24) - 1, (1 << 24) - 1)
    assert value == (1 << 23) - 1 and word & vm.SMP_SAT_OUT
    assert word & vm.SMP_VALUE_MASK == 0x7FFFFF
    value, word, _ = one_sample(0, (1 << 24) - 1, 32767, (1 << 24) - 1, (1 << 24) - 1)
    assert value == -(1 << 23) and word & vm.SMP_SAT_OUT
    assert word & vm.SMP_VALUE_MASK == 0x800000


def test_zero_gains_give_zero():
    assert one_sample(777, 5, 3, 0, 1 << 22)[0] == 0
    assert one_sample(777, 5, 3, 1 << 23, 0)[0] == 0


def test_random_within_one_lsb_of_float():
    print("arithmetic: 196,608 random samples against float64")
    rng = np.random.default_rng(11)
    count = 32768
    model = vm.VhcModel(1, 512)
    stats = vm.FloatStats()
    for view_number in range(6):
        code = rng.integers(0, 1 << 20, count)
        view = vm.InputView(
            index=0, header=view_number, view=view_number, kv=0, set=0, dropped=False,
            words=code.astype(np.uint32), tag_err=np.zeros(count, bool),
            sat_in=np.zeros(count, bool), stuck=np.zeros(count, bool), gain_min=0, gain_max=(1 << 24) - 1,
        )
        tables = vm.ViewTables(
            set=0, banks=(0, 0, 0), valid=(True, True, True),
            offset=rng.integers(0, 1 << 24, count), gain=rng.integers(0, 1 << 24, count),
            bad=np.zeros(count, bool),
            slice_offset=rng.integers(0, 1 << 16, 4096), slice_gain=rng.integers(0, 1 << 24, 4096),
        )
        result = model.correct(view, tables)
        stats.add(result.value, result.reference, (result.words & vm.SMP_SAT_OUT) != 0)
    print(f"arithmetic: worst {stats.worst:.4f} LSB, {stats.off_by_one} samples off the rounded value by 1")
    assert stats.beyond == 0
    assert stats.worst <= 1.0


# Framing and checks


def make_model(num_sets=1, enable=True):
    model = vm.VhcModel(num_sets, NUM_CONV)
    if enable:
        model.apb_write(vm.REG_CTRL, 0x5)
    return model


def codes(seed=1, count=NUM_CHAN):
    return np.random.default_rng(seed).integers(0, 1 << 20, count)


def test_corrupted_header_is_one_crc_failure_and_no_gap():
    print("gap: a corrupted header gives a CRC failure and no gap")
    model = make_model()
    good = vm.view_beats(11, codes(2))
    corrupted = good.data.copy()
    corrupted[0] = vm.header_word(0x1234)
    stream = vm.Beats.concat(
        [vm.view_beats(10, codes(1)), vm.Beats(corrupted, good.user, good.last), vm.view_beats(12, codes(3))]
    )
    views = model.ingest(stream)
    assert [view.status & 0x3F for view in views] == [0, vm.TRL_CRC_ERR, 0]
    assert model.counts[vm.EV["CRC_ERR"]] == 1
    assert model.counts[vm.EV["GAP"]] == 0 and model.counts[vm.EV["MISSING"]] == 0


def test_gap_counts_missing_views_and_wraps():
    model = make_model()
    views = model.ingest(
        vm.Beats.concat(
            [vm.view_beats(v, codes(v)) for v in (500, 501, 504, 65535, 0, 3)]
        )
    )
    assert [bool(view.status & vm.TRL_GAP) for view in views] == [False, False, True, True, False, True]
    assert model.counts[vm.EV["GAP"]] == 3
    # 504 misses 2, 65535 misses 65030, 3 misses 2
    assert model.counts[vm.EV["MISSING"]] == 2 + (65535 - 505) + 2


def test_expected_number_advances_after_missing_trailer():
    model = make_model()
    stream = vm.Beats.concat(
        [vm.view_beats(7, codes(1)), vm.view_beats(8, codes(2), trailer=False), vm.view_beats(9, codes(3))]
    )
    views = model.ingest(stream)
    assert views[1].status & 0x3F == vm.TRL_NO_TRAILER
    assert views[2].status & 0x3F == 0
    assert model.counts[vm.EV["NO_TRAILER"]] == 1


def test_no_expected_number_before_a_good_crc():
    model = make_model()
    first = vm.view_beats(40, codes(1), crc=0)
    views = model.ingest(vm.Beats.concat([first, vm.view_beats(90, codes(2))]))
    assert views[0].status & 0x3F == vm.TRL_CRC_ERR
    assert views[1].status & 0x3F == 0


def test_short_long_and_orphans():
    model = make_model()
    long_codes = codes(4, NUM_CHAN + 3)
    stream = vm.Beats.concat(
        [
            vm.loose_beats([1, 2]),
            vm.view_beats(1, codes(1, NUM_CHAN - 5)),
            vm.loose_beats([0x77], last=True),
            vm.view_beats(2, long_codes),
            vm.view_beats(3, codes(3, 10), trailer=False),
            vm.view_beats(4, codes(5, NUM_CHAN + 1), trailer=False),
            vm.view_beats(5, codes(6)),
        ]
    )
    views = model.ingest(stream)
    status = [view.status & 0x3F for view in views]
    assert status == [
        vm.TRL_SHORT,
        vm.TRL_LONG,
        vm.TRL_SHORT | vm.TRL_NO_TRAILER,
        vm.TRL_LONG | vm.TRL_NO_TRAILER,
        0,
    ]
    assert [view.samples for view in views] == [NUM_CHAN - 5, NUM_CHAN, 10, NUM_CHAN, NUM_CHAN]
    assert model.counts[vm.EV["ORPHAN"]] == 3
    assert model.counts[vm.EV["VIEW_IN"]] == 5


def test_long_view_crc_covers_dropped_samples():
    model = make_model()
    views = model.ingest(vm.view_beats(9, codes(1, NUM_CHAN + 2)))
    assert views[0].status & vm.TRL_CRC_ERR == 0


def test_tag_and_saturation_flags():
    model = make_model()
    model.apb_write(vm.REG_SAT_LEVEL, 0x80000)
    values = np.full(NUM_CHAN, 0x7FFFF)
    values[5] = 0x80000
    tags = vm.slice_of(np.arange(NUM_CHAN), 3)
    tags[9] = (tags[9] + 1) % 8
    view = model.ingest(vm.view_beats(3, values, tags=tags))[0]
    assert list(np.flatnonzero(view.sat_in)) == [5]
    assert list(np.flatnonzero(view.tag_err)) == [9]


def test_stuck_needs_run_of_stuck_views():
    print("stuck: STUCK_VIEWS = 3 flags a constant channel from the fourth view")
    model = make_model()
    model.apb_write(vm.REG_STUCK_VIEWS, 3)
    rng = np.random.default_rng(5)
    flagged = []
    for view_number in range(6):
        values = rng.integers(0, 1 << 20, NUM_CHAN)
        values[17] = 0x12345
        values[18] = 0x55000 + view_number * 0x800  # differs only above bit 10
        view = model.ingest(vm.view_beats(view_number, values))[0]
        flagged.append(list(np.flatnonzero(view.stuck)))
    assert flagged == [[], [], [], [17, 18], [17, 18], [17, 18]]


def test_stuck_priming_skips_unfilled_bank():
    model = make_model()
    model.apb_write(vm.REG_STUCK_VIEWS, 1)
    values = np.full(NUM_CHAN, 42)
    views = model.ingest(
        vm.Beats.concat(
            [
                vm.view_beats(0, values[:10]),
                vm.view_beats(1, values),
                vm.view_beats(2, values),
                vm.view_beats(3, values),
            ]
        )
    )
    # View 1 reads bank 0, which the short view 0 did not prime
    assert not views[1].stuck.any()
    assert views[2].stuck.all()
    assert views[3].stuck.all()


def test_stuck_off_with_zero():
    model = make_model()
    model.apb_write(vm.REG_STUCK_VIEWS, 0)
    values = np.full(NUM_CHAN, 42)
    views = model.ingest(vm.Beats.concat([vm.view_beats(v, values) for v in range(40)]))
    assert not any(view.stuck.any() for view in views)


def test_kv_sequence_in_de_only():
    de = make_model(num_sets=2)
    views = de.ingest(
        vm.Beats.concat([vm.view_beats(v, codes(v), kv=kv) for v, kv in enumerate((0, 1, 1, 0, 0))])
    )
    assert [bool(view.status & vm.TRL_KV_SEQ) for view in views] == [False, False, True, False, True]
    assert [view.set for view in views] == [0, 1, 1, 0, 0]
    se = make_model()
    views = se.ingest(vm.Beats.concat([vm.view_beats(v, codes(v), kv=1) for v in range(3)]))
    assert not any(view.status & vm.TRL_KV_SEQ for view in views)
    assert all(view.set == 0 for view in views)


def test_disabled_views_are_dropped_and_checked():
    model = make_model(enable=False)
    views = model.ingest(vm.Beats.concat([vm.view_beats(0, codes(1)), vm.view_beats(5, codes(2))]))
    assert all(view.dropped for view in views)
    assert model.counts[vm.EV["VIEW_DROPPED"]] == 2
    assert model.counts[vm.EV["GAP"]] == 1


# Registers


def test_register_reset_values_and_fields():
    model = vm.VhcModel(2, 8)
    assert model.apb_read(vm.REG_ID) == (0x56484301, False)
    assert model.apb_read(vm.REG_BUILD) == (2 | (8 << 16), False)
    assert model.apb_read(vm.REG_CTRL) == (0x4, False)
    assert model.apb_read(vm.REG_TRK_CFG) == (0x0102, False)
    assert model.apb_write(vm.REG_TRK_CFG, 0xFFFF_4A13) is False
    assert model.apb_read(vm.REG_TRK_CFG) == (0x4B03, False)
    model.apb_write(vm.REG_TRK_CFG, 0)
    assert model.apb_read(vm.REG_TRK_CFG) == (0x0100, False)
    assert model.apb_write(vm.REG_CTRL, 0x3, strb=0x7) is True
    assert model.apb_read(vm.REG_CTRL) == (0x4, False)
    assert model.apb_read(0x0A8) == (0, True)
    assert model.apb_write(0x280, 1) is True


def test_counters_and_irq():
    model = make_model()
    model.apb_write(vm.REG_IRQ_ENABLE, 1 << vm.EV["ORPHAN"])
    model.ingest(vm.loose_beats([1, 2, 3]))
    assert model.apb_read(vm.REG_COUNT_BASE + 4 * vm.EV["ORPHAN"]) == (3, False)
    assert model.irq
    model.apb_write(vm.REG_COUNT_BASE + 4 * vm.EV["ORPHAN"], 0x1234)
    assert model.apb_read(vm.REG_COUNT_BASE + 4 * vm.EV["ORPHAN"]) == (0, False)
    assert model.irq
    model.apb_write(vm.REG_IRQ_STATUS, 1 << vm.EV["ORPHAN"])
    assert not model.irq


# Table port


def test_decode_rules():
    model = vm.VhcModel(1, 66)
    assert model.decode(vm.table_address(0, 0, 1, 64 * 66 - 1)) == (0, 0, 1, 64 * 66 - 1)
    assert model.decode(vm.table_address(0, 0, 1, 64 * 66)) is None
    assert model.decode(vm.table_address(1, 1, 0, 0)) is None
    assert model.decode(vm.table_address(2, 0, 0, 8 * 66 - 1)) is not None
    assert model.decode(vm.table_address(2, 0, 0, 8 * 66)) is None
    assert model.decode(vm.table_address(3, 0, 0, 1)) is not None
    assert model.decode(vm.table_address(3, 0, 0, 2)) is None
    assert model.decode(vm.table_address(3, 0, 1, 0)) is None
    assert model.decode(vm.table_address(4, 0, 0, 0)) is None
    assert model.decode(4) is None
    assert model.decode(1 << 23) is None


def test_axi_write_rules():
    model = make_model()
    shadow = vm.table_address(vm.REGION_DARK, 0, 1, 0)
    active = vm.table_address(vm.REGION_DARK, 0, 0, 0)
    assert model.axi_write(shadow, [0x123456789]) == vm.RESP_OKAY
    assert model.axi_read(shadow, 1)[0] == (0x456789, vm.RESP_OKAY)
    assert model.axi_write(active, [1]) == vm.RESP_SLVERR
    assert model.axi_write(shadow, [1], strb=0x0F) == vm.RESP_SLVERR
    assert model.axi_write(shadow, [1], burst=0) == vm.RESP_SLVERR
    assert model.axi_write(shadow - 8 + (1 << 20) * 4, [1]) == vm.RESP_DECERR
    assert model.counts[vm.EV["AXI_ERROR"]] == 4
    # A burst gets the worst response of its beats
    last_dark = vm.table_address(vm.REGION_DARK, 0, 1, NUM_CHAN - 1)
    assert model.axi_write(last_dark, [5, 6]) == vm.RESP_DECERR
    assert model.axi_read(last_dark, 2) == [(5, vm.RESP_OKAY), (0, vm.RESP_DECERR)]


def test_gain_clamp_on_upload_and_complete_bits():
    model = make_model()
    flat = vm.table_address(vm.REGION_FLAT, 0, 1, 0)
    assert model.axi_write(flat, [0x10, 1 << 22]) == vm.RESP_OKAY
    assert model.axi_read(flat, 2) == [(0x10 | 1 << 31, vm.RESP_OKAY), (1 << 22, vm.RESP_OKAY)]
    assert model.counts[vm.EV["AXI_GAIN_BAD"]] == 1
    model.apb_write(vm.REG_COMPLETE, 1 << vm.TBL_FLAT0)
    assert model.apb_read(vm.REG_COMPLETE) == (1 << vm.TBL_FLAT0, False)
    model.axi_write(flat, [1 << 22])
    assert model.apb_read(vm.REG_COMPLETE) == (0, False)


def test_swap_and_pending_write():
    model = make_model()
    model.apb_write(vm.REG_COMPLETE, 1 << vm.TBL_DARK0)
    model.apb_write(vm.REG_SWAP, 1 << vm.TBL_DARK0)
    assert model.apb_read(vm.REG_SWAP) == (1, False)
    assert model.axi_write(vm.table_address(0, 0, 0, 0), [1]) == vm.RESP_SLVERR
    model.settle()
    assert model.apb_read(vm.REG_TABLE_ACTIVE) == (1, False)
    assert model.apb_read(vm.REG_TABLE_VALID) == (1, False)
    assert model.axi_write(vm.table_address(0, 0, 0, 0), [1]) == vm.RESP_OKAY


def test_tracker_owns_slice_shadow():
    model = make_model()
    model.apb_write(vm.REG_CTRL, 0x3)
    assert model.apb_read(vm.REG_TABLE_OWNER) == (1 << vm.TBL_SLICE, False)
    assert model.axi_write(vm.table_address(2, 0, 1, 0), [0]) == vm.RESP_SLVERR
    model.apb_write(vm.REG_SWAP, 1 << vm.TBL_SLICE)
    assert model.counts[vm.EV["CMD_REFUSED"]] == 1
    assert model.apb_read(vm.REG_SWAP) == (0, False)


def test_arm_refusals():
    model = vm.VhcModel(1, NUM_CONV)
    model.apb_write(vm.REG_CAP_CFG, 0)
    model.apb_write(vm.REG_CAP_CMD, 1)
    assert model.apb_read(vm.REG_CAP_STATUS)[0] == vm.RESULT_NO_PRIOR << 4
    model.apb_write(vm.REG_CAP_CFG, 0x10)
    model.apb_write(vm.REG_CAP_CMD, 1)
    assert model.apb_read(vm.REG_CAP_STATUS)[0] == vm.RESULT_BAD_CONFIG << 4
    model.apb_write(vm.REG_CAP_CFG, 1)
    model.apb_write(vm.REG_CAP_CMD, 1)
    assert model.apb_read(vm.REG_CAP_STATUS)[0] == vm.CAP_ARMED
    assert model.apb_read(vm.REG_TABLE_OWNER)[0] == 1 | 1 << 8
    assert model.counts[vm.EV["ARM_REFUSED"]] == 2


# Swap windows along the view sequence


def test_swap_window_accepts_old_or_new_then_forces_new():
    print("swap: banks accepted inside the window and forced after it")
    model = make_model()
    model.axi_write(vm.table_address(0, 0, 1, 0), list(range(NUM_CHAN)))
    model.apb_write(vm.REG_COMPLETE, 1)
    views = model.ingest(vm.Beats.concat([vm.view_beats(v, codes(v)) for v in range(4)]))
    model.first_unfinished_view = 1
    model.apb_write(vm.REG_SWAP, 1)
    model.take_swaps(1, must_from=3)

    old = 0 << 6
    new = 1 << 6 | 1 << 10
    with pytest.raises(vm.ModelError):
        model.resolve_tables(views[0], new)
    model.resolve_tables(views[0], old)
    model.resolve_tables(views[1], old)
    tables = model.resolve_tables(views[2], new)
    assert tables.offset[5] == 5
    with pytest.raises(vm.ModelError):
        model.resolve_tables(views[3], old)


def test_swap_window_forces_new_at_bound():
    model = make_model()
    model.axi_write(vm.table_address(0, 0, 1, 0), list(range(NUM_CHAN)))
    model.apb_write(vm.REG_COMPLETE, 1)
    views = model.ingest(vm.Beats.concat([vm.view_beats(v, codes(v)) for v in range(3)]))
    model.apb_write(vm.REG_SWAP, 1)
    model.take_swaps(1, must_from=1)
    model.resolve_tables(views[0], 0)
    with pytest.raises(vm.ModelError):
        model.resolve_tables(views[1], 0)


def test_interpolation_rule():
    value = np.arange(10, 10 + 2 * vm.ROW_LEN, dtype=np.int64) * 3
    needs = np.zeros(value.size, bool)
    needs[[0, 5, 6, 127, 128]] = True
    needs[130:256] = True
    out, replaced, failed = vm.interpolate_rows(value, needs)
    assert out[0] == value[1]
    assert out[5] == out[6] == (value[4] + value[7] + 1) // 2
    assert out[127] == value[126]
    assert out[128] == value[129]
    assert out[200] == value[129]
    assert not failed.any()
    needs[:] = False
    needs[128:256] = True
    out, replaced, failed = vm.interpolate_rows(value, needs)
    assert failed[128:].all() and (out[128:] == value[128:]).all()


def test_slice_halves_are_valid_per_set():
    print("slice: a half never written stays identity after the other half is swapped in")
    model = make_model(num_sets=2)
    entries = 8 * NUM_CONV
    words = vm.slice_words(np.arange(entries) - 8, np.full(entries, 3 << 21))
    assert model.axi_write(vm.table_address(vm.REGION_SLICE, 0, 1, 0), words.tolist()) == vm.RESP_OKAY
    model.apb_write(vm.REG_COMPLETE, 1 << vm.TBL_SLICE)
    assert model.apb_read(vm.REG_COMPLETE) == (0, False)
    model.apb_write(vm.REG_SWAP, 1 << vm.TBL_SLICE)
    model.settle()
    assert model.apb_read(vm.REG_TABLE_VALID) == (1 << 4, False)
    views = model.ingest(vm.Beats.concat([vm.view_beats(v, codes(v), kv=v % 2) for v in range(2)]))
    set0 = model.resolve_tables(views[0], 1 << 8 | 1 << 12)
    assert set0.slice_offset is not None and to_list(set0.slice_offset[:3]) == [0xFFF8, 0xFFF9, 0xFFFA]
    set1 = model.resolve_tables(views[1], 1 << 9 | 1 << 8)
    assert set1.slice_offset is None
    with pytest.raises(vm.ModelError):
        model.resolve_tables(views[1], 1 << 9 | 1 << 8 | 1 << 12)


def test_slice_write_clears_only_its_half():
    model = make_model(num_sets=2)
    entries = 8 * NUM_CONV
    words = vm.slice_words(np.zeros(entries), np.full(entries, 1 << 23)).tolist()
    for set_index in range(2):
        model.axi_write(vm.table_address(vm.REGION_SLICE, set_index, 1, 0), words)
    model.apb_write(vm.REG_COMPLETE, 1 << vm.TBL_SLICE)
    assert model.apb_read(vm.REG_COMPLETE) == (1 << vm.TBL_SLICE, False)
    model.axi_write(vm.table_address(vm.REGION_SLICE, 1, 1, 5), [0])
    assert model.apb_read(vm.REG_COMPLETE) == (0, False)
    model.apb_write(vm.REG_SWAP, 1 << vm.TBL_SLICE)
    model.settle()
    assert model.apb_read(vm.REG_TABLE_VALID) == (1 << 4, False)


def to_list(values):
    return [int(value) for value in values]


def test_flat_sum_saturates_and_marks_the_top_sticky():
    print("capture: flat sums of extreme frames saturate; a sum at 2^31 - 1 is bad, one at -2^31 is low")
    from model.vhc_capture_model import SUM_MAX, SUM_MIN, CaptureModel

    model = make_model()
    model.apb_write(vm.REG_STUCK_VIEWS, 0)
    capture = CaptureModel(1, NUM_CONV)
    regs = dict(model.regs)
    regs[vm.REG_CAP_CFG] = vm.CAP_MODE_FLAT
    regs[vm.REG_CAP_FRAMES] = 1024
    regs[vm.REG_GAIN_MIN] = 0
    assert capture.arm(regs, [True], [False] * vm.NUM_TABLES, 0, 1) == vm.RESULT_NONE

    # Channel 0 at the largest p, channel 64 at the smallest, the rest of converter 0 at an ordinary level
    offset = np.full(NUM_CHAN, 16 * 1000, np.int64)
    offset[0] = 0
    offset[64:] = (1 << 24) - 1
    entries = vm.NUM_SLICES * NUM_CONV
    slice_offset = np.where(np.arange(entries) < 8, -(1 << 15), (1 << 15) - 1)
    slice_gain = np.full(entries, (1 << 24) - 1, np.int64)
    values = np.full(NUM_CHAN, 301_000, np.int64)
    values[0] = (1 << 20) - 2
    values[64:] = 0
    tables = vm.ViewTables(set=0, banks=(0, 0, 0), valid=(True, False, True), offset=offset,
                           slice_offset=slice_offset & 0xFFFF, slice_gain=slice_gain)
    for number in range(1024):
        view, = model.ingest(vm.view_beats(number, values))
        capture.observe(view, tables)
    assert capture.state == vm.CAP_PASS
    assert capture.total[0] == SUM_MAX and (capture.total[64:] == SUM_MIN).all()
    assert (capture.total[1:64] < SUM_MAX).all()
    result = capture.result_table
    assert result.sticky[0] and not result.low[0]
    assert result.low[64:].all()
    assert not result.sticky[1:64].any() and not result.low[1:64].any()
