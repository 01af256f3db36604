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
                    N_SYM, N_TAPS, PRESETS, RESET_SET, CoefSet, Lane,
                    WordRecord, dfe_serial, rnd)
from nt_ref_closed import (A, AT_ERROR, AT_TERMS, AT_VGA_TERM, H1, H2, N_COEF,
                           REGS, RESTART_DISCARD, VGA_INDEX, Adaptation,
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
    y = rng.integers(-512, 512, N_SYM)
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
        y = rng.integers(-512, 512, N_SYM)
        coef = CoefSet.random(rng, mode=int(rng.integers(0, 2)))
        first = int(rng.integers(0, 4))
        decisions, errors = dfe_word(y, coef, (first, int(rng.integers(0, 4))))
        one_tap = dfe_serial(y, coef, first)
        assert decisions.tolist() == one_tap[0].tolist()
        assert errors.tolist() == one_tap[1].tolist()


def record_of(rng, mode, seed):
    y = rng.integers(-400, 400, N_SYM)
    coef = replace(CoefSet.random(rng, mode=mode),
                   h2=int(rng.integers(-100, 100)))
    decisions, errors = dfe_word(y, coef, seed)
    corrected = rng.integers(-128, 128, N_SYM)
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
    for n in range(N_SYM):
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
    for n in range(7, N_SYM, 8):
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
        lane.receive(index, rng.integers(-100, 100, N_SYM), coef)
    records = [lane.records[index] for index in range(3)]
    for before, after in zip(records, records[1:]):
        assert after.seed == (int(before.dfe[-1]), int(before.dfe[-2]))
        wanted = serial_two_tap(after.y, coef, after.seed)
        assert after.dfe.tolist() == wanted[0]
    assert records[0].seed == (0, 0)


# =============================================================================
# Pending switch to MLSE mode while h2 drains
# =============================================================================
def drain_run(committed, config=ROUND_CONFIG, cycles=CLOSE + 140, term=4):
    """A commit of a set in cycle 0, then windows of constant terms.

    Returns the live set at the end of each cycle.
    """
    adapt = Adaptation()
    terms = np.full(N_COEF, term, dtype=np.int64)
    terms[VGA_INDEX] = 0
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
# Acquisition bound 4 x 2^4 = 64 and tracking bound 2 x 2^6 = 128, so a sum
# of 100 is due in the acquisition gear only.
SPAN_CONFIG = replace(ROUND_CONFIG, dead_zone=4, trk_win=2, trk_dz=1)
ACQUIRE = replace(ROUND_CONTROLS, stage=1)
DUE = 200
INSIDE = 30


def span_visit(wanted, h1=0, h2=0, main_pos=3, mode=MODE_DFE, switching=False,
               config=SPAN_CONFIG, controls=ACQUIRE):
    """Steps that the visits request for FFE taps c(m + j).

    wanted maps j to the sum of c(m + j), and h1 and h2 are the partner sums.
    Returns {j: +1, -1 or 0}.
    """
    adapt = Adaptation()
    adapt.switching = switching
    live = replace(RESET_SET.with_main(main_pos, 160), mode=mode,
                   h2=5 if switching else 0)
    sums = np.zeros(N_COEF, dtype=np.int64)
    sums[H1], sums[H2] = h1, h2
    for offset, value in wanted.items():
        sums[main_pos + offset] = value
    steps = {}
    for offset in wanted:
        tap = main_pos + offset
        up, down, _ = adapt.decide(tap // 4, sums, live, config, controls)
        steps[offset] = int(tap in up) - int(tap in down)
    return steps


def span_steps(direction, **options):
    """Steps of c(m + 1) to c(m + 4) whose own sums are due one way."""
    steps = span_visit({j: direction * DUE for j in (1, 2, 3, 4)}, **options)
    return tuple(steps[j] for j in (1, 2, 3, 4))


# partner sums (h1, h2), then c(m + 1) to c(m + 4) due down and due up
SPAN_PARTNER_CASES = [
    ((DUE, 0), (0, 0, -1, -1), (1, 1, 1, 1)),
    ((0, DUE), (-1, 0, 0, -1), (1, 1, 1, 1)),
    ((-DUE, 0), (-1, -1, -1, -1), (0, 0, 1, 1)),
    ((0, -DUE), (-1, -1, -1, -1), (1, 0, 0, 1)),
    ((DUE, -DUE), (0, 0, -1, -1), (1, 0, 0, 1)),
    ((-DUE, DUE), (-1, 0, 0, -1), (0, 0, 1, 1)),
    ((INSIDE, -INSIDE), (-1, -1, -1, -1), (1, 1, 1, 1)),
]


@pytest.mark.parametrize("partners, down, up", SPAN_PARTNER_CASES)
def test_span_taps_give_way_to_due_partners(partners, down, up):
    """c(m + 1) gives way to h1, c(m + 2) to both, c(m + 3) to h2 and
    c(m + 4) to neither, against a partner due the other way only."""
    h1, h2 = partners
    assert span_steps(-1, h1=h1, h2=h2) == down
    assert span_steps(1, h1=h1, h2=h2) == up


def test_span_partner_due_beyond_the_bound():
    assert span_visit({1: -DUE}, h1=64) == {1: -1}
    assert span_visit({1: -DUE}, h1=65) == {1: 0}
    assert span_visit({1: DUE}, h1=-64) == {1: 1}
    assert span_visit({1: DUE}, h1=-65) == {1: 0}


def test_span_partner_due_by_the_gear_of_the_visit():
    """A partner sum of 100 is due against the acquisition bound of 64 and
    inside the tracking bound of 128. A due partner holds in both gears."""
    for controls, steps in ((ACQUIRE, (0, 0, -1, -1)),
                            (ROUND_CONTROLS, (-1, -1, -1, -1))):
        assert span_steps(-1, h1=100, controls=controls) == steps
    for controls in (ACQUIRE, ROUND_CONTROLS):
        assert span_steps(-1, h1=DUE, h2=DUE,
                          controls=controls) == (0, 0, 0, -1)


def test_span_frozen_partner_holds_no_tap():
    frozen_h1 = replace(SPAN_CONFIG, freeze_h1=1)
    frozen_h2 = replace(SPAN_CONFIG, freeze_h2=1)
    frozen_both = replace(frozen_h1, freeze_h2=1)
    assert span_steps(-1, h1=DUE, config=frozen_h1) == (-1, -1, -1, -1)
    assert span_steps(-1, h2=DUE, config=frozen_h2) == (-1, -1, -1, -1)
    assert span_steps(-1, h1=DUE, h2=DUE, config=frozen_h1) == (-1, 0, 0, -1)
    assert span_steps(-1, h1=DUE, h2=DUE, config=frozen_h2) == (0, 0, -1, -1)
    assert span_steps(-1, h1=DUE, h2=DUE,
                      config=frozen_both) == (-1, -1, -1, -1)


@pytest.mark.parametrize("mode, switching", [(MODE_MLSE, False),
                                             (MODE_DFE, True)])
def test_span_rule_off_in_mlse_mode_and_drain(mode, switching):
    for direction in (-1, 1):
        for h1, h2 in ((DUE, DUE), (-DUE, -DUE), (DUE, -DUE)):
            assert span_steps(direction, h1=h1, h2=h2, mode=mode,
                              switching=switching) == (direction,) * 4


@pytest.mark.parametrize("main_pos", range(8))
def test_span_follows_the_main_position(main_pos):
    """At every main position the three taps behind c(m) give way, while
    c(m - 1), c(m) with MAIN_EN set and c(m + 4) step by their own sums."""
    config = replace(SPAN_CONFIG, main_en=1)
    wanted = {j: -DUE for j in (0, 1, 2, 3, 4)}
    if main_pos > 0:
        wanted[-1] = -DUE
    steps = span_visit(wanted, h1=DUE, h2=DUE, main_pos=main_pos,
                       config=config)
    expected = {j: (0 if j in (1, 2, 3) else -1) for j in wanted}
    assert steps == expected


@pytest.mark.parametrize("main_pos", [21, 22, 23])
def test_span_ends_at_the_last_tap(main_pos):
    """Past c(23) the span has no tap, and h1 and a, whose indices follow
    the taps, keep their own steps. MAIN_POS holds 0 to 7, so only the
    model meets these positions."""
    adapt = Adaptation()
    live = RESET_SET.with_main(main_pos, 160)
    sums = np.zeros(N_COEF, dtype=np.int64)
    sums[20:N_TAPS] = -DUE
    sums[H1], sums[A], sums[H2] = -DUE, DUE, DUE
    taps_up, taps_down, _ = adapt.decide(5, sums, live, SPAN_CONFIG, ACQUIRE)
    up, down, _ = adapt.decide(6, sums, live, SPAN_CONFIG, ACQUIRE)
    assert H1 in down and A in up
    # h1 due down lets c(m + 1) fall, h2 due up holds c(m + 2) and c(m + 3)
    held = {main_pos + 2, main_pos + 3}
    expected = {k for k in range(20, N_TAPS)
                if k != main_pos and k not in held}
    assert taps_down == expected and not taps_up


def test_span_holds_no_dfe_tap():
    sums = np.zeros(N_COEF, dtype=np.int64)
    sums[4:8] = DUE
    sums[H1], sums[H2] = DUE, -DUE
    live = RESET_SET.with_main(3, 160)
    adapt = Adaptation()
    up, down, _ = adapt.decide(6, sums, live, SPAN_CONFIG, ACQUIRE)
    assert H1 in up
    up, down, _ = adapt.decide(7, sums, live, SPAN_CONFIG, ACQUIRE)
    assert H2 in down


def span_round(live, terms, config=ROUND_CONFIG, cycles=CLOSE + 12):
    """One window of constant terms from live and its visit round."""
    adapt = Adaptation()
    adapt.live = live
    for cycle in range(cycles):
        adapt.step(cycle, config, ROUND_CONTROLS, None, None, None,
                   terms if cycle <= CLOSE else None, 0, 0)
    return adapt.live


def test_span_round_steps_the_bank():
    """A window in which every tap is due down and h1 and h2 due up, from
    the reset set (m = 1): c(2) to c(4) hold, c(1) holds as the main tap,
    every other tap falls and h1 and h2 rise. In MLSE mode every tap but
    c(1) falls."""
    terms = np.zeros(N_COEF, dtype=np.int64)
    terms[:N_TAPS] = -4
    terms[H1], terms[H2] = 4, 4
    config = replace(ROUND_CONFIG, freeze_a=1, freeze_levels=1,
                     freeze_vga=1)
    moved = {k for k in range(N_TAPS) if k not in (1, 2, 3, 4)}
    live = span_round(RESET_SET, terms, config)
    assert live.ffe == tuple(tap - (k in moved)
                             for k, tap in enumerate(RESET_SET.ffe))
    assert (live.h1, live.h2) == (RESET_SET.h1 + 1, RESET_SET.h2 + 1)

    mlse = replace(RESET_SET, mode=MODE_MLSE)
    live = span_round(mlse, terms, config)
    assert live.ffe == tuple(tap - (k != 1)
                             for k, tap in enumerate(RESET_SET.ffe))
    assert (live.h1, live.h2) == (RESET_SET.h1 + 1, RESET_SET.h2 + 1)


def test_adapt_freeze_resets_clear():
    """h2 adapts from reset in the closed lane."""
    config = Registers().config
    assert (config.freeze_h2, config.freeze_h1) == (0, 0)
    assert config.freeze_taps == 0
    assert Adaptation().allowed(H2, RESET_SET, config,
                                replace(ROUND_CONTROLS, stage=1))
