# =============================================================================
# test_ref_ladder.py : presets, preset loads and the preset search
# =============================================================================

import numpy as np
import pytest

from nt_adc import Adc
from nt_channel import RATE_BAUD, Channel
from nt_fartx import FarTx
from nt_floatrx import (CTLE_CODE, NOISE, NOISE_R212, VGA_CODE, best_setting,
                        quantize)
from nt_ref import (MODE_DFE, PRESET_LADDERS, PRESET_LOSS_DB,
                    PRESET_TARGET_LADDERS, PRESET_TARGETS, PRESETS, RATE_R106,
                    RATE_R212, RESET_SET, RESET_SETS, CoefSet)
from nt_ref_mon import BankState, bank_cycle, vga_target_in_force
from nt_ref_seq import CDR, FIT_ABOVE, FIT_BELOW, FIT_WINDOWS, PresetLadder
from nt_regmap import RegMap, register_table

TARGET_SEED = 0x1AD
TARGET_SKIP = 10
TARGET_WORDS = 2000
HOST_SET = CoefSet(h1=-7, a=20, vga=12, ctle=3)


# =============================================================================
# Preset table against its derivation
# =============================================================================
def solved_preset(loss_db, ctle_codes, rate=0):
    noise = NOISE_R212["dfe"] if rate else NOISE["dfe"]
    channel = Channel(loss_db=loss_db, noise_rms=noise, baud=RATE_BAUD[rate])
    settings = [(ctle, best_setting(channel, ctle, VGA_CODE)) for ctle in ctle_codes]
    ctle, setting = max(settings, key=lambda item: item[1]["snr_db"])
    codes = quantize(setting)
    coef = CoefSet(mode=MODE_DFE, main_pos=codes["main"],
                   ffe=tuple(int(tap) for tap in codes["ffe"]),
                   h1=int(codes["h1"]), a=int(codes["a"]),
                   level=tuple(int(level) for level in codes["levels"]),
                   vga=VGA_CODE, ctle=ctle)
    tx = FarTx(source="prbs31", seed=TARGET_SEED)
    adc = Adc(channel, tx, phase=setting["phase"], pi_code=0, vga_code=VGA_CODE,
              ctle_code=ctle, seed=TARGET_SEED + 1, rate=rate)
    words = [adc.step(0) for _ in range(TARGET_SKIP + TARGET_WORDS)]
    magnitude = float(np.mean(np.abs(words[TARGET_SKIP:])))
    return coef, magnitude


def test_preset_zero_is_reset_set():
    assert PRESETS[0] == RESET_SET and PRESET_TARGETS[0] == 26
    assert len(PRESETS) == len(PRESET_TARGETS) == len(PRESET_LOSS_DB) == 3


@pytest.mark.parametrize("index", [0, 1, 2])
def test_preset_is_rounded_mmse_of_its_class(index):
    codes = (CTLE_CODE,) if index == 0 else range(Channel.CTLE_CODES)
    coef, magnitude = solved_preset(PRESET_LOSS_DB[index], codes)
    assert PRESETS[index] == coef
    # a target is a whole LSB, and the mean must not sit near a rounding edge
    assert PRESET_TARGETS[index] == int(np.floor(magnitude + 0.5))
    assert abs(magnitude - np.floor(magnitude) - 0.5) > 0.05


@pytest.mark.parametrize("index", [0, 1, 2])
def test_r212_preset_is_rounded_mmse_of_its_class(index):
    """The R212 ladder: the same classes at 53.125 GHz, P0 the R212 reset
    set."""
    codes = (CTLE_CODE,) if index == 0 else range(Channel.CTLE_CODES)
    coef, magnitude = solved_preset(PRESET_LOSS_DB[index], codes, RATE_R212)
    assert PRESET_LADDERS[RATE_R212][index] == coef
    assert PRESET_LADDERS[RATE_R212][0] == RESET_SETS[RATE_R212]
    target = PRESET_TARGET_LADDERS[RATE_R212][index]
    assert target == int(np.floor(magnitude + 0.5))
    assert abs(magnitude - np.floor(magnitude) - 0.5) > 0.05


