# =============================================================================
# test_ref_closed.py : closed lane model on the channel and ADC models
# =============================================================================

from dataclasses import dataclass, replace

import numpy as np
import pytest

from nt_adc import Adc
from nt_fartx import FarTx
from nt_floatrx import operating_point
from nt_ref import (LAT_DFE_ERR, LAT_FFE, LAT_RXFE, MODE_DFE, MODE_MLSE,
                    N_ACT, N_TAPS, PRESETS, RESET_SET, CoefSet, Lane,
                    WordRecord, dfe_serial, rnd)
from nt_ref_closed import (A, AT_ERROR, AT_TERMS, AT_VGA_TERM, GROUP_MEMBERS,
                           H1, H2, LEVEL, N_COEF, REGS, RESTART_DISCARD,
                           VGA_INDEX, Adaptation,
                           ClosedLane, Registers, apply_steps, dfe_word,
                           restore_merge, word_signs, word_terms)
from nt_ref_mon import restore_merge as mon_restore
from nt_ref_seq import (CDR, FALLBACK, LOS, RESTORE, SIGDET, STAGE0, STAGE1,
                        TRACK, VGA, SeqControls)

SEED = 2201
TRACK_LIMIT = 12000


@dataclass
class Write:
    addr: int
    data: int
    strobe: int = 0xF
    write: bool = True
    error: int = 0


def bring_up_word():
    word = REGS.put("CTRL", "PROFILE", 1)
    return REGS.put("CTRL", "SEQ_EN", 1, word)


class Loop:
    """The model closing its own loop through the ADC model."""

    def __init__(self, ppm=0.0):
        channel, _, _ = operating_point("dfe", None)
        self.tx = FarTx(source="prbs31", seed=SEED)
        self.adc = Adc(channel, self.tx, ppm=ppm, phase=0.4, pi_code=0,
                       vga_code=32, ctle_code=0, seed=SEED + 1)
        self.lane = ClosedLane()
        self.states = []
        self.recorded = {0: 0, 1: 0}

    def run(self, cycles, writes=None, fault=None):
        writes = writes or {}
        lane = self.lane
        for _ in range(cycles):
            cycle = lane.cycle
            word = self.adc.step(lane.cdr.code, lane.adapt.live.vga,
                                 lane.adapt.live.ctle)
            if fault is not None:
                word = fault(word)
            out = lane.step_closed(word, writes.get(cycle))
            self.recorded[out.link_up] += bool(lane.adapt.directions)
            if not self.states or self.states[-1][1] != out.state:
                self.states.append((cycle, out.state))
        return out


@pytest.fixture(scope="module")
def tracking():
    loop = Loop()
    loop.run(TRACK_LIMIT, {4: Write(REGS.addr("CTRL"), bring_up_word())})
    return loop


# =============================================================================
# Loops off, the closed lane equals the open lane
# =============================================================================
def test_loops_off_match_open_lane():
    rng = np.random.default_rng(SEED)
    closed = ClosedLane()
    lane = Lane()
    words = 0
    for _ in range(300):
        adc = rng.integers(-100, 101, 160)
        out = closed.step_closed(adc)
        wanted = lane.step(adc=adc, live=RESET_SET)
        assert out.rx_valid == wanted.rx_valid
        if out.rx_valid:
            words += 1
            assert np.array_equal(out.rx_bits, wanted.rx_bits)
        assert out.pi_code == 0 and out.link_up == 0
    assert words > 250


# =============================================================================
# Bring-up and recovery
# =============================================================================
def test_cold_start_reaches_track(tracking):
    order = [state for _, state in tracking.states]
    assert order[-6:] == [SIGDET, VGA, CDR, STAGE0, STAGE1, TRACK]
    seq = tracking.lane.seq
    assert (seq.rollbacks, seq.fallbacks) == (0, 0)
    assert tracking.lane.cdr.lock and tracking.lane.sigdet.flag


def test_span_directions_recorded_only_with_the_link_up(tracking):
    """The sequencer's own link: no direction is left at the end of a cycle
    with o_link_up low, and tracking records some."""
    assert tracking.recorded[0] == 0
    assert tracking.recorded[1] > 0


def test_signal_loss_restores_into_vga(tracking):
    lane = tracking.lane
    tracking.run(600, fault=np.zeros_like)
    assert lane.seq.state == LOS
    assert lane.seq.controls(None).hold == 1
    held = lane.cdr.code
    tracking.run(100, fault=np.zeros_like)
    assert lane.cdr.code == held
    tracking.run(400)
    commands = [command for _, _, command, _ in lane.seq.events[-4:]]
    assert RESTORE in commands
    assert lane.seq.rollbacks == 1
    assert any(state == VGA for _, state in tracking.states[-4:])
    tracking.run(8000)
    assert lane.seq.state == TRACK


def test_cdr_timeout_loads_next_preset():
    loop = Loop(ppm=200.0)
    lane = loop.lane
    writes = {4: Write(REGS.addr("CTRL"), bring_up_word())}
    for _ in range(TRACK_LIMIT):
        loop.run(1, writes)
        if lane.seq.preset_load:
            break
    assert lane.seq.preset_load and lane.seq.state == SIGDET
    assert lane.seq.timeouts == 1 and lane.seq.rollbacks == 0
    loop.run(1)
    assert lane.preset_index == 1 and lane.preset_flag == 1
    assert lane.adapt.live == PRESETS[1] and lane.adapt.committed == PRESETS[1]
    assert lane.cdr.loop.integ == 0
    out = loop.run(1)
    assert (out.vga_code, out.ctle_code) == (PRESETS[1].vga, PRESETS[1].ctle)


# =============================================================================
# Visit rounds of the update engine
# =============================================================================
# 16-word windows with a dead zone of 16, so a term of 4 a word steps every
# allowed coefficient up from the first window, which closes in cycle 15.
ROUND_CONFIG = replace(Registers().config, adapt_win=0, dead_zone=1, trk_win=0,
                       trk_dz=0, main_en=0, freeze_taps=0, freeze_h1=0,
                       freeze_a=0, freeze_levels=0, freeze_vga=0,
                       freeze_h2=0)
ROUND_CONTROLS = SeqControls(adapt_en=1, stage=2, vga_en=1)
CLOSE = 15
ROUND_CYCLES = CLOSE + 40
ROUND_COMMIT = replace(RESET_SET, vga=20, h1=30)
# coefficient indices of each group in visit order, main tap c(1) held
VISIT_GROUPS = [[4 * g + i for i in range(4) if 4 * g + i != RESET_SET.main_pos]
                for g in range(6)]
