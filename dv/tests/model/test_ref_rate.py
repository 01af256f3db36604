# =============================================================================
# test_ref_rate.py : lane model checks of the two line rates
# =============================================================================

from dataclasses import dataclass, replace

import numpy as np
import pytest

from nt_adapt_loops import LoopSet, run
from nt_adc import RATE_SYMS, Adc
from nt_channel import RATE_BAUD, Channel
from nt_fartx import FarTx
from nt_floatrx import NOISE_R212, operating_point
from nt_ref import (LOOPBACK_SET, N_TAPS, RATE_R106, RATE_R212, RESET_SET,
                    RESET_SETS, SRC_HOST, SRC_PRBS15, SRC_PRBS31, Ctrl, Lane,
                    Prbs, Transmitter, active_symbols, to_port)
from nt_ref_slice import SliceBanks
from nt_ref_cdr import PHASE_FRAC, LockDetector, SlipDetector, word_vote
import nt_ref_closed
from nt_ref_closed import (LOCK_DELAY, CdrLoop, CdrWord, ClosedLane,
                           Registers, SignalDetect)
from nt_ref_closed import word_vote as closed_word_vote
from nt_ref_closed import word_signs
from nt_ref_mon import (BankState, BurstHistogram, Checker, MseEstimator,
                        bank_cycle, eye_symbols, mse_symbols, reset_banks)
from nt_ref_seq import TRACK
from nt_regmap import RegMap

REGS = RegMap()
SEED = 2607


@dataclass
class Write:
    addr: int
    data: int
    strobe: int = 0xF
    write: bool = True
    error: int = 0


def host_words(rng, count, bits):
    return [rng.integers(0, 2, bits).astype(np.uint8) for _ in range(count)]


# =============================================================================
# Active symbols
# =============================================================================
def test_active_symbols_of_each_rate():
    assert active_symbols(RATE_R106, 320) == 160
    assert active_symbols(RATE_R212, 320) == 320
    assert active_symbols(RATE_R106, 64) == 32
    assert active_symbols(RATE_R212, 64) == 64
    lane = Lane(rate=RATE_R212, n_sym=64)
    assert (lane.n_act, lane.n_bits) == (64, 128)
    assert to_port(np.arange(3), 6).tolist() == [0, 1, 2, 0, 0, 0]


@pytest.mark.parametrize("n_sym", [64, 320])
def test_r106_ignores_the_upper_half(n_sym):
    """Port words with random upper halves give the lane of zero upper
    halves, and every output word is of the active size."""
    rng = np.random.default_rng(SEED)
    half = n_sym // 2
    ctrl = Ctrl(tx_src=SRC_HOST, tx_precode=1, rx_precode=1)
    plain = Lane(n_sym=n_sym)
    filled = Lane(n_sym=n_sym)
    for _ in range(40):
        adc = rng.integers(-128, 128, half)
        bits = rng.integers(0, 2, n_sym).astype(np.uint8)
        noise = rng.integers(-128, 128, half)
        junk = rng.integers(0, 2, n_sym).astype(np.uint8)
        want = plain.step(adc=to_port(adc, n_sym), tx_bits=to_port(bits, 2 * n_sym),
                          ctrl=ctrl)
        seen = filled.step(adc=np.concatenate((adc, noise)),
                           tx_bits=np.concatenate((bits, junk)), ctrl=ctrl)
        assert len(seen.dac) == half
        assert seen.dac.tolist() == want.dac.tolist()
        assert seen.rx_valid == want.rx_valid
        if seen.rx_valid:
            assert len(seen.rx_bits) == n_sym
            assert seen.rx_bits.tolist() == want.rx_bits.tolist()
    assert filled.port(seen.dac)[half:].tolist() == [0] * half