# =============================================================================
# Register fields
# =============================================================================
def test_search_fields_in_header():
    regs = RegMap()
    assert regs.field("SEQ_CTRL", "MAX_ROLLBACK") == (0, 0x00F)
    assert regs.field("SEQ_CTRL", "SEARCH_EN") == (4, 0x010)
    assert regs.field("SEQ_CTRL", "SEARCH_TRIES") == (8, 0x300)
    assert regs.field("SEQ_STATUS", "STATE") == (0, 0x0F)
    assert regs.field("SEQ_STATUS", "PRESET") == (4, 0x30)
    assert regs.field("SEQ_STATUS", "SEARCH") == (6, 0x40)
    assert regs.field("SEQ_STATUS", "PRESET_FLAG") == (7, 0x80)
    table = {register.name: register for register in register_table(regs)}
    assert table["SEQ_CTRL"].reset == 0x114 and table["SEQ_CTRL"].mask == 0x31F
    assert table["SEQ_STATUS"].reset == 0x80


# =============================================================================
# Preset loads on the banks
# =============================================================================
def fresh():
    return BankState(RESET_SET, RESET_SET, RESET_SET, RESET_SET)


def test_load_alone_steps_every_bank():
    state = fresh()
    adapted = CoefSet(h1=40, vga=30)
    state = BankState(RESET_SET, adapted, adapted, RESET_SET, True)
    state, applied = bank_cycle(state, load=True)
    assert applied["load"] and not applied["commit"]
    assert state.committed == state.live == state.lastgood == PRESETS[1]
    assert not state.candidate_valid
    assert state.preset_flag and state.preset_index == 1
    for index in (2, 0, 1):
        state, _ = bank_cycle(state, load=True)
        assert state.preset_index == index and state.committed == PRESETS[index]


def test_load_with_host_commit():
    # load and commit in one cycle: commit applied, load dropped, flag cleared
    state, applied = bank_cycle(fresh(), commit=HOST_SET, load=True)
    assert applied["commit"] and not applied["load"]
    assert state.committed == state.live == HOST_SET
    assert not state.preset_flag and state.preset_index == 0

    # a load after the commit finds the flag clear and is dropped
    state, applied = bank_cycle(state, load=True)
    assert not applied["load"] and state.committed == HOST_SET

    # load the cycle before the commit: both act in turn
    state, _ = bank_cycle(fresh(), load=True)
    state, _ = bank_cycle(state, commit=HOST_SET)
    assert state.committed == HOST_SET and state.preset_index == 1
    assert not state.preset_flag


def test_load_with_held_commit_and_restore():
    # restore and commit: the commit is held, the load dropped
    state, applied = bank_cycle(fresh(), commit=HOST_SET, restore=True, load=True)
    assert applied["held"] and not applied["load"]
    assert state.committed == RESET_SET and state.preset_flag
    # the held commit meets a load in the next cycle: same as a host commit
    state, applied = bank_cycle(state, load=True)
    assert applied["commit"] and not applied["load"]
    assert state.committed == HOST_SET and not state.preset_flag
    assert state.preset_index == 0

    # restore alone drops the load
    state, applied = bank_cycle(fresh(), restore=True, load=True)
    assert not applied["load"] and state.committed == RESET_SET
    assert state.preset_index == 0


def test_load_with_fallback_step_and_snapshots():
    adapted = CoefSet(h1=40, vga=30)
    state = BankState(RESET_SET, adapted, adapted, RESET_SET, True)
    state, applied = bank_cycle(state, fallback=True, load=True)
    assert applied["load"]
    assert state.committed == state.live == state.lastgood == PRESETS[1]
    assert not state.candidate_valid

    state, applied = bank_cycle(fresh(), step=adapted, load=True)
    assert applied["load"] and not applied["step"]
    assert state.live == PRESETS[1]

    state = BankState(RESET_SET, adapted, adapted, RESET_SET, True)
    state, _ = bank_cycle(state, promote=True, load=True)
    assert state.lastgood == PRESETS[1] and not state.candidate_valid
    state, _ = bank_cycle(state, capture=True, load=True)
    assert not state.candidate_valid and state.preset_index == 2

    # fallback with a commit holds the commit and drops the load
    state, applied = bank_cycle(fresh(), commit=HOST_SET, fallback=True,
                                load=True)
    assert applied["held"] and not applied["load"]
    assert state.committed == RESET_SET


def test_vga_target_in_force():
    state = fresh()
    assert vga_target_in_force(state, 40) == 26
    state, _ = bank_cycle(state, load=True)
    assert vga_target_in_force(state, 40) == 33
    state, _ = bank_cycle(state, load=True)
    assert vga_target_in_force(state, 40) == 47
    state, _ = bank_cycle(state, commit=HOST_SET)
    assert vga_target_in_force(state, 40) == 40


# =============================================================================
# Preset search decisions
# =============================================================================
def counts(ladder):
    seq = ladder.seq
    return seq.rollbacks, seq.fallbacks, seq.timeouts