VISIT_GROUPS += [list(range(N_TAPS, N_TAPS + 4)),
                 [N_TAPS + 4, N_TAPS + 5, VGA_INDEX, H2]]


def raised(groups):
    """The reset set with every allowed coefficient of the groups one LSB up."""
    indices = {index for group in groups for index in VISIT_GROUPS[group]}
    ffe = tuple(tap + (k in indices) for k, tap in enumerate(RESET_SET.ffe))
    level = tuple(value + (N_TAPS + 2 + q in indices)
                  for q, value in enumerate(RESET_SET.level))
    return replace(RESET_SET, ffe=ffe, level=level,
                   h1=RESET_SET.h1 + (N_TAPS in indices),
                   a=RESET_SET.a + (N_TAPS + 1 in indices),
                   vga=RESET_SET.vga + (VGA_INDEX in indices),
                   h2=RESET_SET.h2 + (H2 in indices))


def run_round(request=None, kind="commit", held=None, vga_term=16):
    """Terms of one window, then a bank request or a held cycle.

    Returns the live set at the end of each cycle and the settled flag in
    each cycle.
    """
    adapt = Adaptation()
    adapt.committed = ROUND_COMMIT
    terms = np.full(N_COEF, 4, dtype=np.int64)
    terms[VGA_INDEX] = vga_term
    lives, settled = [], []
    for cycle in range(ROUND_CYCLES):
        settled.append(adapt.vga_settled)
        controls = ROUND_CONTROLS
        if cycle == held:
            controls = replace(controls, hold=1)
        snap, commit = None, None
        if cycle == request:
            if kind == "commit":
                commit = ROUND_COMMIT
            else:
                snap = FALLBACK
        adapt.step(cycle, ROUND_CONFIG, controls, snap, commit, None,
                   terms if cycle <= CLOSE else None, 0, 0)
        lives.append(adapt.live)
    return lives, settled


def test_round_steps_group_by_group():
    lives, settled = run_round()
    assert lives[CLOSE + 1] == RESET_SET
    for group in range(8):
        assert lives[CLOSE + 2 + group] == raised(range(group + 1))
    assert lives[-1] == raised(range(8))
    assert not any(settled)

    _, settled = run_round(vga_term=0)
    assert settled.index(1) == CLOSE + 9


@pytest.mark.parametrize("kind", ["commit", "fallback"])
@pytest.mark.parametrize("offset", range(11))
def test_bank_request_ends_round(offset, kind):
    request = CLOSE + offset
    lives, _ = run_round(request, kind)
    stepped = range(min(max(offset - 2, 0), 8))
    assert lives[request - 1] == raised(stepped)
    assert all(live == ROUND_COMMIT for live in lives[request:])


@pytest.mark.parametrize("offset", range(1, 9))
def test_bank_request_leaves_vga_unsettled(offset):
    _, settled = run_round(CLOSE + offset, vga_term=0)
    assert not any(settled)


def test_held_visit_keeps_round():
    lives, settled = run_round(held=CLOSE + 4, vga_term=0)
    assert lives[-1] == replace(raised([0, 1, 2, 4, 5, 6, 7]), vga=RESET_SET.vga)
    assert settled.index(1) == CLOSE + 9


# =============================================================================
# Second DFE tap
# =============================================================================
SYMBOL = (-3, -1, 1, 3)


def serial_two_tap(y, coef, seed):
    """Serial DFE of the specification, written out symbol by symbol."""
    decisions, errors = [], []
    last, before = seed
    for sample in y.tolist():
        if coef.mode == MODE_DFE:
            feedback = coef.h1 * SYMBOL[last] + coef.h2 * SYMBOL[before]
        else:
            feedback = rnd(coef.a * coef.level[last], 8)
        decision = sum(2 * (sample - feedback) >= coef.level[k - 1]
                       + coef.level[k] for k in (1, 2, 3))
        error = sample - feedback - coef.level[decision]
        decisions.append(decision)
        errors.append(min(max(error, -2048), 2047))
        last, before = decision, last
    return decisions, errors


@pytest.mark.parametrize("case", range(8))
def test_two_tap_word_dfe_is_serial(case):
    rng = np.random.default_rng(SEED + case)
    y = rng.integers(-512, 512, N_ACT)
    coef = replace(CoefSet.random(rng, mode=case % 2),
                   h2=int(rng.integers(-512, 512)))
    if case < 4:
        # largest taps of both signs, F past 12 bits, levels near the rails
        sign = 1 if case < 2 else -1
        coef = replace(coef, h1=511 * sign, h2=200 * sign,
                       level=(-512, -170, 170, 511))
    seed = (int(rng.integers(0, 4)), int(rng.integers(0, 4)))
    decisions, errors = dfe_word(y, coef, seed)
    wanted = serial_two_tap(y, coef, seed)
    assert decisions.tolist() == wanted[0]
    assert errors.tolist() == wanted[1]


def test_h2_zero_is_one_tap():
    rng = np.random.default_rng(SEED + 20)
    for _ in range(20):
        y = rng.integers(-512, 512, N_ACT)
        coef = CoefSet.random(rng, mode=int(rng.integers(0, 2)))
        first = int(rng.integers(0, 4))
        decisions, errors = dfe_word(y, coef, (first, int(rng.integers(0, 4))))
        one_tap = dfe_serial(y, coef, first)
        assert decisions.tolist() == one_tap[0].tolist()
        assert errors.tolist() == one_tap[1].tolist()


def record_of(rng, mode, seed):
    y = rng.integers(-400, 400, N_ACT)
    coef = replace(CoefSet.random(rng, mode=mode),
                   h2=int(rng.integers(-100, 100)))
    decisions, errors = dfe_word(y, coef, seed)
    corrected = rng.integers(-128, 128, N_ACT)
    record = WordRecord(0, coef, corrected, corrected, y, decisions, errors,
                        seed)
    word_signs(record)
    return record