@pytest.mark.parametrize("n_act", [32, 160])
@pytest.mark.parametrize("src", [SRC_HOST, SRC_PRBS31])
@pytest.mark.parametrize("loopback", [0, 1])
def test_r212_lane_equals_r106_lane_of_the_same_active_word(n_act, src,
                                                             loopback):
    """R212 at N_SYM = n equals R106 at N_SYM = 2n symbol for symbol."""
    rng = np.random.default_rng(SEED + n_act)
    fast = Lane(rate=RATE_R212, n_sym=n_act)
    slow = Lane(rate=RATE_R106, n_sym=2 * n_act)
    ctrl = Ctrl(loopback=loopback, tx_src=src, tx_precode=1, rx_precode=1,
                fir_pre=-3, fir_main=20, fir_post1=5, fir_post2=-2)
    coef = LOOPBACK_SET if loopback else RESET_SET
    for _ in range(30):
        adc = rng.integers(-128, 128, n_act)
        bits = rng.integers(0, 2, 2 * n_act).astype(np.uint8)
        one = fast.step(adc=adc, tx_bits=bits, ctrl=ctrl, live=coef)
        two = slow.step(adc=adc, tx_bits=bits, ctrl=ctrl, live=coef)
        assert one.dac.tolist() == two.dac.tolist()
        assert (one.rx_valid, one.rx_index) == (two.rx_valid, two.rx_index)
        if one.rx_valid:
            assert one.rx_bits.tolist() == two.rx_bits.tolist()
    for index, record in fast.records.items():
        assert record.y.tolist() == slow.records[index].y.tolist()
        assert record.dfe.tolist() == slow.records[index].dfe.tolist()


def test_prbs_sequence_is_the_same_in_both_rates():
    slow, fast = Transmitter(320), Transmitter(640)
    ctrl = Ctrl(tx_src=SRC_PRBS15)
    first = np.concatenate([slow.take(None, ctrl)[0] for _ in range(8)])
    second = np.concatenate([fast.take(None, ctrl)[0] for _ in range(4)])
    assert first.tolist() == second.tolist()


def test_restart_is_a_lane_after_reset_in_the_new_rate():
    rng = np.random.default_rng(SEED)
    ctrl = Ctrl(tx_src=SRC_PRBS15, tx_precode=1, rx_precode=1)
    lane = Lane(n_sym=64)
    for _ in range(20):
        lane.step(adc=rng.integers(-128, 128, 64), ctrl=ctrl)
    lane.restart(RATE_R212)
    fresh = Lane(rate=RATE_R212, n_sym=64)
    for cycle in range(20):
        adc = rng.integers(-128, 128, 64)
        one = lane.step(adc=adc, ctrl=ctrl, live=RESET_SETS[RATE_R212])
        two = fresh.step(adc=adc, ctrl=ctrl)
        assert one.tx_ready == two.tx_ready == int(cycle >= 1)
        assert one.dac.tolist() == two.dac.tolist()
        assert one.rx_valid == two.rx_valid
        if one.rx_valid:
            assert one.rx_bits.tolist() == two.rx_bits.tolist()


# =============================================================================
# Clock recovery and monitor rules
# =============================================================================
def test_vote_sum_is_one_bit_wider_in_r212():
    # e(n) = sgn d(n-1) and e(n-1) = -sgn d(n) make every vote +1
    signs = np.tile([1, 1, -1, -1], 80)
    decisions = np.where(signs > 0, 3, 0)
    errors = np.roll(signs, 1)
    full, _ = word_vote(errors, decisions, (0, 0), shift=1)
    assert full == 255
    assert word_vote(errors[:160], decisions[:160], (0, 0))[0] == 127
    assert word_vote(-errors, decisions, (0, 0), shift=1)[0] == -256


def test_closed_vote_matches_the_open_vote_in_r212():
    rng = np.random.default_rng(SEED)
    lane = ClosedLane(rate=RATE_R212, n_sym=64)
    for _ in range(6):
        lane.step_closed(rng.integers(-60, 61, 64))
    carry_open, carry_closed = (0, 0), (1, -1)
    for index in sorted(lane.records):
        record = lane.records[index]
        word_signs(record)
        one, carry_open = word_vote(record.errors, record.dfe, carry_open, 1)
        two, carry_closed = closed_word_vote(record, carry_closed, 1)
        assert one == two


def test_slip_threshold_doubles_in_r212():
    for shift, strong in ((0, 32), (1, 64)):
        detector = SlipDetector()
        detector.step(strong - 1, 4, 4, shift)
        assert detector.sign == 0
        detector.step(strong, 4, 4, shift)
        assert detector.sign == 1


# block balances of a window: good twice, neither, bad, not good twice
def balance_windows(scale):
    return [16 * scale, 16 * scale, 32 * scale, 32 * scale + 1,
            16 * scale + 1, 16 * scale + 1]


LOOP_FLAGS = [0, 1, 1, 0, 0, 0]


