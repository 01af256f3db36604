# =============================================================================
# test_ref_seq.py : sequencer model against its rules
# =============================================================================

from dataclasses import replace

import pytest

from nt_ref import LAT_DFE_ERR, LAT_FFE, LAT_RXFE
from nt_ref_seq import (CAPTURE, CDR, DETECTION_DEPTH, DRAIN_CYCLES,
                        ERROR_DEPTH, FALLBACK, IDLE, LOS, PIPE_DEPTH, PROMOTE,
                        RESET, RESTORE, SIGDET, STAGE0, STAGE1, TRACK, VGA,
                        SeqInputs, Sequencer, clean_period, stage_dwell,
                        stall_limit)

WINDOW = 64
HEALTHY = SeqInputs(enable=1, to_sd=1, to_vga=1, to_cdr=2, to_adapt=8,
                    snap_interval=1, snap_clean=0, adapt_win=0,
                    max_rollback=2, sig_det=1, loop_lock=1, cdr_lock=1,
                    vga_settled=1, mse_limit=100, mse=50)


def run(seq, inputs, cycles, windows=WINDOW, start=0):
    """Cycles of fixed inputs with an MSE window end every windows cycles."""
    commands = []
    for cycle in range(start, start + cycles):
        now = replace(inputs, mse_valid=int(cycle % windows == windows - 1))
        command = seq.step(now, cycle)
        if command:
            commands.append((cycle + 1, command))
    return commands


def to_state(seq, state, inputs=HEALTHY, limit=20000):
    for cycle in range(limit):
        now = replace(inputs, mse_valid=int(cycle % WINDOW == WINDOW - 1))
        seq.step(now, cycle)
        if seq.state == state:
            return cycle + 1
    raise AssertionError(f"state {state} not reached")


# =============================================================================
# Start, drain and restart
# =============================================================================
def test_enable_drains_then_sigdet():
    seq = Sequencer()
    seq.step(replace(HEALTHY, sig_det=0))
    assert seq.state == RESET
    states = []
    for _ in range(DRAIN_CYCLES + 1):
        assert seq.controls(HEALTHY).cdr_en == 0
        seq.step(replace(HEALTHY, sig_det=0))
        states.append(seq.state)
    assert states[:DRAIN_CYCLES - 1] == [RESET] * (DRAIN_CYCLES - 1)
    assert states[DRAIN_CYCLES - 1] == SIGDET


def test_restart_in_reset_starts_again():
    seq = Sequencer()
    seq.step(HEALTHY)
    for _ in range(10):
        seq.step(HEALTHY)
    seq.step(replace(HEALTHY, restart=1))
    for _ in range(DRAIN_CYCLES):
        assert seq.state == RESET
        seq.step(replace(HEALTHY, sig_det=0))
    assert seq.state == SIGDET


def test_disable_goes_idle_with_manual_controls():
    seq = Sequencer()
    to_state(seq, CDR, replace(HEALTHY, loop_lock=0))
    seq.step(replace(HEALTHY, enable=0))
    assert seq.state == IDLE and seq.streak == 0
    manual = replace(HEALTHY, enable=0, manual_cdr_en=1, manual_adapt=1)
    controls = seq.controls(manual)
    assert (controls.cdr_en, controls.adapt_en, controls.vga_en,
            controls.stage, controls.slice_en) == (1, 1, 1, 2, 0)
    assert controls.link_up == 0 == seq.link_up


@pytest.mark.parametrize("state", [RESET, SIGDET, VGA, CDR, STAGE0, STAGE1,
                                   TRACK, LOS])
def test_link_up_control_only_in_track(state):
    seq = Sequencer()
    seq.state = state
    assert seq.controls(HEALTHY).link_up == seq.link_up == int(state == TRACK)