@pytest.mark.parametrize("mode", [MODE_DFE, MODE_MLSE])
def test_h1_and_h2_terms(mode):
    """Terms of the DFE taps by the word-term table, symbol by symbol."""
    rng = np.random.default_rng(SEED + 30 + mode)
    seed = (2, 1)
    record = record_of(rng, mode, seed)
    coef = record.coef
    history = list(seed[::-1]) + record.dfe.tolist()
    error_sign = lambda value: 1 if value >= 0 else -1      # noqa: E731
    regressor = lambda q: 1 if q >= 2 else -1               # noqa: E731
    h1 = h2 = 0
    for n in range(N_ACT):
        first, second, decision = history[n + 1], history[n], history[n + 2]
        if mode == MODE_DFE:
            h1 += error_sign(record.errors[n]) * regressor(first)
            h2 += error_sign(record.errors[n]) * regressor(second)
        elif n % 8 == 7:
            own = (record.y[n] - coef.h1 * SYMBOL[first]
                   - coef.h2 * SYMBOL[second] - coef.level[decision])
            h1 += 8 * error_sign(own) * regressor(first)
            h2 += 8 * error_sign(own) * regressor(second)
    terms = word_terms(record, np.ones(N_TAPS - 1, dtype=np.int64))
    assert (terms[H1], terms[H2]) == (h1, h2)
    assert terms[VGA_INDEX] == 0


def test_target_term_in_dfe_mode_keeps_one_tap_error():
    rng = np.random.default_rng(SEED + 40)
    record = record_of(rng, MODE_DFE, (3, 0))
    coef = record.coef
    history = [3] + record.dfe.tolist()
    total = 0
    for n in range(7, N_ACT, 8):
        first, decision = history[n], history[n + 1]
        own = (record.y[n] - rnd(coef.a * coef.level[first], 8)
               - coef.level[decision])
        total += 8 * (1 if own >= 0 else -1) * (1 if first >= 2 else -1)
    terms = word_terms(record, np.ones(N_TAPS - 1, dtype=np.int64))
    assert terms[A] == total


H2_CONFIG = replace(ROUND_CONFIG, freeze_h2=1)


def test_restore_takes_h2_by_its_freeze_bit():
    committed = replace(RESET_SET, h2=-40)
    lastgood = replace(RESET_SET, h2=25, h1=60)
    assert restore_merge(committed, lastgood, ROUND_CONFIG).h2 == 25
    merged = restore_merge(committed, lastgood, H2_CONFIG)
    assert merged.h2 == -40 and merged.h1 == 60
    assert mon_restore(committed, lastgood, 0, {"H2": 1}) == merged
    assert mon_restore(committed, lastgood, 0, {}).h2 == 25


def test_h2_steps_clamp_and_move():
    for value, index_set in ((511, "up"), (-512, "down")):
        live = replace(RESET_SET, h2=value)
        masks = ({H2}, set()) if index_set == "up" else (set(), {H2})
        stepped, moved = apply_steps(live, *masks, ROUND_CONFIG)
        assert stepped.h2 == value and not moved
    stepped, moved = apply_steps(RESET_SET, {H2}, set(), ROUND_CONFIG)
    assert stepped.h2 == 1 and moved
    stepped, moved = apply_steps(RESET_SET, {H2}, set(), H2_CONFIG)
    assert stepped == RESET_SET and not moved


def test_forced_step_takes_only_the_core_rules():
    """A forced request steps every unfrozen coefficient of its masks within
    the clamps, whatever the engine's own limits."""
    frozen = replace(ROUND_CONFIG, freeze_taps=1 << 5, freeze_levels=1,
                     main_en=1, cdr_en=1)
    live = replace(RESET_SET.with_main(1), ffe=tuple(
        511 if k == 7 else (-512 if k == 8 else v)
        for k, v in enumerate(RESET_SET.with_main(1).ffe)))
    up = {0, 2, 5, 6, 7, LEVEL + 3, H2}
    down = {8, LEVEL}
    stepped, moved = apply_steps(live, up, down, frozen)
    wanted = list(live.ffe)
    wanted[0] += 1
    wanted[2] += 1
    wanted[6] += 1
    assert stepped.ffe == tuple(wanted) and moved
    assert stepped.level == live.level and stepped.h2 == live.h2 + 1


def test_forced_h2_step_keeps_the_drain():
    live = replace(RESET_SET, h2=3)
    stepped, _ = apply_steps(live, {H2}, set(), ROUND_CONFIG, pending=True)
    assert stepped.h2 == 3
    stepped, _ = apply_steps(live, set(), {H2}, ROUND_CONFIG, pending=True)
    assert stepped.h2 == 2
    live = replace(RESET_SET, h2=-3)
    stepped, _ = apply_steps(live, set(), {H2}, ROUND_CONFIG, pending=True)
    assert stepped.h2 == -3
    stepped, _ = apply_steps(live, {H2}, set(), ROUND_CONFIG, pending=True)
    assert stepped.h2 == -2


def test_h2_allowed_like_h1():
    adapt = Adaptation()
    for stage, allowed in ((0, False), (1, True), (2, True)):
        controls = replace(ROUND_CONTROLS, stage=stage)
        for index in (H1, H2):
            assert adapt.allowed(index, RESET_SET, ROUND_CONFIG,
                                 controls) == allowed
    assert not adapt.allowed(H2, RESET_SET, H2_CONFIG, ROUND_CONTROLS)
    assert not adapt.allowed(H2, RESET_SET, ROUND_CONFIG,
                             replace(ROUND_CONTROLS, hold=1))
    assert not adapt.allowed(H2, RESET_SET, ROUND_CONFIG,
                             replace(ROUND_CONTROLS, adapt_en=0))


@pytest.mark.parametrize("h2", [-512, 511])
def test_guard_counts_unfrozen_h2_at_clamp(h2):
    config = replace(ROUND_CONFIG, freeze_taps=(1 << N_TAPS) - 1, freeze_h1=1,
                     freeze_a=1, freeze_levels=1, mse_limit=1000)
    adapt = Adaptation()
    adapt.previous_live = replace(RESET_SET, h2=h2)
    assert adapt.divergence(config, ROUND_CONTROLS, 501, 1)
    assert not adapt.divergence(config, ROUND_CONTROLS, 500, 1)
    assert not adapt.divergence(config, ROUND_CONTROLS, 501, 0)
    assert not adapt.divergence(replace(config, freeze_h2=1), ROUND_CONTROLS,
                                501, 1)
    adapt.previous_live = replace(RESET_SET, h2=h2 - (1 if h2 > 0 else -1))
    assert not adapt.divergence(config, ROUND_CONTROLS, 501, 1)


