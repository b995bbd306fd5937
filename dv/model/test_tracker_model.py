"""Tracker model checks against hand-worked cases."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import vhc_model as vm  # noqa: E402
from model import vhc_tracker_model as tm  # noqa: E402
from tb.converters import Converters  # noqa: E402

NUM_CONV = 2
NUM_CHAN = 64 * NUM_CONV
IDENTITY = vm.IDENTITY_SLICE_GAIN
DRIFT_TARGET = 1e-4


def tracking_model(num_sets: int = 1, num_conv: int = NUM_CONV) -> vm.VhcModel:
    model = vm.VhcModel(num_sets, num_conv, tracker_built=True)
    model.apb_write(vm.REG_CTRL, vm.CTRL_ENABLE | vm.CTRL_TRACK_ENABLE)
    return model


def reported_trailer(model: vm.VhcModel, view: vm.InputView, early: bool) -> int:
    """Trailer the block would send: forced swaps always, allowed ones too when early."""
    banks, valid = [], []
    for table in (vm.dark_table(view.set), vm.flat_table(view.set), vm.TBL_SLICE):
        bank, table_valid = model.view_bank[table], model.view_valid[table]
        for record in model.swap_records[table]:
            forced = record.must_from is not None and record.must_from <= view.index
            if forced or (early and record.may_from <= view.index):
                bank, table_valid = record.bank, record.valid
            else:
                break
        if table == vm.TBL_SLICE:
            table_valid = table_valid[view.set]
        banks.append(bank)
        valid.append(bool(table_valid))
    word = view.status & 0x3F | banks[0] << 6 | banks[1] << 7 | banks[2] << 8 | view.set << 9
    word |= int(valid[0]) << 10 | int(valid[1]) << 11 | int(valid[2]) << 12
    return word | view.samples << 16


def run(model: vm.VhcModel, beats: vm.Beats, early: bool = False) -> list:
    """Pass beats through the model as the scoreboard does; returns (view, tables, decision)."""
    out = []
    for view in model.ingest(beats):
        tables = model.resolve_tables(view, reported_trailer(model, view, early))
        result = model.correct(view, tables)
        model.account_output(result)
        out.append((view, tables, model.track(view, tables, result)))
    return out


def quiet_codes(value: int = 1000) -> np.ndarray:
    """Codes that give no update: zero error everywhere once the offsets are zero."""
    codes = np.full(NUM_CHAN, value, np.int64)
    codes[0::64] = 0
    codes[1::64] = 0
    codes[63::64] = 0x40000
    return codes


def entry(conv: int, slice_index: int) -> int:
    return vm.NUM_SLICES * conv + slice_index


# Walk arithmetic


def test_walk_hand_case():
    print("tracker: view 5 with identity tables, worked by hand")
    model = tracking_model()
    codes = quiet_codes()
    codes[[0, 1, 63]] = (100, 90, 0x40000 - 1000)
    codes[[64, 65, 127]] = (3, 1, 0x40000 + 3)
    (view, tables, decision), = run(model, vm.view_beats(5, codes))
    assert decision == tm.USED
    assert tables.slice_offset is None

    # View 5: s_A = 5, s_B = 6, s_Q = 4
    walk = model.tracker.walks[0]
    assert walk.bank == 1 and not walk.skipped.any()
    assert list(walk.e_a) == [1600, 48] and list(walk.e_b) == [1440, 16] and list(walk.d) == [1000, -3]
    offset, gain = walk.offset_after[0], walk.gain_after[0]
    assert offset[entry(0, 5)] == 16 and offset[entry(0, 6)] == 16
    assert offset[entry(1, 5)] == 12 and offset[entry(1, 6)] == 4
    assert gain[entry(0, 4)] == IDENTITY + 8000 and gain[entry(1, 4)] == IDENTITY - 24
    untouched = np.ones(vm.NUM_SLICES * NUM_CONV, bool)
    untouched[[entry(c, s) for c in range(2) for s in (4, 5, 6)]] = False
    assert (offset[untouched] == 0).all() and (gain[untouched] == IDENTITY).all()

    # Stored words, complete shadow and one swap request
    assert model.stored_entry(vm.REGION_SLICE, 0, 1, entry(1, 4)) == (IDENTITY - 24) << 32
    assert model.stored_entry(vm.REGION_SLICE, 0, 1, entry(0, 5)) == 16 | IDENTITY << 32
    assert model.slice_complete[0][1] and model.pending[vm.TBL_SLICE]
    assert model.counts[vm.EV["TRK_SWAP"]] == 1 and model.counts[vm.EV["TRK_SKIP_CONV"]] == 0


def test_floor_shift_and_clamps():
    print("tracker: arithmetic shift floors, step clamps, gain clamp with MIN above MAX")
    model = tracking_model()
    offsets = np.zeros(NUM_CHAN, np.int64)
    offsets[0] = 16 * 100 + 5
    model.axi_write(vm.table_address(vm.REGION_DARK, 0, 1, 0), offsets.tolist())
    model.apb_write(vm.REG_COMPLETE, 1 << vm.TBL_DARK0)
    model.apb_write(vm.REG_SWAP, 1 << vm.TBL_DARK0)
    model.settle()
    model.apb_write(vm.REG_TRK_GAIN_MIN, IDENTITY + 100)
    model.apb_write(vm.REG_TRK_GAIN_MAX, IDENTITY + 50)
    model.apb_write(vm.REG_TRK_OFS_STEP, 1000)
    codes = quiet_codes()
    codes[0] = 100
    codes[1] = 20
    codes[63] = 0x40000 - 5000
    codes[127] = 0x40000 + 1
    model.apb_write(vm.REG_TRK_INJ_LIMIT, 0xFFFFF)
    run(model, vm.view_beats(0, codes))
    walk = model.tracker.walks[0]
    assert walk.e_a[0] == -5 and walk.offset_after[0, entry(0, 0)] == -2
    assert walk.offset_after[0, entry(0, 1)] == 80
    assert walk.d[0] == 5000
    assert walk.gain_after[0, entry(0, 7)] == IDENTITY + 50
    assert walk.gain_after[0, entry(1, 7)] == IDENTITY + 50
    assert model.stored_entry(vm.REGION_SLICE, 0, 1, entry(0, 0)) == 0xFFFE | IDENTITY << 32
    assert model.stored_entry(vm.REGION_SLICE, 0, 1, entry(0, 7)) == (IDENTITY + 50) << 32


def test_skips_counted_and_written_back():
    print("tracker: flagged, out-of-limit and masked converters are skipped and counted")
    model = tracking_model(num_conv=4)
    model.apb_write(vm.REG_SAT_LEVEL, 0x40010)
    model.axi_write(vm.table_address(vm.REGION_MASK, 0, 0, 0), [0b0111])
    codes = np.concatenate([quiet_codes(), quiet_codes()])
    codes[0] = 2
    codes[64 + 63] = 0x40010
    codes[128 + 1] = 300
    run(model, vm.view_beats(0, codes))
    walk = model.tracker.walks[0]
    assert list(walk.skipped) == [False, True, True, True]
    assert walk.d[1] == -16 and walk.e_b[2] == 4800
    assert model.counts[vm.EV["TRK_SKIP_CONV"]] == 3
    assert walk.offset_after[0, entry(0, 0)] == 8
    skipped = [entry(c, s) for c in (1, 2, 3) for s in range(8)]
    assert (walk.offset_after[0, skipped] == 0).all() and (walk.gain_after[0, skipped] == IDENTITY).all()


def test_de_sets():
    print("tracker: DE offsets to the view's set, gain to both sets, the other half read as identity")
    model = tracking_model(num_sets=2)
    codes = quiet_codes()
    codes[0] = 3
    codes[63] = 0x40000 - 10
    run(model, vm.view_beats(3, codes, kv=1))
    walk = model.tracker.walks[0]
    assert walk.set == 1
    assert walk.offset_after[1, entry(0, 3)] == 12 and walk.offset_after[0, entry(0, 3)] == 0
    assert walk.gain_after[0, entry(0, 2)] == IDENTITY + 80 == walk.gain_after[1, entry(0, 2)]
    assert all(model.slice_complete[s][1] for s in range(2))
    assert all(model.slice_half_written[s][1] for s in range(2))


# View decisions


def test_interval_and_freezes():
    print("tracker: interval 3 counts usable views only; unusable views freeze; disabling restarts the count")
    model = tracking_model()
    model.apb_write(vm.REG_TRK_CFG, 2 | 2 << 8)
    assert model.regs[vm.REG_TRK_CFG] >> 8 == 3
    codes = quiet_codes()
    beats = [vm.view_beats(number, codes) for number in range(4)]
    beats.append(vm.view_beats(4, codes, crc=0))
    beats.append(vm.view_beats(5, codes[:-3]))
    beats += [vm.view_beats(number, codes) for number in range(6, 10)]
    decisions = [made for _, _, made in run(model, vm.Beats.concat(beats))]
    assert decisions == ["used", "skipped", "skipped", "used", "frozen", "frozen", "skipped", "skipped", "used", "skipped"]
    assert model.counts[vm.EV["TRK_FROZEN"]] == 2 and model.counts[vm.EV["TRK_SWAP"]] == 3

    model.apb_write(vm.REG_CTRL, vm.CTRL_ENABLE)
    model.apb_write(vm.REG_CTRL, vm.CTRL_ENABLE | vm.CTRL_TRACK_ENABLE)
    decisions = [made for _, _, made in run(model, vm.view_beats(10, codes))]
    assert decisions == ["used"]

    model.apb_write(vm.REG_CTRL, vm.CTRL_ENABLE)
    decisions = [made for _, _, made in run(model, vm.view_beats(11, codes))]
    assert decisions == [None]


def test_dark_capture_freezes():
    print("tracker: views while a dark capture is armed are frozen")
    model = tracking_model()
    model.capture_built = True
    model.apb_write(vm.REG_CAP_CFG, vm.CAP_MODE_DARK_MIN)
    model.apb_write(vm.REG_CAP_CMD, 1)
    decisions = [made for _, _, made in run(model, vm.view_beats(0, quiet_codes()))]
    assert decisions == ["frozen"] and model.counts[vm.EV["TRK_FROZEN"]] == 1


def test_swap_window():
    print("tracker: an update from view v may apply from v + 1 and must from v + 2")
    for early in (False, True):
        model = tracking_model()
        codes = quiet_codes()
        codes[63] = 0x40000 - 100
        out = run(model, vm.Beats.concat([vm.view_beats(number, codes) for number in range(3)]), early=early)
        banks = [tables.banks[2] for _, tables, _ in out]
        valid = [tables.valid[2] for _, tables, _ in out]
        assert banks == ([0, 0, 1] if not early else [0, 1, 0]), banks
        assert valid == ([False, False, True] if not early else [False, True, True])


# Drift target through the model alone


def drift(num_sets: int, interval: int, views: int = 200) -> float:
    rng = np.random.default_rng(7)
    model = tracking_model(num_sets)
    model.apb_write(vm.REG_TRK_CFG, 2 | interval << 8)
    scene = Converters(NUM_CONV, rng, model.regs[vm.REG_TRK_INJ_TARGET])
    for set_index in range(num_sets):
        model.axi_write(vm.table_address(vm.REGION_DARK, set_index, 1, 0), scene.pedestal16.tolist())
    model.apb_write(vm.REG_COMPLETE, 0b101)
    model.apb_write(vm.REG_SWAP, 0b101)
    model.settle()
    scene.step(
        gain_steps={(0, 1): 0.005, (0, 4): -0.005, (1, 2): 0.005, (1, 7): 0.005},
        offset_steps={(0, 3): 12.0, (1, 5): -10.0},
    )
    for number in range(views):
        run(model, vm.view_beats(number, scene.codes(number), kv=number % 2 if num_sets == 2 else 0))
    model.settle()
    worst = 0.0
    for set_index in range(num_sets):
        bank = model.active[vm.TBL_SLICE]
        residuals = scene.residuals(
            model.slice_offset[set_index, bank], model.slice_gain[set_index, bank], dark16=scene.pedestal16
        )
        worst = max(worst, residuals.worst_gain)
    print(f"tracker model: {num_sets} set(s), interval {interval}: worst gain residual {100 * worst:.5f}% after {views} views")
    return worst


def test_drift_budget_interval_one():
    assert drift(1, 1) < DRIFT_TARGET
    assert drift(2, 1) < DRIFT_TARGET


# Walk cut short


def test_cut_walk_leaves_shadow_incomplete():
    print("tracker: a walk cut by clearing TRACK_ENABLE requests no swap and leaves the shadow incomplete")
    model = tracking_model(num_sets=2)
    for number in range(2):
        run(model, vm.view_beats(number, quiet_codes(), kv=number % 2), early=True)
        model.settle()
    assert model.apb_read(vm.REG_COMPLETE) == (1 << vm.TBL_SLICE, False)
    assert model.valid_bits() >> vm.TBL_SLICE == 3
    shadow = 1 - model.active[vm.TBL_SLICE]
    swaps = model.counts[vm.EV["TRK_SWAP"]]

    # Third view cut during its walk
    model.tracker.cut(2)
    (view, _, decision), = run(model, vm.view_beats(2, quiet_codes()), early=True)
    model.apb_write(vm.REG_CTRL, vm.CTRL_ENABLE)
    assert decision == tm.USED and len(model.tracker.cut_walks) == 1
    assert model.counts[vm.EV["TRK_SWAP"]] == swaps and not model.pending[vm.TBL_SLICE]
    assert not model.slice_complete[0][shadow] and not model.slice_complete[1][shadow]
    assert model.apb_read(vm.REG_COMPLETE) == (0, False)
    assert model.stored_entry(vm.REGION_SLICE, 0, shadow, 0) is None

    # A software swap makes the slice table invalid for both sets
    model.apb_write(vm.REG_SWAP, 1 << vm.TBL_SLICE)
    model.settle()
    assert model.valid_bits() >> vm.TBL_SLICE == 0