@pytest.mark.parametrize("rate,scale", [(RATE_R106, 1), (RATE_R212, 4)])
def test_balance_thresholds_four_times_in_r212(rate, scale):
    """One block per window, so B is the vote held over the block."""
    detector = LockDetector(win=0, eye_on=False, shift=rate)
    flags = []
    for balance in balance_windows(scale):
        for _ in range(16):
            detector.update(balance, 0, 0)
        flags.append(int(detector.loop_locked))
    assert flags == LOOP_FLAGS

    config = replace(Registers(rate).config, lock_win=0, eye_thr=0)
    loop = CdrLoop()
    flags = []
    cycle = 0
    for balance in balance_windows(scale):
        for _ in range(16):
            loop.count(cycle, CdrWord(1, balance, 0), 0, 0, config)
            cycle += 1
        loop.flags_due(cycle - 1 + LOCK_DELAY)
        flags.append(loop.loop_flag)
    assert flags == LOOP_FLAGS


def test_mse_and_eye_symbols_per_rate():
    assert mse_symbols(RATE_R106, 320) == 128
    assert mse_symbols(RATE_R212, 320) == 256
    assert mse_symbols(RATE_R106, 64) == 32
    assert mse_symbols(RATE_R212, 64) == 64
    assert eye_symbols(320) == eye_symbols(64) == 32


def test_mse_has_the_same_scale_in_both_rates():
    errors = np.full(320, 9)
    results = []
    for rate in (RATE_R106, RATE_R212):
        estimator = MseEstimator(symbols=mse_symbols(rate, 320))
        for cycle in range(16):
            estimator.step(cycle, True, errors, 0)
        results.append(estimator.results[0][1])
    assert results == [81, 81]


def test_checker_locks_and_counts_on_640_bit_words():
    generator = Prbs(31)
    checker = Checker()
    steps = []
    for word in range(8):
        bits = generator.next_bits(640)
        if word == 6:
            bits[[5, 6, 639]] ^= 1
        steps.append(checker.step(True, False, True, bits, 1, 4))
    assert [step.lock for step in steps] == [0, 0, 0, 0, 1, 1, 1, 1]
    assert steps[6].bits == 3 and steps[7].bits == 0
    assert len(steps[6].symbol_errors) == 320
    assert np.flatnonzero(steps[6].symbol_errors).tolist() == [2, 3, 319]


def test_burst_runs_across_320_symbol_words():
    histogram = BurstHistogram()
    first = np.zeros(320, dtype=bool)
    first[316:] = True
    second = np.zeros(320, dtype=bool)
    second[:2] = True
    assert histogram.word(first) == []
    assert histogram.word(second) == [6]


@pytest.mark.parametrize("rate", [RATE_R106, RATE_R212])
def test_signal_detect_threshold_per_active_sample(rate):
    """A mean magnitude of ON per sample sets the flag in both rates."""
    config = replace(Registers().config, sd_win=0, sd_on=8, sd_off=4)
    n_act = active_symbols(rate, 320)
    for level, flag in ((8, 1), (7, 0)):
        detect = SignalDetect()
        for cycle in range(16):
            detect.step(cycle, np.full(n_act, level), config)
        detect.outputs(100)
        assert detect.flag == flag


@pytest.mark.parametrize("rate", [RATE_R106, RATE_R212])
def test_slice_offset_dead_zone_per_sample(rate):
    """An offset of 1/8 LSB per sample is the dead zone in both rates."""
    n_act = active_symbols(rate, 320)
    banks = SliceBanks(n_act)
    per_slice = n_act // 32
    exponent = 4
    dead = per_slice << (exponent - 3)
    assert dead == (5 if rate == RATE_R106 else 10) << 1
    banks.sums = np.full(32, dead)
    banks.magnitudes = np.full(32, 100)
    offset_step, _ = banks.decide(exponent)
    assert not offset_step.any()
    banks.sums = np.full(32, dead + 1)
    offset_step, _ = banks.decide(exponent)
    assert offset_step.all()