def test_h2_step_restarts_window():
    """A window whose only move is h2 restarts at the step of group 7."""
    config = replace(ROUND_CONFIG, freeze_taps=(1 << N_TAPS) - 1, freeze_h1=1,
                     freeze_a=1, freeze_levels=1, freeze_vga=1)
    adapt = Adaptation()
    terms = np.zeros(N_COEF, dtype=np.int64)
    terms[H2] = 4
    for cycle in range(CLOSE + 12):
        adapt.step(cycle, config, ROUND_CONTROLS, None, None, None,
                   terms, 0, 0)
        if cycle == CLOSE + 9:
            assert adapt.live.h2 == 1 and adapt.count == 0
            assert adapt.discard_until == cycle + RESTART_DISCARD
    assert RESTART_DISCARD == AT_TERMS + 1 == 18


def test_pipeline_positions_from_detector_depths():
    assert AT_ERROR == LAT_RXFE + LAT_FFE + LAT_DFE_ERR == 14
    assert AT_TERMS == 17 and AT_VGA_TERM == 5


def test_closed_lane_carries_the_seed_pair():
    lane = ClosedLane()
    rng = np.random.default_rng(SEED + 50)
    coef = replace(RESET_SET, h2=37)
    for index in range(3):
        lane.receive(index, rng.integers(-100, 100, N_ACT), coef)
    records = [lane.records[index] for index in range(3)]
    for before, after in zip(records, records[1:]):
        assert after.seed == (int(before.dfe[-1]), int(before.dfe[-2]))
        wanted = serial_two_tap(after.y, coef, after.seed)
        assert after.dfe.tolist() == wanted[0]
    assert records[0].seed == (0, 0)


# =============================================================================
# Pending switch to MLSE mode while h2 drains
# =============================================================================
def drain_run(committed, config=ROUND_CONFIG, cycles=CLOSE + 140, term=4,
              transfer_term=None, adapt=None):
    """A commit of a set in cycle 0, then windows of constant terms.

    transfer_term, if given, is the term of T = c(m + 3). Returns the
    adaptation and the live set at the end of each cycle.
    """
    adapt = Adaptation() if adapt is None else adapt
    terms = np.full(N_COEF, term, dtype=np.int64)
    terms[VGA_INDEX] = 0
    if transfer_term is not None:
        terms[committed.main_pos + 3] = transfer_term
    lives = []
    for cycle in range(cycles):
        commit = committed if cycle == 0 else None
        adapt.step(cycle, config, ROUND_CONTROLS, None, commit, None,
                   terms if cycle > RESTART_DISCARD else None, 0, 0)
        lives.append(adapt.live)
    return adapt, lives


def test_mlse_set_with_h2_drains_in_dfe_mode():
    committed = replace(RESET_SET, mode=MODE_MLSE, h2=2)
    config = replace(ROUND_CONFIG, freeze_taps=(1 << N_TAPS) - 1, freeze_h1=1,
                     freeze_a=1, freeze_levels=1, freeze_vga=1)
    adapt, lives = drain_run(committed, config)
    assert lives[0] == replace(committed, mode=MODE_DFE)
    assert adapt.committed == committed

    # one LSB toward zero per window against a term that would raise h2,
    # and MLSE mode from the step that reaches zero
    changes = [(cycle, live.h2, live.mode) for cycle, live in enumerate(lives)
               if cycle and live != lives[cycle - 1]]
    assert [(h2, mode) for _, h2, mode in changes] == [
        (1, MODE_DFE), (0, MODE_MLSE), (1, MODE_MLSE)]
    assert not adapt.switching

    # the first window after the commit closes 16 words after its first term
    first = RESTART_DISCARD + 1 + 15
    assert changes[0][0] == first + 9

    # once in MLSE mode h2 follows its own terms again
    assert lives[-1].h2 > 0 and lives[-1].mode == MODE_MLSE


def test_drain_held_while_h2_frozen_and_ended_by_a_dfe_set():
    committed = replace(RESET_SET, mode=MODE_MLSE, h2=-3)
    adapt, lives = drain_run(committed, H2_CONFIG)
    assert all(live.mode == MODE_DFE and live.h2 == -3 for live in lives)
    assert adapt.switching
    adapt.step(len(lives), H2_CONFIG, ROUND_CONTROLS, None, RESET_SET, None,
               None, 0, 0)
    assert adapt.live == RESET_SET and not adapt.switching
    adapt.step(len(lives) + 1, H2_CONFIG, ROUND_CONTROLS, None,
               replace(committed, h2=0), None, None, 0, 0)
    assert adapt.live.mode == MODE_MLSE and not adapt.switching


def drain_changes(lives):
    return [(cycle, live.h2, live.mode) for cycle, live in enumerate(lives)
            if cycle and live.h2 != lives[cycle - 1].h2]


def drain_requests(adapt):
    """Requests of h2 at the visits of a pending switch, in order."""
    requests = []
    decide = adapt.drain_direction

    def recorded(*arguments):
        requests.append(decide(*arguments))
        return requests[-1]

    adapt.drain_direction = recorded
    return requests


def test_drain_waits_while_t_is_due():
    """D is 16 words x DEAD_ZONE 1. T's sum of 64 is due on every window,
    so h2 waits on every other window while the other coefficients step and
    restart the window. A sum of exactly 16 is not due, and h2 drains one
    LSB per window."""
    committed = replace(RESET_SET, mode=MODE_MLSE, h2=2)
    adapt = Adaptation()
    requests = drain_requests(adapt)
    adapt, lives = drain_run(committed, transfer_term=4, cycles=CLOSE + 300,
                             adapt=adapt)
    assert requests == [0, -1, 0, -1] and adapt.drain_waits == 2
    assert [(h2, mode) for _, h2, mode in drain_changes(lives)][:2] == [
        (1, MODE_DFE), (0, MODE_MLSE)]
    assert not adapt.switching and not adapt.drain_wait
    taps = [live.ffe for live in lives]
    assert len(set(taps)) > 3

    adapt = Adaptation()
    requests = drain_requests(adapt)
    adapt, lives = drain_run(committed, transfer_term=1, adapt=adapt)
    first = RESTART_DISCARD + 1 + 15
    changes = drain_changes(lives)
    assert changes[:2] == [(first + 9, 1, MODE_DFE),
                           (changes[1][0], 0, MODE_MLSE)]
    assert requests == [-1, -1]
    assert not adapt.switching and adapt.drain_waits == 0