def test_search_one_try_per_preset():
    ladder = PresetLadder()
    assert ladder.status(state=0) == 0x80
    assert ladder.status(state=4) == 0xC4
    decisions = [ladder.cdr_timeout() for _ in range(4)]
    assert decisions == ["load"] * 4
    assert ladder.preset_index == 1 and ladder.loads == 4
    assert counts(ladder) == (0, 0, 4)


def test_search_tries_and_fallback_load():
    # three tries, one restore allowed: restore, then fallback with a load
    ladder = PresetLadder(max_rollback=1, search_tries=3)
    assert ladder.cdr_timeout() == "restore"
    assert ladder.cdr_timeout() == "fallback and load"
    assert ladder.preset_index == 1 and ladder.seq.tries == 0
    assert counts(ladder) == (1, 1, 2)
    assert ladder.cdr_timeout() == "restore"
    assert ladder.cdr_timeout() == "fallback and load"
    assert ladder.preset_index == 2

    # two tries with room for restores
    ladder = PresetLadder(max_rollback=4, search_tries=2)
    assert [ladder.cdr_timeout() for _ in range(4)] == ["restore", "load"] * 2
    assert ladder.seq.rollbacks == 2 and ladder.seq.streak == 0

    # zero tries act as one
    assert PresetLadder(search_tries=0).cdr_timeout() == "load"

    # no restore allowed: every try is a fallback that carries the load
    ladder = PresetLadder(max_rollback=0)
    assert [ladder.cdr_timeout() for _ in range(3)] == ["fallback and load"] * 3
    assert counts(ladder)[:2] == (0, 3) and ladder.preset_index == 0


@pytest.mark.parametrize("tries, max_rollback", [(3, 1), (3, 4), (2, 0), (1, 2)])
def test_tries_per_preset(tries, max_rollback):
    ladder = PresetLadder(max_rollback=max_rollback, search_tries=tries)
    count = 1
    while ladder.cdr_timeout() == "restore":
        count += 1
    assert count == min(tries, max_rollback + 1)


def test_search_tries_of_every_kind():
    # stage timeouts and losses of lock are tries, a loss of signal is not
    ladder = PresetLadder(search_tries=3)
    assert ladder.loss_of_lock() == "restore" and ladder.seq.tries == 1
    assert ladder.loss_of_signal() == "restore" and ladder.seq.tries == 1
    assert ladder.stage_timeout() == "restore" and ladder.seq.tries == 2
    assert ladder.loss_of_lock() == "load"
    assert ladder.preset_index == 1 and counts(ladder)[::2] == (3, 1)

    # the streak of a loss of signal brings the fallback one try earlier
    ladder = PresetLadder(max_rollback=2, search_tries=3)
    ladder.loss_of_signal()
    ladder.loss_of_lock()
    assert ladder.loss_of_lock() == "fallback and load" and ladder.seq.tries == 0


def test_search_ends():
    ladder = PresetLadder(search_en=False)
    assert [ladder.cdr_timeout() for _ in range(5)] == ["restore"] * 4 + ["fallback"]
    assert ladder.preset_index == 0 and ladder.status(4) & 0x40 == 0

    ladder = PresetLadder()
    ladder.cdr_timeout()
    ladder.host_commit()
    assert ladder.cdr_timeout() == "restore" and ladder.preset_index == 1
    assert ladder.status(4) & 0xF0 == 0x10

    # settled: a loss of lock restores, and a restart searches again
    ladder = PresetLadder()
    ladder.cdr_timeout()
    ladder.settle()
    assert ladder.status(4) & 0x40 == 0 and ladder.loss_of_lock() == "restore"
    ladder.restart()
    assert ladder.status() & 0x40 and ladder.cdr_timeout() == "load"
    assert ladder.preset_index == 2


# =============================================================================
# Fit check on the channels of the three classes
# =============================================================================
# VGA code reached with the target of each preset, M the magnitude at code 32
CLASS_MAGNITUDE = {25.0: 26, 20.0: 33, 15.0: 47}
REACHED = {25.0: (32, 41, 59), 20.0: (25, 32, 46), 15.0: (17, 22, 32)}


@pytest.mark.parametrize("loss_db", [25.0, 20.0, 15.0])
def test_fit_table(loss_db):
    magnitude = CLASS_MAGNITUDE[loss_db]
    for index, target in enumerate(PRESET_TARGETS):
        assert round(33 * target / magnitude - 1) == REACHED[loss_db][index]