# =============================================================================
# Banks at a rate change
# =============================================================================
def test_rate_change_row_wins_and_holds_the_commit():
    fast_set = replace(RESET_SET, h1=60)
    state = reset_banks(RATE_R106)
    state = replace(state, preset_flag=False, preset_index=2,
                    candidate_valid=True)
    host = replace(RESET_SET, h1=12)

    # a commit during the change is held
    state, applied = bank_cycle(state, commit=host, changing=True)
    assert applied["held"] and not applied["commit"]
    assert state.committed == RESET_SET

    # the restart row wins over restore, fallback, step and load
    state, applied = bank_cycle(state, restore=True, fallback=True,
                                step=fast_set, load=True, changing=True,
                                restart=RATE_R212)
    assert applied["restart"] and applied["held"]
    reset = RESET_SETS[RATE_R212]
    assert (state.committed, state.live, state.lastgood) == (reset,) * 3
    assert not state.candidate_valid
    assert state.preset_flag and state.preset_index == 0
    assert state.rate == RATE_R212

    # applied once, in the first cycle after the change
    state, applied = bank_cycle(state)
    assert applied["commit"] and state.committed == host
    state, applied = bank_cycle(state)
    assert not applied["commit"]


def test_bank_state_defaults_to_r106():
    assert BankState(RESET_SET, RESET_SET, RESET_SET, RESET_SET).rate == RATE_R106


# =============================================================================
# Adaptation loops
# =============================================================================
def test_loop_model_r212_bound_is_twice_r106():
    """The same words with the dead zone halved in R212 step alike."""
    rng = np.random.default_rng(SEED)
    symbols = rng.integers(0, 4, 300 * 64)
    values = np.array([-3, -1, 1, 3])[symbols]
    analog = 40 * values + 12 * np.roll(values, 1) + rng.normal(0, 4, len(values))
    samples = np.clip(np.rint(analog), -128, 127).astype(np.int64).reshape(300, 64)
    start = LoopSet(np.array([0, 128] + [0] * (N_TAPS - 2)), h1=20, a=60,
                    level=np.array([-150, -50, 50, 150]))
    slow, slow_mse = run(samples, start, False, 1, 16, 4)
    fast, fast_mse = run(samples, start, False, 1, 16, 2, rate=RATE_R212)
    assert slow.taps.tolist() == fast.taps.tolist()
    assert (slow.h1, slow.a) == (fast.h1, fast.a)
    assert slow.level.tolist() == fast.level.tolist()
    assert slow_mse.tolist() == fast_mse.tolist()
    assert slow.taps.tolist() != start.taps.tolist()


# =============================================================================
# Closed lane
# =============================================================================
def scaled_writes(rate, profile=1):
    """Register writes that make an R212 lane take the R106 steps: the
    rate's counting rule undone by halved slip thresholds and dead zones,
    balance thresholds a quarter, equal loop gains and the VGA frozen.
    Returns {cycle: Write} from cycle 2."""
    fast = rate == RATE_R212
    writes = []
    lock0 = 0x80100804 if fast else 0x80102010
    writes.append(Write(REGS.addr("CDR_LOCK0"), lock0))
    word = REGS.put("PROF_ADAPT", "DEAD_ZONE", 4 if fast else 8, 0x412A0804)
    writes.append(Write(REGS.addr("PROF_ADAPT", profile), word))
    cdr = 0x040C888F
    if fast:
        cdr = REGS.put("PROF_CDR", "FD_THR", 2, cdr)
    if "PROF_CDR212" in REGS.functions:
        writes.append(Write(REGS.addr("PROF_CDR212", profile), cdr))
    elif fast:
        for name in ("KP_ACQ", "KI_ACQ", "KP_TRK", "KI_TRK"):
            cdr = REGS.put("PROF_CDR", name,
                           REGS.get("PROF_CDR", name, cdr) + 2, cdr)
    writes.append(Write(REGS.addr("PROF_CDR", profile),
                        0x040C888F if fast and "PROF_CDR212" in REGS.functions
                        else cdr))
    writes.append(Write(REGS.addr("ADAPT_FREEZE"),
                        REGS.put("ADAPT_FREEZE", "VGA", 1)))
    writes.append(Write(REGS.addr("SEQ_CTRL"), 0x00000104))
    control = REGS.put("CTRL", "PROFILE", profile)
    control = REGS.put("CTRL", "SEQ_EN", 1, control)
    writes.append(Write(REGS.addr("CTRL"), control))
    return {2 + index: write for index, write in enumerate(writes)}


CLOSED_CYCLES = 9000