def test_drain_never_waits_twice_in_a_row():
    """A wait sets the flag and the next visit steps h2 whatever T's sum. A
    visit that steps clears it, so a due T holds h2 again at the visit after
    a step."""
    adapt = Adaptation()
    adapt.switching = True
    live = span_live(3, h2=5)
    due, idle = sums_of({6: 1000}), sums_of({6: 0})
    seen = []
    for sums in (due, due, due, idle, due, due, idle, idle, due):
        seen.append((visit(adapt, H2, sums, live), adapt.drain_wait))
    assert seen == [(0, True), (-1, False), (0, True), (-1, False),
                    (0, True), (-1, False), (-1, False), (-1, False),
                    (0, True)]
    assert adapt.drain_waits == 4


@pytest.mark.parametrize("snap", [None, RESTORE, FALLBACK])
def test_drain_wait_cleared_by_a_bank_change(snap):
    """A commit, restore or fallback that enters a new switch clears the
    flag, so T holds the first visit of the new drain."""
    adapt = Adaptation()
    adapt.committed = adapt.lastgood = replace(RESET_SET, mode=MODE_MLSE,
                                               h2=4)
    adapt.live = replace(adapt.committed, mode=MODE_DFE)
    adapt.switching = adapt.drain_wait = True
    commit = adapt.committed if snap is None else None
    adapt.step(0, ROUND_CONFIG, ROUND_CONTROLS, snap, commit, None, None, 0,
               0)
    assert adapt.switching and not adapt.drain_wait
    transfer = adapt.live.main_pos + 3
    assert visit(adapt, H2, sums_of({transfer: 1000}), adapt.live) == 0


def test_drain_wait_cleared_without_a_switch():
    """The flag clears in a cycle with no switch pending, and a visit that
    ends the drain clears it."""
    adapt = Adaptation()
    adapt.drain_wait = True
    adapt.step(0, ROUND_CONFIG, ROUND_CONTROLS, None, None, None, None, 0, 0)
    assert not adapt.drain_wait

    committed = replace(RESET_SET, mode=MODE_MLSE, h2=1)
    adapt = Adaptation()
    requests = drain_requests(adapt)
    adapt, lives = drain_run(committed, transfer_term=4, adapt=adapt)
    assert requests[:2] == [0, -1] and adapt.drain_waits == 1
    assert not adapt.switching and not adapt.drain_wait
    assert lives[-1].mode == MODE_MLSE


def test_drain_steps_when_t_is_frozen():
    committed = replace(RESET_SET, mode=MODE_MLSE, h2=-2)
    config = replace(ROUND_CONFIG,
                     freeze_taps=1 << (committed.main_pos + 3))
    adapt, lives = drain_run(committed, config, transfer_term=4)
    assert [(h2, mode) for _, h2, mode in drain_changes(lives)][:2] == [
        (-1, MODE_DFE), (0, MODE_MLSE)]
    assert not adapt.switching


def test_restore_and_fallback_enter_the_switch():
    adapt = Adaptation()
    committed = replace(RESET_SET, mode=MODE_MLSE, h2=0)
    adapt.step(0, ROUND_CONFIG, ROUND_CONTROLS, None, committed, None, None,
               0, 0)
    assert adapt.live.mode == MODE_MLSE and not adapt.switching
    adapt.lastgood = replace(committed, h2=5)
    adapt.step(2, ROUND_CONFIG, ROUND_CONTROLS, RESTORE, None, None, None, 0, 0)
    assert adapt.live.mode == MODE_DFE and adapt.live.h2 == 5
    assert adapt.switching
    adapt.committed = replace(committed, h2=-7)
    adapt.step(4, ROUND_CONFIG, ROUND_CONTROLS, FALLBACK, None, None, None, 0,
               0)
    assert adapt.live == replace(committed, h2=-7, mode=MODE_DFE)
    assert adapt.switching


# =============================================================================
# DFE span
# =============================================================================
# DEAD_ZONE 4, TRK_WIN 2, TRK_DZ 1: the bound is 4 x 2^4 = 64 in stage 1,
# 4 x 2^6 = 256 in stage 2 with the link up and the rule active, and
# 2 x 2^6 = 128 in stage 2 with the link down (manual adaptation) or the
# rule inactive.
SPAN_CONFIG = replace(ROUND_CONFIG, dead_zone=4, trk_win=2, trk_dz=1)
ACQUIRE = replace(ROUND_CONTROLS, stage=1)
TRACK_GEAR = replace(ROUND_CONTROLS, link_up=1)
MANUAL = ROUND_CONTROLS
SPAN_BOUND = {ACQUIRE: 64, TRACK_GEAR: 256, MANUAL: 128}


def span_live(main_pos=3, transfer=0, mode=MODE_DFE, h2=0):
    """Set with c(m) = 160, T = c(m + 3) = transfer and every other tap 0."""
    live = RESET_SET.with_main(main_pos, 160)
    taps = list(live.ffe)
    if main_pos + 3 < N_TAPS:
        taps[main_pos + 3] = transfer
    return replace(live, ffe=tuple(taps), mode=mode, h2=h2)


def visit(adapt, index, sums, live, config=SPAN_CONFIG, controls=TRACK_GEAR):
    """Request of one coefficient at the visit of its group: +1, -1 or 0."""
    group = next(g for g, members in enumerate(GROUP_MEMBERS)
                 if index in members)
    up, down, _ = adapt.decide(group, sums, live, config, controls)
    return int(index in up) - int(index in down)


def sums_of(values):
    sums = np.zeros(N_COEF, dtype=np.int64)
    for index, value in values.items():
        sums[index] = value
    return sums


def transfer_step(transfer, total, controls=TRACK_GEAR, config=SPAN_CONFIG,
                  **options):
    live = span_live(transfer=transfer, **options)
    return visit(Adaptation(), 6, sums_of({6: total}), live, config=config,
                 controls=controls)


@pytest.mark.parametrize("controls", [ACQUIRE, TRACK_GEAR, MANUAL])
def test_span_transfer_bounds(controls):
    """A' = -A for T > 0 and A for T < 0: toward zero for A' >= -2D, held
    for -4D <= A' < -2D, away from zero below -4D, with D of the gear and
    link in force."""
    bound = SPAN_BOUND[controls]
    for transfer, toward in ((5, -1), (-5, 1)):
        for pulled, wanted in ((0, toward), (bound, toward),
                               (-2 * bound, toward), (-2 * bound - 1, 0),
                               (-4 * bound, 0), (-4 * bound - 1, -toward)):
            total = pulled * toward
            assert transfer_step(transfer, total, controls) == wanted, (
                transfer, pulled)