# =============================================================================
# Timeouts and rollbacks
# =============================================================================
def test_sigdet_timeout_after_exactly_t_256():
    seq = Sequencer()
    inputs = replace(HEALTHY, sig_det=0, to_sd=1)
    entered = to_state(seq, SIGDET, inputs)
    events = []
    for cycle in range(entered, entered + 600):
        seq.step(inputs, cycle)
        if seq.timeout_event:
            events.append(cycle)
    assert events == [entered + 255, entered + 511]
    assert seq.timeouts == 2 and seq.state == SIGDET


def test_rollbacks_then_fallback():
    seq = Sequencer()
    inputs = replace(HEALTHY, loop_lock=0, to_cdr=1)
    to_state(seq, CDR, inputs)
    commands = run(seq, inputs, 3 * 256 + 8)
    assert [command for _, command in commands] == [RESTORE, RESTORE,
                                                    FALLBACK]
    assert (seq.rollbacks, seq.fallbacks, seq.timeouts) == (2, 1, 3)
    assert seq.streak == 0


def test_restore_holds_its_cycle():
    seq = Sequencer()
    inputs = replace(HEALTHY, loop_lock=0, to_cdr=0)
    to_state(seq, CDR, inputs)
    seq.step(inputs)
    assert seq.snap == RESTORE and seq.state == CDR
    seq.step(inputs)
    assert seq.snap is None and seq.state == CDR
    seq.step(inputs)
    assert seq.snap == RESTORE


def test_los_waits_then_restores_into_vga():
    seq = Sequencer()
    to_state(seq, STAGE0, replace(HEALTHY, vga_settled=1))
    seq.step(replace(HEALTHY, sig_det=0))
    assert seq.state == LOS
    controls = seq.controls(HEALTHY)
    assert (controls.cdr_en, controls.hold, controls.vga_en) == (0, 1, 1)
    seq.step(HEALTHY)
    assert seq.state == VGA and seq.snap == RESTORE


# =============================================================================
# Guard, stages and snapshots
# =============================================================================
def test_guard_arms_after_pipe_and_two_windows():
    seq = Sequencer()
    to_state(seq, STAGE0, HEALTHY)
    seq.step(replace(HEALTHY, loop_lock=0))
    assert seq.snap == RESTORE and not seq.armed
    pulses = []
    for cycle in range(1, 200):
        pulse = int(cycle in (10, 40, 70, 100))
        seq.step(replace(HEALTHY, mse_valid=pulse, diverged=0))
        if pulse:
            pulses.append((cycle, seq.armed))
    assert pulses == [(10, 0), (40, 0), (70, 1), (100, 1)]
    assert 10 <= PIPE_DEPTH < 40


