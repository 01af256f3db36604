# =============================================================================
# nt_ref_seq.py : cycle model of the start-up and recovery sequencer
# =============================================================================

from dataclasses import dataclass, replace

from nt_ref import LAT_DFE_ERR, LAT_FFE, LAT_RXFE, next_preset

# =============================================================================
# States, commands and sizes
# =============================================================================
IDLE = 0
RESET = 1
SIGDET = 2
VGA = 3
CDR = 4
STAGE0 = 5
STAGE1 = 6
TRACK = 7
LOS = 8

STATE_NAME = {IDLE: "IDLE", RESET: "RESET", SIGDET: "SIGDET", VGA: "VGA",
              CDR: "CDR", STAGE0: "STAGE0", STAGE1: "STAGE1", TRACK: "TRACK",
              LOS: "LOS"}

CAPTURE = "capture"
PROMOTE = "promote"
RESTORE = "restore"
FALLBACK = "fallback"

# Detection depth H: ADC word to the last error sample of the word at the DFE
# error stage (the last m symbols one cycle later), then 6 cycles to the
# divergence flag and the MSE fault, the slowest health flags.
ERROR_DEPTH = LAT_RXFE + LAT_FFE + 1 + LAT_DFE_ERR
HEALTH_STAGES = 6
DETECTION_DEPTH = ERROR_DEPTH + HEALTH_STAGES

STAGE_WINDOWS = 8
PIPE_DEPTH = 32
DRAIN_CYCLES = 16

TIMER_MAX = (1 << 24) - 1
RUN_MAX = (1 << 24) - 1
INTERVAL_MAX = 65535
STREAK_MAX = 15
FIT_BELOW = 5
FIT_ABOVE = 7
# fit window (below, above) of each rate's ladder, indexed by rate
FIT_WINDOWS = ((FIT_BELOW, FIT_ABOVE), (FIT_BELOW, FIT_ABOVE))
FIT_ROUND = 3
COUNT_MAX = 255
TIMEOUT_UNIT = 256
ARM_PULSES = 2

ADAPT_STATES = (STAGE0, STAGE1, TRACK)


# =============================================================================
# Inputs and controls of one cycle
# =============================================================================
@dataclass
class SeqInputs:
    enable: int = 0
    restart: int = 0
    clear: int = 0
    to_sd: int = 0
    to_vga: int = 0
    to_cdr: int = 0
    to_adapt: int = 0
    snap_interval: int = 0
    snap_clean: int = 0
    adapt_win: int = 0
    max_rollback: int = 4
    search_en: int = 1
    search_tries: int = 1
    preset: int = 0
    vga_code: int = 32
    committed_vga: int = 32
    manual_cdr_en: int = 0
    manual_track: int = 0
    manual_adapt: int = 0
    manual_slice: int = 0
    sig_det: int = 0
    loop_lock: int = 0
    cdr_lock: int = 0
    diverged: int = 0
    vga_settled: int = 0
    mse: int = 0
    mse_valid: int = 0
    mse_limit: int = 0
    mse_win: int = 0
    lock_win: int = 0
    sd_win: int = 0


@dataclass(frozen=True)
class SeqControls:
    cdr_en: int = 0
    track: int = 0
    hold: int = 0
    adapt_en: int = 0
    stage: int = 0
    vga_en: int = 0
    slice_en: int = 0
    link_up: int = 0


# cdr_en, track, hold, adapt, stage, vga, slice and link of the states after
# IDLE
STATE_CONTROLS = {
    RESET: SeqControls(),
    SIGDET: SeqControls(),
    VGA: SeqControls(vga_en=1, slice_en=1),
    CDR: SeqControls(cdr_en=1, vga_en=1, slice_en=1),
    STAGE0: SeqControls(1, 1, 0, 1, 0, 1, 1),
    STAGE1: SeqControls(1, 1, 0, 1, 1, 1, 1),
    TRACK: SeqControls(1, 1, 0, 1, 2, 1, 1, 1),
    LOS: SeqControls(hold=1, vga_en=1, slice_en=1),
}