def test_closed_r212_equals_r106_where_the_rules_agree(monkeypatch):
    """R212 at N_SYM = 128 against R106 at N_SYM = 256 on the same words.

    The counting rule doubles the slip threshold and the dead zones in R212,
    and the balance thresholds are four times, so the R212 lane is given half
    of the former and a quarter of the latter, the same gains, and the VGA
    frozen, whose term is doubled as well. The eye and MSE take 32 and 128
    symbols in both. The R106 lane closes the timing loop
    through the ADC model, and the R212 lane must drive the same code. Both
    rates start from the R106 reset set, with the preset search off.
    """
    monkeypatch.setattr(nt_ref_closed, "RESET_SETS", (RESET_SET, RESET_SET))
    channel, _, _ = operating_point("dfe", None)
    adc = Adc(channel, FarTx("prbs31", seed=SEED), phase=0.3, vga_code=32,
              ctle_code=8, seed=SEED + 1, syms=128)
    fast = ClosedLane(rate=RATE_R212, n_sym=128)
    slow = ClosedLane(rate=RATE_R106, n_sym=256)
    fast_writes = scaled_writes(RATE_R212)
    slow_writes = scaled_writes(RATE_R106)
    states = []
    for cycle in range(CLOSED_CYCLES):
        word = adc.step(slow.cdr.code, slow.adapt.live.vga, slow.adapt.live.ctle)
        one = fast.step_closed(word, fast_writes.get(cycle))
        two = slow.step_closed(word, slow_writes.get(cycle))
        assert (one.rx_valid, one.pi_code, one.link_up, one.state) == \
            (two.rx_valid, two.pi_code, two.link_up, two.state), cycle
        if one.rx_valid:
            assert one.rx_bits.tolist() == two.rx_bits.tolist()
        assert fast.adapt.live == slow.adapt.live
        assert fast.cdr.loop.integ == slow.cdr.loop.integ
        assert fast.mse.mse == slow.mse.mse
        if not states or states[-1] != one.state:
            states.append(one.state)
    assert fast.registers.config.kp_acq == slow.registers.config.kp_acq
    assert states[-1] == TRACK and fast.cdr.lock
    assert fast.adapt.live != RESET_SET


def test_closed_restart_keeps_registers_and_shadow():
    lane = ClosedLane(n_sym=64)
    shadow = REGS.bank("SHADOW")
    lane.step_closed(np.zeros(64), Write(REGS.addr("MON_CTRL"), 0x00000405))
    lane.step_closed(np.zeros(64), Write(shadow + 4 * 24, 33))
    lane.restart(RATE_R212)
    assert lane.rate == RATE_R212 and lane.n_act == 64
    assert lane.registers.config.mse_win == 5
    assert lane.registers.config.rate == RATE_R212
    assert lane.shadow.shadow[24] == 33
    assert lane.adapt.live == RESET_SETS[RATE_R212]
    assert lane.adapt.committed == RESET_SETS[RATE_R212]
    assert (lane.preset_flag, lane.preset_index, lane.cycle) == (1, 0, 0)
    assert lane.mse.symbols == 64


def test_closed_restart_keeps_the_cdr_phase():
    """The lane reset keeps the phase shown in its own cycle, makes no loop
    update there, and clears the integrator and the rest of the CDR."""
    lane = ClosedLane(n_sym=64)
    lane.step_closed(np.zeros(64))
    shown = (120 << PHASE_FRAC) + 12345
    lane.cdr.loop.phase = shown
    lane.cdr.loop.integ = 1 << 20
    # the lane reset cycle: the model's own update there is discarded
    out = lane.step_closed(np.zeros(64))
    assert out.pi_code == 120
    lane.cdr.loop.phase += 1 << PHASE_FRAC
    lane.restart(RATE_R212)
    assert lane.cdr.loop.phase == shown and lane.cdr.loop.integ == 0
    assert (lane.cdr.loop_flag, lane.cdr.eye_flag) == (0, 0)
    out = lane.step_closed(np.zeros(64))
    assert out.pi_code == 120
    lane.restart(RATE_R106)
    assert lane.cdr.loop.phase == shown


def test_closed_restart_applies_a_held_commit_once():
    lane = ClosedLane(n_sym=64)
    held = replace(RESET_SET, h1=40)
    lane.restart(RATE_R212, held_commit=held)
    lane.step_closed(np.zeros(64))
    assert lane.adapt.committed == RESET_SETS[RATE_R212]
    lane.step_closed(np.zeros(64))
    assert lane.adapt.committed == held and lane.preset_flag == 0
    lane.step_closed(np.zeros(64))
    assert lane.adapt.committed == held