def test_stage1_needs_steady_mse_and_lock():
    seq = Sequencer()
    to_state(seq, STAGE1, HEALTHY)
    # held past the dwell, and short of the stall limit
    for cycle in range(stall_limit(HEALTHY.adapt_win, HEALTHY.to_adapt) - 1):
        seq.step(replace(HEALTHY, cdr_lock=0, mse=200,
                         mse_valid=int(cycle % WINDOW == WINDOW - 1)))
    assert seq.state == STAGE1
    falling = [90, 70, 50, 40, 38]
    entered = None
    for cycle in range(len(falling) * WINDOW + 2):
        valid = int(cycle % WINDOW == WINDOW - 1)
        mse = falling[min(cycle // WINDOW, len(falling) - 1)]
        seq.step(replace(HEALTHY, mse=mse, mse_valid=valid))
        if seq.state == TRACK and entered is None:
            entered = cycle
    # flags of the last window are read in the cycle after it
    assert entered == 5 * WINDOW
    assert seq.link_up


# -----------------------------------------------------------------------------
# Stage stall
# -----------------------------------------------------------------------------
CLOSED = replace(HEALTHY, cdr_lock=0, to_adapt=64)


def stage1_timer(seq, inputs, limit, mse=None):
    """STAGE1 cycles until a decision leaves it; returns (timer, command).

    mse, when given, is the window MSE by window number in the stage.
    """
    for cycle in range(limit):
        valid = int(cycle % WINDOW == WINDOW - 1)
        now = replace(inputs, mse_valid=valid)
        if mse is not None:
            now = replace(now, mse=mse(cycle // WINDOW))
        timer = seq.timer
        command = seq.step(now, cycle)
        if seq.state != STAGE1 or command or seq.preset_load:
            return timer, command
    raise AssertionError("STAGE1 held to the limit")


def test_stall_limit_of_the_dwell_and_the_timeout():
    for win in (0, 2, 4, 15):
        assert stall_limit(win, 0) == 2 * stage_dwell(win) == 8 << (win + 5)
        assert stall_limit(win, 255) == max(8 << (win + 5), 255 * 128)
    # fast-acquire profile at its reset values
    assert stall_limit(4, 64) == 8192
    assert stall_limit(4, 16) == 4096


def test_stage1_stalls_at_the_stall_limit():
    seq = Sequencer()
    to_state(seq, STAGE1, CLOSED)
    timeouts = seq.timeouts
    timer, command = stage1_timer(seq, CLOSED, 64 * 256)
    assert timer == stall_limit(CLOSED.adapt_win, CLOSED.to_adapt)
    assert command == RESTORE and seq.state == STAGE0
    assert seq.timeout_event and seq.stall_event
    assert seq.timeouts == timeouts + 1 and seq.rollbacks == 1
    assert not seq.armed


def test_stage1_no_stall_while_the_mse_falls():
    seq = Sequencer()
    inputs = replace(CLOSED, to_adapt=2, mse_limit=4000)
    to_state(seq, STAGE1, inputs)
    # each window an eighth and more below the one before
    timer, command = stage1_timer(seq, inputs, 4 * 256,
                                  mse=lambda window: int(3000 * 0.8 ** window))
    assert timer == 2 * 256 and command == RESTORE
    assert seq.timeout_event and not seq.stall_event


def test_stage1_stalls_above_the_mse_limit():
    seq = Sequencer()
    inputs = replace(CLOSED, mse=200)
    to_state(seq, STAGE1, inputs)
    timer, command = stage1_timer(seq, inputs, 64 * 256)
    assert timer == stall_limit(inputs.adapt_win, inputs.to_adapt) and command == RESTORE
    assert seq.stall_event and not seq.mse_flag


def test_stall_limit_of_the_cycle_before():
    limit = stall_limit(CLOSED.adapt_win, CLOSED.to_adapt)
    for early, stalled in ((False, True), (True, False)):
        seq = Sequencer()
        to_state(seq, STAGE1, CLOSED)
        run(seq, CLOSED, limit - seq.timer - 1)
        wider = replace(CLOSED, to_adapt=CLOSED.to_adapt + 1)
        # the profile of the cycle before decides, here at the old limit
        seq.step(wider if early else CLOSED)
        assert seq.state == STAGE1 and seq.timer == limit
        seq.step(wider)
        assert (seq.state == STAGE0) == stalled
        assert seq.stall_event == int(stalled)


def test_stage1_stall_needs_the_guard_armed():
    seq = Sequencer()
    inputs = replace(CLOSED, to_adapt=8)
    to_state(seq, STAGE1, inputs)
    seq.armed = 0
    seq.arm_wait = 10 ** 6
    timer, command = stage1_timer(seq, inputs, 9 * 256)
    assert timer == 8 * 256 and seq.timeout_event and not seq.stall_event


def test_stage1_stall_order_after_loss_and_divergence():
    limit = stall_limit(CLOSED.adapt_win, CLOSED.to_adapt)
    for fault, expected in ((dict(loop_lock=0), (CDR, RESTORE)),
                            (dict(diverged=1), (STAGE0, RESTORE)),
                            (dict(sig_det=0), (LOS, None))):
        seq = Sequencer()
        to_state(seq, STAGE1, CLOSED)
        run(seq, CLOSED, limit - seq.timer)
        assert seq.state == STAGE1 and seq.timer == limit
        command = seq.step(replace(CLOSED, **fault))
        assert (seq.state, command) == expected and not seq.stall_event


def test_stage1_with_the_eye_open_enters_track():
    seq = Sequencer()
    to_state(seq, STAGE1, CLOSED)
    run(seq, CLOSED, stall_limit(CLOSED.adapt_win, CLOSED.to_adapt) - seq.timer)
    seq.step(HEALTHY)
    assert seq.state == TRACK and not seq.stall_event


def test_stall_while_searching_loads():
    seq = Sequencer()
    inputs = replace(SEARCHING, loop_lock=1, cdr_lock=0, to_adapt=64)
    to_state(seq, STAGE1, inputs)
    timer, command = stage1_timer(seq, inputs, 64 * 256)
    assert timer == stall_limit(inputs.adapt_win, inputs.to_adapt)
    assert seq.preset_load and command is None and seq.state == SIGDET
    assert seq.timeout_event and seq.stall_event
    assert (seq.rollbacks, seq.timeouts) == (0, 1)


def test_capture_then_promote_after_clean_period():
    seq = Sequencer()
    inputs = replace(HEALTHY, snap_interval=1, snap_clean=2)
    to_state(seq, TRACK, inputs)
    commands = run(seq, inputs, 4000)
    period = clean_period(2, 0, 0, 0)
    capture = [cycle for cycle, command in commands if command == CAPTURE]
    promote = [cycle for cycle, command in commands if command == PROMOTE]
    assert capture and promote
    assert promote[0] - capture[0] == period
    assert capture[1] - capture[0] >= 256


def test_mse_fault_discards_candidate():
    seq = Sequencer()
    inputs = replace(HEALTHY, snap_interval=1, snap_clean=4)
    to_state(seq, TRACK, inputs)
    commands = run(seq, inputs, 1000, windows=10 ** 6)
    assert [command for _, command in commands] == [] or \
        commands[0][1] == CAPTURE
    seq = Sequencer()
    to_state(seq, TRACK, inputs)
    commands = run(seq, inputs, 300)
    assert commands and commands[0][1] == CAPTURE
    seq.step(replace(inputs, mse=500, mse_valid=1))
    assert seq.mse_fault
    seq.step(inputs)
    assert not seq.pending
    assert clean_period(4, 0, 0, 0) == 1024


@pytest.mark.parametrize("fields, period", [((0, 6, 4, 4), 2048 + 32),
                                            ((8, 0, 0, 0), 2048),
                                            ((0, 15, 0, 0), (1 << 20) + 32)])
def test_clean_period(fields, period):
    assert clean_period(*fields) == period


# =============================================================================
# Preset search
# =============================================================================
SEARCHING = replace(HEALTHY, loop_lock=0, to_cdr=1, preset=1, search_en=1,
                    search_tries=1)


def test_cdr_timeout_loads_next_preset():
    seq = Sequencer()
    to_state(seq, CDR, SEARCHING)
    for cycle in range(256):
        seq.step(SEARCHING, cycle)
    assert seq.preset_load and seq.snap is None and seq.state == SIGDET
    assert (seq.rollbacks, seq.fallbacks, seq.timeouts) == (0, 0, 1)
    seq.step(SEARCHING)
    assert seq.state == SIGDET and not seq.preset_load
    seq.step(SEARCHING)
    assert seq.state == VGA


def test_tries_restore_before_load():
    seq = Sequencer()
    inputs = replace(SEARCHING, search_tries=2)
    to_state(seq, CDR, inputs)
    loads = []
    commands = []
    for cycle in range(2 * 257 + 4):
        command = seq.step(inputs, cycle)
        if command:
            commands.append(command)
        if seq.preset_load:
            loads.append(cycle)
    assert commands == [RESTORE] and len(loads) == 1
    assert seq.rollbacks == 1 and seq.timeouts == 2


def test_search_off_rolls_back():
    for inputs in (replace(SEARCHING, preset=0), replace(SEARCHING,
                                                         search_en=0)):
        seq = Sequencer()
        to_state(seq, CDR, inputs)
        for cycle in range(257):
            seq.step(inputs, cycle)
        assert not seq.preset_load and seq.rollbacks == 1


def test_fallback_while_searching_loads():
    seq = Sequencer()
    inputs = replace(SEARCHING, max_rollback=0, to_cdr=8)
    to_state(seq, STAGE0, replace(inputs, loop_lock=1))
    seq.step(inputs)
    assert seq.snap == FALLBACK and seq.preset_load and seq.state == SIGDET
    assert seq.fallbacks == 1



def test_loss_of_lock_before_settling_is_a_try():
    seq = Sequencer()
    inputs = replace(SEARCHING, loop_lock=1, snap_clean=8)
    to_state(seq, TRACK, inputs)
    seq.step(replace(inputs, cdr_lock=0))
    assert seq.preset_load and seq.snap is None and seq.state == SIGDET
    assert seq.rollbacks == 0


def test_loss_of_signal_rollback_is_not_a_try():
    seq = Sequencer()
    inputs = replace(SEARCHING, loop_lock=1, search_tries=2)
    to_state(seq, STAGE0, inputs)
    seq.step(replace(inputs, sig_det=0))
    assert seq.state == LOS
    seq.step(inputs)
    assert seq.snap == RESTORE and seq.state == VGA and seq.tries == 0


# =============================================================================
# Fit check
# =============================================================================
FITTING = replace(SEARCHING, loop_lock=1, vga_settled=0, to_vga=16,
                  committed_vga=32)


def test_fit_rejection_loads_next_preset():
    seq = Sequencer()
    to_state(seq, VGA, FITTING)
    seq.step(replace(FITTING, vga_code=39))
    seq.step(replace(FITTING, vga_code=27))
    assert seq.state == VGA and not seq.preset_load
    seq.step(replace(FITTING, vga_code=40))
    assert seq.preset_load and seq.state == SIGDET
    assert seq.timeouts == 0 and seq.rollbacks == 0 and seq.fits == 1

    seq = Sequencer()
    to_state(seq, VGA, FITTING)
    seq.step(replace(FITTING, vga_code=26))
    assert seq.preset_load and seq.state == SIGDET and seq.fits == 1


def test_fit_rejection_in_cdr():
    seq = Sequencer()
    inputs = replace(FITTING, loop_lock=0)
    to_state(seq, CDR, replace(inputs, vga_settled=1))
    seq.step(replace(inputs, vga_code=27))
    assert seq.state == CDR and not seq.preset_load
    # ahead of the loop flag
    seq.step(replace(inputs, vga_code=26, loop_lock=1))
    assert seq.preset_load and seq.state == SIGDET
    assert seq.timeouts == 0 and seq.rollbacks == 0 and seq.fits == 1


def test_fit_check_off_after_a_round():
    seq = Sequencer()
    inputs = replace(FITTING, vga_code=20)
    loads = 0
    for cycle in range(40):
        seq.step(inputs, cycle)
        loads += seq.preset_load
    assert loads == 3 and seq.fits == 3 and seq.state == VGA


def test_fit_rejection_with_tries_restores():
    seq = Sequencer()
    inputs = replace(FITTING, vga_code=45, search_tries=2)
    to_state(seq, VGA, replace(inputs, vga_code=32))
    seq.step(inputs)
    assert seq.snap == RESTORE and seq.state == VGA and seq.fits == 0
    assert seq.tries == 1


# =============================================================================
# Detection depth from the detector depths
# =============================================================================
def test_detection_depth_from_detector_depths():
    assert ERROR_DEPTH == LAT_RXFE + LAT_FFE + 1 + LAT_DFE_ERR == 15
    assert DETECTION_DEPTH == ERROR_DEPTH + 6 == 21 <= PIPE_DEPTH == 32
    with pytest.raises(ValueError):
        Sequencer(pipe_depth=DETECTION_DEPTH - 1)
    Sequencer(pipe_depth=DETECTION_DEPTH)