@pytest.mark.parametrize("controls", [ACQUIRE, TRACK_GEAR, MANUAL])
def test_span_transfer_zero_steps_beyond_four_times_the_bound(controls):
    """T = 0 holds up to |A| = 4D, where its own sum would step it."""
    bound = SPAN_BOUND[controls]
    for total, wanted in ((bound + 1, 0), (-bound - 1, 0), (4 * bound, 0),
                          (-4 * bound, 0), (4 * bound + 1, 1),
                          (-4 * bound - 1, -1)):
        assert transfer_step(0, total, controls) == wanted, total


@pytest.mark.parametrize("controls", [ACQUIRE, TRACK_GEAR, MANUAL])
def test_span_transfer_off_with_h2_frozen(controls):
    """With h2 frozen T steps by its own sum against D."""
    bound = SPAN_BOUND[controls]
    frozen = replace(SPAN_CONFIG, freeze_h2=1)
    for transfer, total, wanted in ((5, 0, 0), (5, bound, 0),
                                    (5, bound + 1, 1), (-5, -bound - 1, -1),
                                    (-5, 2 * bound, 1), (0, bound + 1, 1),
                                    (0, -bound - 1, -1), (0, bound, 0)):
        assert transfer_step(transfer, total, controls,
                             config=frozen) == wanted, (transfer, total)


def test_span_transfer_off_in_stage_0():
    """h2 is not allowed in stage 0, so T's request before the allowed
    mask is that of its own sum. T is not allowed there either."""
    adapt = Adaptation()
    live = span_live(transfer=5)
    stage0 = replace(MANUAL, stage=0)
    bound = 64
    for total, wanted in ((0, 0), (bound + 1, 1), (-bound - 1, -1)):
        own = 1 if total > bound else (-1 if total < -bound else 0)
        request = adapt.span_direction(
            6, own, sums_of({6: total}), bound, live, SPAN_CONFIG, stage0,
            {5: "h1", 6: "h2"}, 6)
        assert request == wanted, total
    assert visit(adapt, 6, sums_of({6: 0}), live, controls=stage0) == 0
    assert visit(adapt, 6, sums_of({6: 0}), live, controls=MANUAL) == -1


def test_span_transfer_needs_t_allowed():
    """A frozen T holds, and in stage 0 T is not allowed."""
    frozen = replace(SPAN_CONFIG, freeze_taps=1 << 6)
    live = span_live(transfer=5)
    assert visit(Adaptation(), 6, sums_of({6: 0}), live,
                 config=frozen) == 0
    stage0 = replace(TRACK_GEAR, stage=0)
    assert visit(Adaptation(), 6, sums_of({6: 0}), live,
                 controls=stage0) == 0


@pytest.mark.parametrize("main_pos", [0, 3, 7])
def test_span_taps_follow_the_main_position(main_pos):
    """T is c(m + 3) and the pair part holds c(m + 2) against h1 and
    c(m + 3) against h2. c(m + 1) and c(m + 4) step by their own sums."""
    live = span_live(main_pos)
    due = 2 * SPAN_BOUND[TRACK_GEAR]
    sums = sums_of({main_pos + j: -due for j in (1, 2, 3, 4)})
    sums[H1], sums[H2] = due, due
    steps = [visit(Adaptation(), main_pos + j, sums, live)
             for j in (1, 2, 3, 4)]
    assert steps == [-1, 0, 0, -1]

    transferred = span_live(main_pos, transfer=-3)
    assert [visit(Adaptation(), main_pos + j, sums_of({}), transferred)
            for j in (2, 3, 4)] == [0, 1, 0]


# partner sums (h1, h2), then c(m + 2) and c(m + 3) due down and due up
SPAN_PAIR_CASES = [
    ((257, 0), (0, -1), (1, 1)),
    ((0, 257), (-1, 0), (1, 1)),
    ((-257, 0), (-1, -1), (0, 1)),
    ((0, -257), (-1, -1), (1, 0)),
    ((256, -256), (-1, -1), (1, 1)),
    ((-257, 257), (-1, 0), (0, 1)),
]


@pytest.mark.parametrize("partners, down, up", SPAN_PAIR_CASES)
def test_span_pair_against_a_due_partner(partners, down, up):
    """With the link up a span tap is not lowered while its partner is due
    up and not raised while it is due down, the partner due beyond
    D = 256. T's sum of 4D + 1 in magnitude steps it from zero."""
    h1, h2 = partners
    live = span_live()
    for direction, wanted in ((-1, down), (1, up)):
        sums = sums_of({5: direction * 300, 6: direction * 1025,
                        H1: h1, H2: h2})
        steps = tuple(visit(Adaptation(), tap, sums, live) for tap in (5, 6))
        assert steps == wanted, direction


@pytest.mark.parametrize("controls", [ACQUIRE, MANUAL])
def test_span_pair_only_with_the_link_up(controls):
    """In stage 1 and in manual adaptation the span taps fall with their
    partners due up."""
    live = span_live()
    due = SPAN_BOUND[controls] + 1
    sums = sums_of({5: -due, 6: -4 * due, H1: due, H2: due})
    assert [visit(Adaptation(), tap, sums, live, controls=controls)
            for tap in (5, 6)] == [-1, -1]


def test_span_pair_partner_frozen():
    """A frozen partner is not allowed, so it holds no span tap. With h2
    frozen T steps by its own sum."""
    live = span_live()
    sums = sums_of({5: -300, 6: -1025, H1: 300, H2: 300})
    for config, wanted in (
            (replace(SPAN_CONFIG, freeze_h1=1), [-1, 0]),
            (replace(SPAN_CONFIG, freeze_h2=1), [0, -1]),
            (replace(SPAN_CONFIG, freeze_h1=1, freeze_h2=1), [-1, -1])):
        assert [visit(Adaptation(), tap, sums, live, config=config)
                for tap in (5, 6)] == wanted


def test_span_pair_acts_on_the_transfer():
    """T = 5 is requested toward zero, which h2 due up withholds."""
    live = span_live(transfer=5)
    assert visit(Adaptation(), 6, sums_of({H2: 300}), live) == 0
    assert visit(Adaptation(), 6, sums_of({H2: -300}), live) == -1
    assert visit(Adaptation(), 6, sums_of({H2: 300}), live,
                 controls=MANUAL) == -1


