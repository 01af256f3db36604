# =============================================================================
# test_ref_closed.py : closed lane model on the channel and ADC models
# =============================================================================

from dataclasses import dataclass

import numpy as np
import pytest

from nt_adc import Adc
from nt_fartx import FarTx
from nt_floatrx import operating_point
from nt_ref import PRESETS, RESET_SET, Lane
from nt_ref_closed import REGS, ClosedLane
from nt_ref_seq import CDR, LOS, RESTORE, SIGDET, STAGE0, STAGE1, TRACK, VGA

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