def test_closed_r212_cold_start_on_the_r212_channel():
    """Fast profile from reset in R212 on the 25 dB class at 53.125 GHz, the
    lane closing its own timing loop through the ADC model at 32 steps per
    UI."""
    channel, _, _ = operating_point("dfe", None, rate=RATE_R212)
    adc = Adc(channel, FarTx("prbs31", seed=SEED), phase=0.4, pi_code=0,
              vga_code=32, ctle_code=0, seed=SEED + 1, rate=RATE_R212)
    lane = ClosedLane(rate=RATE_R212, n_sym=RATE_SYMS[RATE_R212])
    control = REGS.put("CTRL", "PROFILE", 1)
    control = REGS.put("CTRL", "SEQ_EN", 1, control)
    link = None
    for cycle in range(12000):
        word = adc.step(lane.cdr.code, lane.adapt.live.vga, lane.adapt.live.ctle)
        transfer = Write(REGS.addr("CTRL"), control) if cycle == 4 else None
        out = lane.step_closed(word, transfer)
        if out.link_up and link is None:
            link = cycle
    assert link is not None and lane.seq.state == TRACK
    assert lane.cdr.lock
    assert (lane.seq.rollbacks, lane.seq.fallbacks) == (0, 0)


# =============================================================================
# Channel and ADC models
# =============================================================================
@pytest.mark.parametrize("loss_db", [25.0, 20.0, 15.0])
def test_r212_class_loss_at_its_nyquist(loss_db):
    channel = Channel(loss_db=loss_db, baud=RATE_BAUD[RATE_R212])
    assert channel.nyquist == 53.125e9
    assert channel.loss_curve_db(53.125e9) == pytest.approx(loss_db, abs=1e-12)
    assert channel.measured_loss_db() == pytest.approx(loss_db, abs=0.05)
    assert abs(channel.ctle(8, 53.125e9)) == pytest.approx(1.0, rel=1e-12)
    # the same line as at 53.125 GBd, shorter: its loss at 26.5625 GHz
    slow = Channel(loss_db=loss_db)
    ratio = slow.loss_curve_db(53.125e9) / slow.loss_curve_db(26.5625e9)
    assert channel.loss_curve_db(26.5625e9) == pytest.approx(loss_db / ratio)


def test_adc_applies_code_over_32_in_r212():
    channel = Channel(noise_rms=0.0, baud=RATE_BAUD[RATE_R212])
    steps = Adc(channel, FarTx("prbs31", seed=3), pi_code=0, rate=RATE_R212)
    fixed = Adc(channel, FarTx("prbs31", seed=3), phase=0.5, rate=RATE_R212)
    steps.step(16)
    steps.step(16)
    word = steps.step(16)
    fixed.step(0)
    fixed.step(0)
    assert len(word) == 320
    assert word.tolist() == fixed.step(0).tolist()
    assert steps.instants[1] - steps.instants[0] == 1.0
    assert steps.instants[0] == 640.5


def test_adc_rate_change_continues_the_stream():
    channel = Channel(noise_rms=0.0)
    adc = Adc(channel, FarTx("prbs31", seed=3))
    for _ in range(3):
        adc.step(0)
    adc.set_rate(RATE_R212)
    word = adc.step(0)
    assert len(word) == 320 and adc.instants[0] == 3 * 160
    assert adc.channel.baud == RATE_BAUD[RATE_R212]
    assert adc.channel.loss_db == channel.loss_db


def test_closed_r212_cold_start_on_the_15db_class():
    """Fast profile from reset in R212 on the 15 dB class at 53.125 GHz: the
    preset search must reach P2 and the lane link up."""
    channel = Channel(loss_db=15.0, noise_rms=NOISE_R212["dfe"],
                      baud=RATE_BAUD[RATE_R212])
    adc = Adc(channel, FarTx("prbs31", seed=21), phase=0.4, vga_code=32,
              ctle_code=8, seed=22, rate=RATE_R212)
    lane = ClosedLane(rate=RATE_R212, n_sym=RATE_SYMS[RATE_R212])
    control = REGS.put("CTRL", "PROFILE", 1)
    control = REGS.put("CTRL", "SEQ_EN", 1, control)
    link = None
    for cycle in range(16000):
        word = adc.step(lane.cdr.code, lane.adapt.live.vga, lane.adapt.live.ctle)
        transfer = Write(REGS.addr("CTRL"), control) if cycle == 4 else None
        if lane.step_closed(word, transfer).link_up and link is None:
            link = cycle
    assert lane.preset_index == 2
    assert link is not None and lane.seq.timeouts == 0