def test_span_holds_no_dfe_tap_by_the_pair():
    live = span_live()
    sums = sums_of({5: 300, 6: 300, H1: 300, H2: -300})
    assert visit(Adaptation(), H1, sums, live) == 1
    assert visit(Adaptation(), H2, sums, live) == -1


def reversal_pair(index, second, live=None, first=300, config=SPAN_CONFIG,
                  controls=TRACK_GEAR):
    """Request of a second visit after a first one that was due up."""
    live = span_live() if live is None else live
    adapt = Adaptation()
    visit(adapt, index, sums_of({index: first}), live, config=config,
          controls=controls)
    return visit(adapt, index, sums_of({index: second}), live, config=config,
                 controls=controls)


@pytest.mark.parametrize("index", [5, H1, A, LEVEL + 1])
def test_span_reversal_needs_four_times_the_bound(index):
    """After a request up, a request down needs |A| > 4D = 1024."""
    assert reversal_pair(index, -1024) == 0
    assert reversal_pair(index, -1025) == -1
    assert reversal_pair(index, 300) == 1


def test_span_reversal_of_ffe_taps_at_every_position():
    config = replace(SPAN_CONFIG, main_en=1)
    for index in (0, 2, 3, 4, 7, 12, 23):
        assert reversal_pair(index, -300, config=config) == 0, index


def test_span_reversal_records_the_allowed_request():
    """A frozen coefficient records nothing, and a dropped request leaves the
    recorded direction."""
    adapt = Adaptation()
    live = span_live()
    frozen = replace(SPAN_CONFIG, freeze_h1=1)
    visit(adapt, H1, sums_of({H1: 300}), live, config=frozen)
    assert H1 not in adapt.directions
    visit(adapt, H1, sums_of({H1: 300}), live)
    assert visit(adapt, H1, sums_of({H1: -300}), live) == 0
    assert adapt.directions[H1] == 1


def test_span_reversal_not_for_t_and_vga():
    adapt = Adaptation()
    live = span_live(transfer=0)
    controls = replace(TRACK_GEAR, vga_en=1)
    visit(adapt, 6, sums_of({6: 1025, VGA_INDEX: 300}), live,
          controls=controls)
    assert adapt.directions == {}
    assert visit(adapt, 6, sums_of({6: -1025}), live,
                 controls=controls) == -1


@pytest.mark.parametrize("controls", [ACQUIRE, MANUAL])
def test_span_reversal_only_with_the_link_up(controls):
    """Stage 1 and manual adaptation record no direction and reverse on a
    sum just past D."""
    adapt = Adaptation()
    live = span_live()
    bound = SPAN_BOUND[controls]
    for index in (H1, 5):
        visit(adapt, index, sums_of({index: 300}), live, controls=controls)
        assert adapt.directions == {}
        assert visit(adapt, index, sums_of({index: -bound - 1}), live,
                     controls=controls) == -1
    assert reversal_pair(H1, -bound - 1, controls=controls) == -1


@pytest.mark.parametrize("mode, switching", [(MODE_MLSE, False),
                                             (MODE_DFE, True)])
def test_span_rule_off_in_mlse_mode_and_drain(mode, switching):
    """Every part off with the link up, and the tracking bound is TRK_DZ's
    128."""
    adapt = Adaptation()
    adapt.switching = switching
    live = span_live(transfer=5, mode=mode, h2=3 if switching else 0)
    assert visit(adapt, 6, sums_of({6: 129}), live) == 1
    assert visit(adapt, 6, sums_of({6: 128}), live) == 0
    assert visit(adapt, 5, sums_of({5: -300, H1: 300}), live) == -1
    visit(adapt, H1, sums_of({H1: 300}), live)
    assert adapt.directions == {}
    assert visit(adapt, H1, sums_of({H1: -300}), live) == -1


def drain_visit(sums, h2, config=SPAN_CONFIG, controls=TRACK_GEAR,
                main_pos=3):
    adapt = Adaptation()
    adapt.switching = True
    return visit(adapt, H2, sums, span_live(main_pos, h2=h2), config=config,
                 controls=controls)


@pytest.mark.parametrize("controls", [ACQUIRE, TRACK_GEAR, MANUAL])
def test_drain_request_against_t(controls):
    """The plain bound of the gear in force counts, since the DFE span rule
    is off during the drain: 64 in stage 1 and 128 in stage 2 whatever the
    link. h2's own sum plays no part."""
    bound = SPAN_BOUND[MANUAL if controls == TRACK_GEAR else controls]
    for h2, toward in ((3, -1), (-3, 1), (1, -1), (-1, 1)):
        for total, wanted in ((0, toward), (bound, toward), (-bound, toward),
                              (bound + 1, 0), (-bound - 1, 0),
                              (5 * bound, 0)):
            sums = sums_of({6: total, H2: -toward * 5 * bound})
            assert drain_visit(sums, h2, controls=controls) == wanted, (
                h2, total)


def test_drain_request_with_t_not_allowed():
    """A frozen T is not allowed, so h2 steps whatever T's sum. In stage 0
    neither is allowed and h2 holds."""
    sums = sums_of({6: 1000})
    frozen = replace(SPAN_CONFIG, freeze_taps=1 << 6)
    assert drain_visit(sums, 3, config=frozen) == -1
    assert drain_visit(sums, -3, config=frozen) == 1
    assert drain_visit(sums, 3, config=replace(SPAN_CONFIG,
                                               freeze_taps=1 << 5)) == 0
    assert drain_visit(sums, 3, controls=replace(TRACK_GEAR, stage=0)) == 0
    assert drain_visit(sums, 3, controls=replace(TRACK_GEAR, hold=1)) == 0


@pytest.mark.parametrize("main_pos", [0, 7, 21])
def test_drain_request_follows_the_main_position(main_pos):
    """T is c(m + 3), and past c(23) there is none, so h2 steps."""
    transfer = main_pos + 3
    for index in range(N_TAPS):
        wanted = 0 if index == transfer else -1
        config = replace(SPAN_CONFIG, main_en=1)
        assert drain_visit(sums_of({index: 1000}), 2, config=config,
                           main_pos=main_pos) == wanted, index
    assert drain_visit(sums_of({N_TAPS - 1: 1000}), 2,
                       main_pos=22) == -1


