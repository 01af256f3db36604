# =============================================================================
# test_ref_closed.py : closed lane model on the channel and ADC models
# =============================================================================

from dataclasses import dataclass, replace

import numpy as np
import pytest

from nt_adc import Adc
from nt_fartx import FarTx
from nt_floatrx import operating_point
from nt_ref import N_TAPS, PRESETS, RESET_SET, Lane
from nt_ref_closed import (H2, N_COEF, REGS, VGA_INDEX, Adaptation,
                            ClosedLane, Registers)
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