@pytest.mark.parametrize("loss_db", [25.0, 20.0, 15.0])
def test_fit_rejections_reach_own_preset(loss_db):
    ladder = PresetLadder()
    own = PRESET_LOSS_DB.index(loss_db)
    for index in range(own):
        code = REACHED[loss_db][index]
        offset = code - PRESETS[index].vga
        assert offset < -FIT_BELOW or offset > FIT_ABOVE
        assert ladder.fit_rejection(code) == "load"
    assert ladder.preset_index == own and ladder.seq.fits == own
    assert counts(ladder) == (0, 0, 0)

    # the own preset fits, so VGA ends on its settled flag
    ladder.forward(CDR, vga_code=REACHED[loss_db][own])
    assert ladder.preset_index == own


# The same in R212, M from the script (26.85, 32.30 and 47.69)
CLASS_MAGNITUDE_R212 = {25.0: 26.85, 20.0: 32.30, 15.0: 47.69}
REACHED_R212 = {25.0: (32, 38, 58), 20.0: (27, 32, 48), 15.0: (18, 21, 32)}


@pytest.mark.parametrize("loss_db", [25.0, 20.0, 15.0])
def test_r212_fit_table(loss_db):
    magnitude = CLASS_MAGNITUDE_R212[loss_db]
    for index, target in enumerate(PRESET_TARGET_LADDERS[RATE_R212]):
        assert round(33 * target / magnitude - 1) == REACHED_R212[loss_db][index]


@pytest.mark.parametrize("loss_db", [
    25.0,
    pytest.param(20.0, marks=pytest.mark.xfail(
        strict=True, reason="R212: P0 settles 5 codes below its VGA code on "
        "the 20 dB class, inside the fit window")),
    15.0])
def test_r212_fit_rejections_reach_own_preset(loss_db):
    ladder = PresetLadder(rate=RATE_R212)
    below, above = FIT_WINDOWS[RATE_R212]
    own = PRESET_LOSS_DB.index(loss_db)
    for index in range(own):
        code = REACHED_R212[loss_db][index]
        offset = code - PRESET_LADDERS[RATE_R212][index].vga
        assert offset < -below or offset > above
        assert ladder.fit_rejection(code) == "load"
    assert ladder.preset_index == own


# Every class other than its own lies outside a preset's window, and every
# magnitude between the 25 and 15 dB classes lies inside some preset's window
CLASS_MAGNITUDES = (CLASS_MAGNITUDE, CLASS_MAGNITUDE_R212)
REACHED_CODES = (REACHED, REACHED_R212)


def fit_offset(rate, index, magnitude):
    target = PRESET_TARGET_LADDERS[rate][index]
    return round(33 * target / magnitude - 1) - PRESET_LADDERS[rate][index].vga


@pytest.mark.parametrize("rate", [
    RATE_R106,
    pytest.param(RATE_R212, marks=pytest.mark.xfail(
        strict=True, reason="R212: P0 on the 20 dB class (-5) and P1 on the "
        "25 dB class (+6) settle inside the fit window"))])
def test_fit_window_rejects_every_other_class(rate):
    below, above = FIT_WINDOWS[rate]
    for loss_db, codes in REACHED_CODES[rate].items():
        own = PRESET_LOSS_DB.index(loss_db)
        for index, code in enumerate(codes):
            offset = code - PRESET_LADDERS[rate][index].vga
            inside = -below <= offset <= above
            assert inside == (index == own), (loss_db, index, offset)


@pytest.mark.parametrize("rate", [
    RATE_R106,
    pytest.param(RATE_R212, marks=pytest.mark.xfail(
        strict=True, reason="R212: magnitudes from 38.4 to 39.1 at code 32 "
        "settle outside the windows of P1 and P2"))])
def test_fit_windows_tile_the_magnitude_axis(rate):
    below, above = FIT_WINDOWS[rate]
    magnitudes = CLASS_MAGNITUDES[rate]
    for magnitude in np.arange(magnitudes[25.0], magnitudes[15.0], 0.01):
        offsets = [fit_offset(rate, index, magnitude) for index in range(3)]
        assert any(-below <= offset <= above for offset in offsets), magnitude


def test_fit_check_ends_after_a_round():
    ladder = PresetLadder()
    assert [ladder.fit_rejection(20) for _ in range(3)] == ["load"] * 3
    assert ladder.seq.fits == 3 and ladder.preset_index == 0
    assert ladder.cdr_timeout() == "load" and ladder.seq.fits == 3
    assert counts(ladder) == (0, 0, 1)


def test_fit_rejection_with_two_tries():
    ladder = PresetLadder(search_tries=2)
    assert ladder.fit_rejection(45) == "restore" and ladder.seq.fits == 0
    assert ladder.fit_rejection(45) == "load" and ladder.seq.fits == 1
    assert counts(ladder) == (1, 0, 0)