def test_span_dead_zone_of_the_tracking_gear():
    """DEAD_ZONE in both gears with the link up and the rule active, the
    plain tracking gear with the link down."""
    live = span_live()
    assert visit(Adaptation(), 4, sums_of({4: 256}), live) == 0
    assert visit(Adaptation(), 4, sums_of({4: 257}), live) == 1
    assert visit(Adaptation(), 4, sums_of({4: 128}), live,
                 controls=MANUAL) == 0
    assert visit(Adaptation(), 4, sums_of({4: 129}), live,
                 controls=MANUAL) == 1
    assert visit(Adaptation(), 4, sums_of({4: 65}), live,
                 controls=ACQUIRE) == 1


def span_cycles(adapt, cycles, controls=TRACK_GEAR, config=SPAN_CONFIG,
                commit=None, start=0):
    for cycle in range(start, start + cycles):
        adapt.step(cycle, config, controls, None,
                   commit if cycle == start else None, None, None, 0, 0)


def recorded_adapt():
    adapt = Adaptation()
    adapt.live = span_live()
    visit(adapt, H1, sums_of({H1: 300}), adapt.live)
    visit(adapt, 5, sums_of({5: -300}), adapt.live)
    assert adapt.directions == {H1: 1, 5: -1}
    return adapt


def test_span_directions_held_with_the_link_up():
    adapt = recorded_adapt()
    span_cycles(adapt, 20)
    assert adapt.directions == {H1: 1, 5: -1}


def test_span_directions_cleared_by_a_bank_request():
    adapt = recorded_adapt()
    span_cycles(adapt, 1, commit=span_live())
    assert adapt.directions == {}
    assert visit(adapt, H1, sums_of({H1: -300}), adapt.live) == -1


def test_span_directions_cleared_when_the_link_falls():
    """One cycle with the link down clears them, in stage 2 as in the
    other stages."""
    for controls in (MANUAL, ACQUIRE, replace(MANUAL, stage=0),
                     replace(MANUAL, hold=1, adapt_en=0)):
        adapt = recorded_adapt()
        span_cycles(adapt, 3)
        span_cycles(adapt, 1, controls=controls, start=3)
        assert adapt.directions == {}, controls
        span_cycles(adapt, 1, start=4)
        assert visit(adapt, H1, sums_of({H1: -300}), adapt.live) == -1


def test_span_directions_cleared_with_the_rule_inactive():
    adapt = recorded_adapt()
    adapt.live = replace(adapt.live, mode=MODE_MLSE)
    span_cycles(adapt, 1)
    assert adapt.directions == {}
    adapt = recorded_adapt()
    adapt.switching = True
    adapt.live = replace(adapt.live, h2=2)
    span_cycles(adapt, 1)
    assert adapt.directions == {}


def test_span_directions_kept_while_the_loops_do_not_run():
    adapt = recorded_adapt()
    span_cycles(adapt, 5, controls=replace(TRACK_GEAR, adapt_en=0))
    assert adapt.directions == {H1: 1, 5: -1}


@pytest.mark.parametrize("main_pos", [21, 22, 23])
def test_span_ends_at_the_last_tap(main_pos):
    """Past c(23) the span has no tap, and h1 and a, whose indices follow
    the taps, keep their own steps. MAIN_POS holds 0 to 7, so only the
    model meets these positions."""
    adapt = Adaptation()
    live = span_live(main_pos)
    sums = np.zeros(N_COEF, dtype=np.int64)
    sums[20:N_TAPS] = -300
    sums[H1], sums[A], sums[H2] = -300, 300, 300
    taps_up, taps_down, _ = adapt.decide(5, sums, live, SPAN_CONFIG, TRACK_GEAR)
    up, down, _ = adapt.decide(6, sums, live, SPAN_CONFIG, TRACK_GEAR)
    assert H1 in down and A in up
    held = {main_pos + 3}
    expected = {k for k in range(20, N_TAPS)
                if k != main_pos and k not in held}
    assert taps_down == expected and not taps_up


def span_round(live, terms, config=ROUND_CONFIG, cycles=CLOSE + 12,
               controls=replace(ROUND_CONTROLS, link_up=1)):
    """One window of constant terms from live and its visit round."""
    adapt = Adaptation()
    adapt.live = live
    for cycle in range(cycles):
        adapt.step(cycle, config, controls, None, None, None,
                   terms if cycle <= CLOSE else None, 0, 0)
    return adapt


def test_span_round_steps_the_bank():
    """A window in which every tap is due down and h1 and h2 due up, from
    the reset set (m = 1, T = c(4) = -57). With the link up c(3) holds
    against h1, T holds with A' = -4D, c(1) holds as the main tap and every
    other tap falls. With the link down c(3) falls as well and no direction
    is recorded. In MLSE mode every tap but c(1) falls."""
    terms = np.zeros(N_COEF, dtype=np.int64)
    terms[:N_TAPS] = -4
    terms[H1], terms[H2] = 4, 4
    config = replace(ROUND_CONFIG, freeze_a=1, freeze_levels=1,
                     freeze_vga=1)
    change = [-1] * N_TAPS
    change[1], change[3], change[4] = 0, 0, 0
    adapt = span_round(RESET_SET, terms, config)
    assert adapt.live.ffe == tuple(tap + step for tap, step
                                   in zip(RESET_SET.ffe, change))
    assert (adapt.live.h1, adapt.live.h2) == (RESET_SET.h1 + 1,
                                              RESET_SET.h2 + 1)
    recorded = {k: -1 for k in range(N_TAPS) if k not in (1, 3, 4)}
    recorded.update({H1: 1, H2: 1})
    assert adapt.directions == recorded

    change[3] = -1
    adapt = span_round(RESET_SET, terms, config, controls=ROUND_CONTROLS)
    assert adapt.live.ffe == tuple(tap + step for tap, step
                                   in zip(RESET_SET.ffe, change))
    assert adapt.directions == {}

    mlse = replace(RESET_SET, mode=MODE_MLSE)
    adapt = span_round(mlse, terms, config)
    assert adapt.live.ffe == tuple(tap - (k != 1)
                                   for k, tap in enumerate(RESET_SET.ffe))
    assert (adapt.live.h1, adapt.live.h2) == (RESET_SET.h1 + 1,
                                              RESET_SET.h2 + 1)
    assert adapt.directions == {}


def test_adapt_freeze_resets_clear():
    """h2 adapts from reset in the closed lane."""
    config = Registers().config
    assert (config.freeze_h2, config.freeze_h1) == (0, 0)
    assert config.freeze_taps == 0
    assert Adaptation().allowed(H2, RESET_SET, config,
                                replace(ROUND_CONTROLS, stage=1))