def clean_period(snap_clean, mse_win, lock_win, sd_win, pipe=PIPE_DEPTH):
    slowest = max(mse_win, lock_win, sd_win)
    return max(snap_clean * TIMEOUT_UNIT, (1 << (slowest + 5)) + pipe)


def stage_dwell(adapt_win, windows=STAGE_WINDOWS):
    return windows << (adapt_win + 4)


def stall_limit(adapt_win, to_adapt, windows=STAGE_WINDOWS):
    """The STAGE1 time from which the stage can stall: twice the dwell or
    half the stage timeout, whichever is longer."""
    return max(2 * stage_dwell(adapt_win, windows), to_adapt * TIMEOUT_UNIT // 2)


# =============================================================================
# Sequencer
# =============================================================================
class Sequencer:
    """nt_seq from its rules, one decision per cycle.

    controls() gives the loop controls and command of the current cycle,
    step() takes the decision of the cycle and moves to the next one.
    """

    def __init__(self, pipe_depth=PIPE_DEPTH, drain=DRAIN_CYCLES,
                 stage_windows=STAGE_WINDOWS, rate=0):
        self.fit_below, self.fit_above = FIT_WINDOWS[rate]
        if pipe_depth < DETECTION_DEPTH:
            raise ValueError(f"PIPE_DEPTH {pipe_depth} below the detection "
                             f"depth {DETECTION_DEPTH}")
        self.pipe_depth = pipe_depth
        self.drain = drain
        self.stage_windows = stage_windows
        self.reset()

    def reset(self):
        self.state = IDLE
        self.timer = 1
        self.snap = None
        self.streak = 0
        self.rollbacks = 0
        self.fallbacks = 0
        self.timeouts = 0
        self.timeout_event = 0
        self.link_event = 0
        self.stall_event = 0
        # dwell and stall limit registers, formed from the profile of the
        # cycle before
        self.dwell = TIMER_MAX
        self.stall_limit = TIMER_MAX

        self.mse_flag = 0
        self.steady = 0
        self.last_mse = None
        self.mse_fault = 0

        self.armed = 0
        self.arm_wait = self.pipe_depth
        self.arm_count = 0

        self.pending = 0
        self.interval = 1
        self.clean = 1
        self.run = 1

        self.preset_load = 0
        self.found = 0
        self.tries = 0
        self.fits = 0
        self.events = []

    # -------------------------------------------------------------------------
    # Outputs of the current cycle
    # -------------------------------------------------------------------------
    @property
    def link_up(self):
        return int(self.state == TRACK)

    def searching(self, inputs):
        return bool(self.state != IDLE and inputs.search_en and inputs.preset
                    and not self.found)

    def controls(self, inputs):
        if self.state == IDLE:
            return SeqControls(cdr_en=inputs.manual_cdr_en,
                               track=inputs.manual_track, hold=0,
                               adapt_en=inputs.manual_adapt, stage=2,
                               vga_en=inputs.manual_adapt,
                               slice_en=inputs.manual_slice)
        return STATE_CONTROLS[self.state]

    # -------------------------------------------------------------------------
    # Decision of one cycle
    # -------------------------------------------------------------------------
    def step(self, inputs, cycle=None):
        state = self.state
        command = None
        timeout = 0
        stall = 0
        retry = False
        next_state = state
        streak = self.streak
        counts = [self.rollbacks, self.fallbacks, self.timeouts]
        period = clean_period(inputs.snap_clean, inputs.mse_win,
                              inputs.lock_win, inputs.sd_win, self.pipe_depth)

        los = not inputs.sig_det
        lol = not inputs.cdr_lock
        loop_lost = not inputs.loop_lock
        diverged = bool(inputs.diverged and self.armed)
        settle = False
        candidate = None
        searching = self.searching(inputs)
        load = False
        tries = self.tries
        attempted = False
        fit_rejected = False
        fit_on = searching and self.fits < FIT_ROUND
        offset = inputs.vga_code - inputs.committed_vga
        rejected = (state in (VGA, CDR) and fit_on
                    and (offset < -self.fit_below or offset > self.fit_above))

        def rollback(target, fit=False):
            nonlocal command, next_state, streak, retry, load, tries, attempted
            retry = True
            attempt = searching and (fit or target in (CDR, STAGE0))
            attempted = attempt
            limit = max(inputs.search_tries, 1)
            if streak >= inputs.max_rollback:
                command = FALLBACK
                counts[1] += 1
                streak = 0
                next_state = SIGDET
                load = searching
            elif attempt and tries + 1 >= limit:
                load = True
                streak = 0
                next_state = SIGDET
            else:
                command = RESTORE
                counts[0] += 1
                streak = min(streak + 1, STREAK_MAX)
                next_state = target
                tries += attempt

        def timed_out(field):
            return self.timer >= field * TIMEOUT_UNIT

        # priority of the rules
        if not inputs.enable:
            next_state = IDLE
        elif inputs.restart or state == IDLE:
            next_state = RESET
            retry = True
        elif self.snap in (RESTORE, FALLBACK) or self.preset_load:
            pass
        elif state == RESET:
            if self.timer >= self.drain:
                next_state = SIGDET
        elif state == SIGDET:
            if inputs.sig_det:
                next_state = VGA
            elif timed_out(inputs.to_sd):
                timeout = 1
                retry = True
        elif state == VGA:
            if los:
                next_state = LOS
            elif rejected:
                rollback(VGA, fit=True)
                fit_rejected = True
            elif inputs.vga_settled:
                next_state = CDR
            elif timed_out(inputs.to_vga):
                timeout = 1
                next_state = CDR
        elif state == CDR:
            if los:
                next_state = LOS
            elif rejected:
                rollback(VGA, fit=True)
                fit_rejected = True
            elif inputs.loop_lock:
                next_state = STAGE0
            elif timed_out(inputs.to_cdr):
                timeout = 1
                rollback(CDR)
        elif state in (STAGE0, STAGE1):
            done = (self.timer >= self.dwell and self.armed
                    and not inputs.diverged)
            # a STAGE1 whose eye stays closed with the MSE no longer falling
            # stalls from its stall limit, as a timeout
            stalled = (state == STAGE1 and self.timer >= self.stall_limit
                       and self.armed and self.steady and not inputs.cdr_lock)
            if state == STAGE1:
                done = (done and self.mse_flag and self.steady
                        and inputs.cdr_lock)
            if los:
                next_state = LOS
            elif loop_lost:
                rollback(CDR)
            elif diverged:
                rollback(STAGE0)
            elif done:
                next_state = STAGE1 if state == STAGE0 else TRACK
            elif timed_out(inputs.to_adapt) or stalled:
                timeout = 1
                stall = int(stalled and not timed_out(inputs.to_adapt))
                rollback(STAGE0)
        elif state == TRACK:
            if los:
                next_state = LOS
            elif lol:
                rollback(CDR)
            elif diverged:
                rollback(STAGE0)
            else:
                fault = self.mse_fault
                if self.pending and fault:
                    candidate = "discard"
                elif self.pending and self.clean >= period:
                    command = PROMOTE
                    candidate = PROMOTE
                elif (not self.pending and self.mse_flag
                      and self.interval >= inputs.snap_interval
                      * TIMEOUT_UNIT):
                    command = CAPTURE
                    candidate = CAPTURE
                settle = self.run >= period and not fault
        elif state == LOS:
            if inputs.sig_det:
                rollback(VGA)
            elif timed_out(inputs.to_sd):
                timeout = 1
                retry = True

        if timeout:
            counts[2] += 1
        if settle:
            streak = 0
        if next_state in (IDLE, RESET):
            streak = 0

        # MSE flag, steady flag and MSE fault
        restart_flags = (next_state in (IDLE, RESET)
                         or (next_state in ADAPT_STATES
                             and (next_state != state or retry)))
        if restart_flags:
            mse_flag = 0
            steady = 0
            last_mse = None
            mse_fault = 0
        else:
            mse_flag, steady, last_mse = self.mse_flag, self.steady, self.last_mse
            mse_fault = 0
            if inputs.mse_valid:
                good = inputs.mse <= inputs.mse_limit
                mse_flag = int(good)
                mse_fault = int(not good)
                steady = int(last_mse is not None
                             and inputs.mse >= last_mse - (last_mse >> 3))
                last_mse = inputs.mse

        # preset search
        found = 0 if next_state in (IDLE, RESET) else int(self.found or settle)
        if load or not searching:
            tries = 0
        fits = self.fits
        if next_state in (IDLE, RESET):
            fits = 0
        elif fit_rejected and load:
            fits += 1
        elif attempted and not fit_rejected and fits < FIT_ROUND:
            fits = 0

        # guard arming
        if command in (RESTORE, FALLBACK) or load or next_state in (IDLE, RESET):
            armed, wait, pulses = 0, self.pipe_depth, 0
        else:
            armed, wait, pulses = self.armed, self.arm_wait, self.arm_count
            if wait:
                wait -= 1
            elif inputs.mse_valid and not armed:
                pulses += 1
                armed = int(pulses >= ARM_PULSES)

        # candidate, interval and run counts of the next cycle
        if next_state == TRACK and state == TRACK and not retry:
            pending = self.pending
            if candidate == CAPTURE:
                pending, interval, clean = 1, 1, 1
            else:
                if candidate in (PROMOTE, "discard"):
                    pending = 0
                interval = min(self.interval + 1, INTERVAL_MAX)
                clean = min(self.clean + 1, RUN_MAX) if pending else self.clean
            run = 1 if self.mse_fault else min(self.run + 1, RUN_MAX)
        else:
            pending, interval, clean, run = 0, 1, 1, 1

        # counts
        if inputs.clear:
            counts = [0, 0, 0]
        self.rollbacks, self.fallbacks, self.timeouts = (
            min(count, COUNT_MAX) for count in counts)

        # registers
        entered = next_state != state
        self.timer = 1 if (entered or retry) else min(self.timer + 1,
                                                      TIMER_MAX)
        self.link_event = int(next_state == TRACK and state != TRACK)
        self.timeout_event = timeout
        self.stall_event = stall
        self.dwell = stage_dwell(inputs.adapt_win, self.stage_windows)
        self.stall_limit = stall_limit(inputs.adapt_win, inputs.to_adapt,
                                       self.stage_windows)
        self.snap = command
        self.preset_load = int(load)
        self.found = found
        self.tries = tries
        self.fits = fits
        self.state = next_state
        self.streak = streak
        self.mse_flag, self.steady, self.last_mse = mse_flag, steady, last_mse
        self.mse_fault = mse_fault
        self.armed, self.arm_wait, self.arm_count = armed, wait, pulses
        self.pending, self.interval, self.clean, self.run = (pending, interval,
                                                             clean, run)
        if cycle is not None and (entered or command or timeout or load):
            label = command
            if load:
                label = f"{command}+load" if command else "load"
            self.events.append((cycle + 1, STATE_NAME[next_state], label,
                                timeout))
        return command


# =============================================================================
# Preset ladder, one decision at a time
# =============================================================================
LADDER_WINDOW = 64

# fast timeouts, an MSE window every LADDER_WINDOW cycles below its limit
LADDER_INPUTS = SeqInputs(enable=1, to_sd=64, to_vga=4, to_cdr=1, to_adapt=8,
                          snap_clean=0, adapt_win=0, mse=50, mse_limit=100,
                          vga_code=32, committed_vga=32)

ORDER = (SIGDET, VGA, CDR, STAGE0, STAGE1, TRACK)


class PresetLadder:
    """Sequencer with the preset index and flag of the committed bank.

    Every event runs the sequencer cycle by cycle until it has taken one
    decision of that kind, and returns its label: restore, load, fallback
    or fallback and load. The counts are those of SEQ_STATUS after it.
    """

    def __init__(self, max_rollback=4, search_tries=1, search_en=1,
                 inputs=LADDER_INPUTS, rate=0):
        self.seq = Sequencer(rate=rate)
        self.inputs = replace(inputs, max_rollback=max_rollback,
                              search_tries=search_tries,
                              search_en=int(search_en))
        self.preset_index = 0
        self.preset_flag = 1
        self.loads = 0
        self.cycle = 0
        self.restart()

    # -------------------------------------------------------------------------
    # Cycles
    # -------------------------------------------------------------------------
    def step(self, **changes):
        window = int(self.cycle % LADDER_WINDOW == LADDER_WINDOW - 1)
        inputs = replace(self.inputs, preset=self.preset_flag,
                         mse_valid=window)
        inputs = replace(inputs, **changes)
        self.seq.step(inputs, self.cycle)
        self.cycle += 1
        if self.seq.preset_load and self.preset_flag:
            self.preset_index = next_preset(self.preset_index)
            self.loads += 1
        return self.decision()

    def decision(self):
        seq = self.seq
        if seq.preset_load:
            return "fallback and load" if seq.snap == FALLBACK else "load"
        return seq.snap if seq.snap in (RESTORE, FALLBACK) else None

    def forward(self, target, **changes):
        """Healthy inputs until the state target, from an earlier state."""
        healthy = dict(sig_det=1, vga_settled=1, loop_lock=1, cdr_lock=1)
        healthy.update(changes)

        # the cycle after a restore, fallback or load takes no decision
        while self.seq.snap in (RESTORE, FALLBACK) or self.seq.preset_load:
            self.step(**healthy)

        state = self.seq.state
        if state not in ORDER + (RESET,) or (
                state in ORDER and ORDER.index(state) > ORDER.index(target)):
            raise ValueError(f"{STATE_NAME[target]} is not ahead of "
                             f"{STATE_NAME[state]}")
        for _ in range(TIMER_MAX):
            if self.seq.state == target:
                return
            if self.step(**healthy):
                raise ValueError(f"decision on the way to {STATE_NAME[target]}")
        raise ValueError(f"{STATE_NAME[target]} not reached")

    def until_decision(self, limit=TIMER_MAX, **changes):
        for _ in range(limit):
            decided = self.step(**changes)
            if decided:
                return decided
        raise ValueError("no decision")

    # -------------------------------------------------------------------------
    # Decisions
    # -------------------------------------------------------------------------
    def cdr_timeout(self):
        self.forward(CDR, loop_lock=0)
        return self.until_decision(sig_det=1, loop_lock=0)

    def stage_timeout(self):
        """STAGE0 without a guard arming window, so the stage never ends."""
        self.forward(STAGE0)
        return self.until_decision(sig_det=1, loop_lock=1, cdr_lock=1,
                                   mse_valid=0)

    def loss_of_lock(self):
        """Loss of the loop flag in STAGE0, or of lock in tracking."""
        if self.seq.state == TRACK:
            self.forward(TRACK)
            return self.until_decision(limit=1, sig_det=1, loop_lock=0,
                                       cdr_lock=0)
        self.forward(STAGE0)
        return self.until_decision(limit=1, sig_det=1, loop_lock=0)

    def loss_of_signal(self):
        """Loss of signal and its return, the rollback that is not a try."""
        if self.seq.state in (RESET, SIGDET):
            self.forward(VGA, vga_settled=0)
        else:
            self.forward(self.seq.state)
        self.step(sig_det=0)
        return self.until_decision(limit=1, sig_det=1)

    def fit_rejection(self, vga_code):
        self.forward(VGA, vga_settled=0)
        return self.until_decision(sig_det=1, vga_settled=0, vga_code=vga_code)

    def settle(self):
        self.forward(TRACK)
        while not self.seq.found:
            if self.step(sig_det=1, loop_lock=1, cdr_lock=1):
                raise ValueError("decision before the lane settled")

    def host_commit(self):
        self.preset_flag = 0

    def restart(self):
        """CMD.SEQ_RESTART, or the rise of CTRL.SEQ_EN, and the drain."""
        self.step(restart=1, sig_det=0)
        self.forward(SIGDET, sig_det=0)

    # -------------------------------------------------------------------------
    # Status
    # -------------------------------------------------------------------------
    @property
    def timeouts(self):
        return self.seq.timeouts

    def status(self, state=None):
        """SEQ_STATUS word, in the model's state or a given state code."""
        seq = self.seq
        state = seq.state if state is None else state
        search = int(state != IDLE and self.inputs.search_en
                     and self.preset_flag and not seq.found)
        return (state | self.preset_index << 4 | search << 6
                | self.preset_flag << 7 | seq.rollbacks << 8
                | seq.fallbacks << 16 | seq.timeouts << 24)
