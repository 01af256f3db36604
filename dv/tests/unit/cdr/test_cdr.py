# =============================================================================
# test_cdr.py : nt_cdr open loop in both rates against its own reference
# =============================================================================

from dataclasses import dataclass, field

import cocotb
import numpy as np

from nt_ref import pack
from nt_ref_cdr import EYE_SYMS, LockDetector, LoopFilter, SlipDetector, eye_count
from nt_unit_bench import UnitBench

# =============================================================================
# Constants
# =============================================================================
LOCK_DELAY = 3          # last counted cycle of a window to the lock flag
PIPELINE = 3            # word in to its update shown on o_integ
ERR_MAX = 2047
ERR_W = 12
VOTE_W = 9
TIMEOUT_MS = 600

R106 = 0
R212 = 1

CAPTURE = 1 << 3
PROMOTE = 1 << 2
RESTORE = 1 << 1
FALLBACK = 1 << 0


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# =============================================================================
# Stimulus
# =============================================================================
def random_word(rng, count):
    errors = rng.integers(-ERR_MAX - 1, ERR_MAX + 1, count)
    decisions = rng.integers(0, 4, count)
    return errors, decisions


def steady_word(rng, count, direction, mix=0.0):
    """Word whose symbols all vote one way (d = + + - - ..., e(n) = +/- d(n-1)).

    mix replaces that share of the symbols with random ones.
    """
    sign_d = np.tile([1, 1, -1, -1], count // 4)
    decisions = np.where(sign_d > 0, rng.integers(2, 4, count),
                         rng.integers(0, 2, count))
    previous = np.concatenate(([sign_d[-1]], sign_d[:-1]))
    sign_e = direction * previous
    magnitude = rng.integers(0, ERR_MAX, count)
    errors = np.where(sign_e > 0, magnitude, -magnitude - 1)
    if mix:
        chosen = rng.random(count) < mix
        errors = np.where(chosen, rng.integers(-ERR_MAX - 1, ERR_MAX + 1, count),
                          errors)
        decisions = np.where(chosen, rng.integers(0, 4, count), decisions)
    return errors, decisions


def vote_word(rng, count, vote, carry):
    """Word whose summed vote is exactly vote, given the carried e and d.

    Symbol n votes (sgn(e(n)) sgn(d(n-1)) - sgn(e(n-1)) sgn(d(n))) / 2, so
    d(n) fixes the second product and e(n) then picks the vote.
    """
    wanted = np.zeros(count, dtype=np.int64)
    wanted[rng.permutation(count)[:abs(vote)]] = 1 if vote > 0 else -1
    previous_e = 1 if carry[0] >= 0 else -1
    previous_d = 1 if carry[1] >= 2 else -1
    errors = np.zeros(count, dtype=np.int64)
    decisions = np.zeros(count, dtype=np.int64)
    for n, want in enumerate(wanted.tolist()):
        if want:
            sign_d = -want * previous_e
            sign_e = want * previous_d
        else:
            sign_d = 1 if rng.random() < 0.5 else -1
            sign_e = previous_e * sign_d * previous_d
        decisions[n] = rng.integers(2, 4) if sign_d > 0 else rng.integers(0, 2)
        magnitude = int(rng.integers(0, ERR_MAX))
        errors[n] = magnitude if sign_e > 0 else -magnitude - 1
        previous_e, previous_d = sign_e, sign_d
    return errors, decisions


def shape_errors(word, rng, wide, threshold):
    """Word with its error signs kept and a share wide of abs(e) > threshold."""
    errors, decisions = word
    count = len(errors)
    negative = errors < 0
    chosen = rng.random(count) < wide
    narrow = np.where(negative, rng.integers(1, threshold + 1, count),
                      rng.integers(0, threshold + 1, count))
    magnitude = np.where(chosen, rng.integers(threshold + 1, ERR_MAX + 1, count), narrow)
    return np.where(negative, -magnitude, magnitude), decisions


# =============================================================================
# Reference of the rate
# =============================================================================
def active_vote(errors, decisions, carry, rate):
    """Word vote V over the active symbols given, and the carry of the last.

    The sum saturates to 8 bits in R106 and to 9 bits in R212, so V keeps its
    range per symbol.
    """
    sign_e = [1 if e >= 0 else -1 for e in errors.tolist()]
    sign_d = [1 if d >= 2 else -1 for d in decisions.tolist()]
    previous_e = 1 if carry[0] >= 0 else -1
    previous_d = 1 if carry[1] >= 2 else -1
    total = 0
    for e, d in zip(sign_e, sign_d):
        total += (e * previous_d - previous_e * d) // 2
        previous_e, previous_d = e, d
    limit = 1 << (VOTE_W - 1 if rate == R212 else VOTE_W - 2)
    vote = min(max(total, -limit), limit - 1)
    return vote, (int(errors[-1]), int(decisions[-1]))


def slip_vote(theta):
    """S-curve of the reference channel, coarsely: word vote at phase theta."""
    wrapped = (theta + 32) % 64 - 32
    if -16 <= wrapped < 0:
        return 40
    if 0 <= wrapped < 20:
        return -50
    return -10


# =============================================================================
# Bench
# =============================================================================
@dataclass
class Controls:
    enable: int = 1
    track: int = 0
    hold: int = 0
    kp_acq: int = 12
    ki_acq: int = 4
    kp_trk: int = 10
    ki_trk: int = 2
    fd_step: int = 4
    fd_thr: int = 4
    bal_lock: int = 8
    bal_unlock: int = 32
    mov_lock: int = 16
    mov_unlock: int = 128
    lock_win: int = 6
    eye_thr: int = 0
    eye_lock: int = 32
    eye_unlock: int = 64


@dataclass
class Stage:
    vote: int
    valid: bool
    kp: int = 0
    ki: int = 0
    track: int = 0
    eye: int = 0


@dataclass
class Expected:
    code: int
    integ: int
    vote: int
    lock: int
    lol: int
    loop_lock: int
    notes: list = field(default_factory=list)


class Bench(UnitBench):
    """Cycle model of nt_cdr built from the model's parts.

    A word presented in cycle t forms its vote in t, takes its gains in
    t + 1 and updates the loop in t + 2 when it is valid, the loop is
    enabled and not held. The code and integrator show the update from
    t + 3. The lock flag and the loss-of-lock pulse follow the last counted
    cycle of a window by three cycles.
    """

    def __init__(self, dut, test, seed, max_cycles, rate=R106):
        super().__init__(dut, test, seed, max_cycles)
        self.width = len(dut.i_err) // ERR_W
        self.set_rate(rate)
        self.idle_rng = np.random.default_rng(seed + 1)
        self.ctrl = Controls()
        self.model_reset()
        self.locks = 0
        self.losses = 0
        self.clamped = {1: 0, -1: 0}
        self.held = {1: 0, -1: 0}
        self.wraps = {1: 0, -1: 0}
        self.codes = []
        self.steps = {1: 0, -1: 0}
        self.steps_dropped = 0

    def set_rate(self, rate):
        """Rate in force; change it only for a cycle with a lane reset.

        Every threshold compared with V is doubled in R212 but the balance
        thresholds, which are four times larger, and the idle upper half of
        an R106 word carries its own noise.
        """
        self.rate = rate
        self.active = self.width if rate == R212 else self.width // 2
        self.scale = 2 if rate == R212 else 1
        self.balance_scale = 4 if rate == R212 else 1

    def model_lane_reset(self):
        """State after a lane reset: everything cleared but the phase."""
        phase = self.loop.phase
        self.model_reset()
        self.loop.phase = phase

    def model_reset(self):
        self.carry = (0, 0)
        self.stage1 = Stage(0, False)
        self.stage2 = Stage(0, False)
        self.loop = LoopFilter()
        self.slip_detector = SlipDetector()
        self.candidate = 0
        self.last_good = 0
        self.lock = None
        self.lock_params = None
        self.lock_flag = 0
        self.loop_flag = 0
        self.lol = 0
        self.events = {}

    def drive_idle(self):
        self.dut.i_lane_rst_n.value = 0
        self.drive(np.zeros(self.active, dtype=np.int64),
                   np.zeros(self.active, dtype=np.int64), 0, 0)

    def drive(self, errors, decisions, valid, snap):
        dut = self.dut
        ctrl = self.ctrl
        idle = self.width - self.active
        if idle:
            idle_errors, idle_decisions = random_word(self.idle_rng, idle)
            errors = np.concatenate((errors, idle_errors))
            decisions = np.concatenate((decisions, idle_decisions))
        dut.i_rate.value = self.rate
        dut.i_err.value = pack(errors, ERR_W)
        dut.i_dec.value = pack(decisions, 2)
        dut.i_valid.value = int(valid)
        dut.i_enable.value = ctrl.enable
        dut.i_track.value = ctrl.track
        dut.i_hold.value = ctrl.hold
        dut.i_kp_acq.value = ctrl.kp_acq
        dut.i_ki_acq.value = ctrl.ki_acq
        dut.i_kp_trk.value = ctrl.kp_trk
        dut.i_ki_trk.value = ctrl.ki_trk
        dut.i_fd_step.value = ctrl.fd_step
        dut.i_fd_thr.value = ctrl.fd_thr
        dut.i_bal_lock.value = ctrl.bal_lock
        dut.i_bal_unlock.value = ctrl.bal_unlock
        dut.i_mov_lock.value = ctrl.mov_lock
        dut.i_mov_unlock.value = ctrl.mov_unlock
        dut.i_lock_win.value = ctrl.lock_win
        dut.i_eye_thr.value = ctrl.eye_thr
        dut.i_eye_lock.value = ctrl.eye_lock
        dut.i_eye_unlock.value = ctrl.eye_unlock
        dut.i_snap.value = snap

    # -------------------------------------------------------------------------
    # Model of one cycle
    # -------------------------------------------------------------------------
    def lock_detector(self):
        ctrl = self.ctrl
        params = (ctrl.lock_win, ctrl.bal_lock, ctrl.bal_unlock,
                  ctrl.mov_lock, ctrl.mov_unlock, ctrl.eye_thr != 0,
                  ctrl.eye_lock, ctrl.eye_unlock)
        if self.lock is None or params != self.lock_params:
            if self.lock is not None and self.lock.count:
                self.fail("bench: lock settings changed inside a window",
                          "a disabled cycle first", params)
            old = self.lock
            win, bal_lock, bal_unlock, *rest = params
            self.lock = LockDetector(win, bal_lock * self.balance_scale,
                                     bal_unlock * self.balance_scale,
                                     *rest, eye_syms=min(EYE_SYMS, self.width // 2))
            if old is not None:
                for name in ("loop_locked", "eye_open", "loop_run", "eye_run"):
                    setattr(self.lock, name, getattr(old, name))
            self.lock_params = params
        return self.lock

    def model_outputs(self):
        """Outputs of this cycle."""
        self.lock_flag, self.lol, self.loop_flag = self.events.pop(
            self.cycle, (self.lock_flag, 0, self.loop_flag))
        return Expected(self.loop.code, self.loop.integ, self.stage2.vote,
                        self.lock_flag, self.lol, self.loop_flag)

    def model_cycle(self, errors, decisions, valid, snap):
        """Outputs of this cycle, then the state at its end."""
        ctrl = self.ctrl
        cycle = self.cycle
        expected = self.model_outputs()

        # update stage: the word of cycle t - 2
        word = self.stage2
        integ_before = self.loop.integ
        counted = word.valid and ctrl.enable
        if not ctrl.enable or word.track or self.loop_flag:
            self.slip_detector.clear()
        step = 0
        if counted and not ctrl.hold:
            if not (word.track or self.loop_flag):
                step = self.slip_detector.step(word.vote, ctrl.fd_step,
                                                 ctrl.fd_thr * self.scale)
                if step:
                    self.steps[1 if step > 0 else -1] += 1
            increment = word.vote * (1 << word.kp) + integ_before
            direction = 1 if increment > 0 else -1
            if abs(increment) > (1 << 24):
                self.clamped[direction] += 1
                if word.vote * direction > 0:
                    self.held[direction] += 1
                if step * direction > 0:
                    self.steps_dropped += 1
            before = self.loop.code
            self.loop.update(word.vote, word.kp, word.ki, step)
            if before == 127 and self.loop.code == 0:
                self.wraps[1] += 1
            if before == 0 and self.loop.code == 127:
                self.wraps[-1] += 1
        if snap & FALLBACK:
            self.loop.integ = 0
        elif snap & RESTORE:
            self.loop.integ = self.last_good
        if snap & PROMOTE:
            self.last_good = self.candidate
        if snap & CAPTURE:
            self.candidate = integ_before

        # lock detector
        if not ctrl.enable:
            detector = self.lock_detector()
            detector.disable()
            self.events = {}
            self.events[cycle + 1] = (0, 0, 0)
        elif counted:
            detector = self.lock_detector()
            locked_before = detector.locked
            lost = detector.update(word.vote, integ_before, self.loop.integ,
                                   word.eye)
            if detector.count == 0:
                self.events[cycle + LOCK_DELAY] = (int(detector.locked),
                                                   int(lost),
                                                   int(detector.loop_locked))
                self.locks += int(detector.locked and not locked_before)
                self.losses += int(lost)

        # sum stage: gains of this cycle
        kp, ki = ((ctrl.kp_trk, ctrl.ki_trk) if ctrl.track
                  else (ctrl.kp_acq, ctrl.ki_acq))
        self.stage2 = Stage(self.stage1.vote, self.stage1.valid, kp, ki,
                            ctrl.track, self.stage1.eye)

        # vote stage and eye count
        vote, carry = active_vote(errors, decisions, self.carry, self.rate)
        if valid:
            self.carry = carry
        self.stage1 = Stage(vote, bool(valid), eye=eye_count(errors, ctrl.eye_thr))
        return expected

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    async def step(self, word=None, valid=True, snap=0, reset=False, lane_reset=False):
        """One cycle; reset is the block reset, lane_reset the lane reset alone."""
        await self.next_cycle()
        dut = self.dut
        if word is None:
            word = random_word(self.rng, self.active)
        errors, decisions = word

        if reset:
            self.model_reset()
            self.expected = None
            self.codes = []
        elif lane_reset:
            # the outputs of the lane reset cycle still show the state before
            self.expected = self.model_outputs()
            self.check()
            self.model_lane_reset()
        else:
            self.expected = self.model_cycle(errors, decisions, valid, snap)
            self.check()
        dut.i_rst_n.value = int(not reset)
        dut.i_lane_rst_n.value = int(not (reset or lane_reset))
        self.drive(errors, decisions, valid, snap)

    def check(self):
        dut = self.dut
        expected = self.expected
        seen = (dut.o_pi_code.value.to_unsigned(),
                to_signed(dut.o_integ.value.to_unsigned(), 27),
                to_signed(dut.o_vote.value.to_unsigned(), VOTE_W),
                int(dut.o_lock.value), int(dut.o_lol.value),
                int(dut.o_loop_lock.value))
        wanted = (expected.code, expected.integ, expected.vote, expected.lock,
                  expected.lol, expected.loop_lock)
        names = ("o_pi_code", "o_integ", "o_vote", "o_lock", "o_lol", "o_loop_lock")
        for name, want, got in zip(names, wanted, seen):
            if want != got:
                self.fail(f"{name} (controls {self.ctrl})", want, got)
        self.codes.append(seen[0])
        if len(self.codes) > 1:
            step = (self.codes[-1] - self.codes[-2]) % 128
            if step not in (0, 1, 127):
                self.fail("PI code step", "-1, 0 or +1", step)

    async def run(self, count, word=None, valid_prob=1.0):
        for _ in range(count):
            stimulus = word() if callable(word) else word
            await self.step(stimulus, valid=self.rng.random() < valid_prob)

    async def vote(self, vote, valid=True, snap=0, wide=None):
        """One word with the given summed vote, and a share of wide errors."""
        word = vote_word(self.rng, self.active, vote, self.carry)
        if wide is not None:
            word = shape_errors(word, self.rng, wide, max(self.ctrl.eye_thr, 1))
        await self.step(word, valid=valid, snap=snap)

    def steady(self, direction, mix=0.0):
        return steady_word(self.rng, self.active, direction, mix)

    async def slip(self, cycles, direction, rate, theta=-8.0, noise=6):
        """Votes of a phase slipping rate steps a cycle; returns the end phase.

        The votes of the slip follow the active symbol count.
        """
        for _ in range(cycles):
            vote = slip_vote(theta) + int(self.rng.integers(-noise, noise + 1))
            await self.vote(vote * self.scale)
            theta += direction * rate
        return theta

    async def settle(self):
        """Invalid words until the pipeline and lock events are empty."""
        for _ in range(LOCK_DELAY + 2):
            await self.step(valid=False)

    def summary(self):
        self.dut._log.info(
            f"{self.test}: {self.cycle} cycles, clamped +{self.clamped[1]} "
            f"-{self.clamped[-1]}, held +{self.held[1]} -{self.held[-1]}, "
            f"wraps +{self.wraps[1]} -{self.wraps[-1]}, locks {self.locks}, "
            f"losses {self.losses}, slip steps +{self.steps[1]} -{self.steps[-1]}, "
            f"dropped in the clamp {self.steps_dropped}")


# =============================================================================
# Tests
# =============================================================================
def case_name(test, rate):
    return test + ("_r212" if rate == R212 else "")


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_random_words(dut):
    """Random words and gaps with random gains, holds and profile changes."""
    await random_words(dut, R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_random_words_r212(dut):
    """The same in R212, all symbols active."""
    await random_words(dut, R212)


async def random_words(dut, rate):
    bench = Bench(dut, case_name("test_random_words", rate), 3101, max_cycles=1400, rate=rate)
    await bench.start()
    for _ in range(1200):
        ctrl = bench.ctrl
        if bench.rng.random() < 0.05:
            ctrl.kp_acq, ctrl.kp_trk = (int(v) for v in bench.rng.integers(0, 20, 2))
            ctrl.ki_acq, ctrl.ki_trk = (int(v) for v in bench.rng.integers(0, 16, 2))
        ctrl.track = int(bench.rng.random() < 0.5)
        ctrl.hold = int(bench.rng.random() < 0.1)
        mix = float(bench.rng.random())
        direction = 1 if bench.rng.random() < 0.5 else -1
        await bench.step(bench.steady(direction, mix),
                         valid=bench.rng.random() < 0.9)
    bench.summary()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_clamp_and_integrator_hold(dut):
    """Large gains clamp the increment both ways and hold the integrator."""
    await clamp_and_integrator_hold(dut, R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_clamp_and_integrator_hold_r212(dut):
    """The same in R212, all symbols active."""
    await clamp_and_integrator_hold(dut, R212)


async def clamp_and_integrator_hold(dut, rate):
    bench = Bench(dut, case_name("test_clamp_and_integrator_hold", rate), 3102, max_cycles=1400, rate=rate)
    await bench.start()
    ctrl = bench.ctrl
    for kp, ki in ((24, 20), (31, 31), (0, 31), (20, 0), (26, 26), (5, 22)):
        ctrl.kp_acq, ctrl.ki_acq = kp, ki
        for direction in (1, -1, 1):
            await bench.run(40, word=lambda d=direction: bench.steady(d, 0.2))
        await bench.run(20)
    if min(bench.held.values()) < 20 or min(bench.clamped.values()) < 20:
        bench.fail("clamped and held cycles each way", ">= 20",
                   (bench.clamped, bench.held))
    bench.summary()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_code_wrap(dut):
    """The code wraps 127 to 0 and 0 to 127, at one step a cycle."""
    await code_wrap(dut, R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_code_wrap_r212(dut):
    """The same in R212, all symbols active."""
    await code_wrap(dut, R212)


async def code_wrap(dut, rate):
    bench = Bench(dut, case_name("test_code_wrap", rate), 3103, max_cycles=900, rate=rate)
    await bench.start()
    ctrl = bench.ctrl
    ctrl.kp_acq, ctrl.ki_acq = 25, 0
    await bench.run(140, word=lambda: bench.steady(1))
    await bench.run(280, word=lambda: bench.steady(-1))
    await bench.run(150, word=lambda: bench.steady(1))
    if min(bench.wraps.values()) < 1:
        bench.fail("wraps each way", ">= 1", bench.wraps)
    bench.summary()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_hold_and_disable(dut):
    """Hold and disable freeze the code and the integrator."""
    await hold_and_disable(dut, R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_hold_and_disable_r212(dut):
    """The same in R212, all symbols active."""
    await hold_and_disable(dut, R212)


async def hold_and_disable(dut, rate):
    bench = Bench(dut, case_name("test_hold_and_disable", rate), 3104, max_cycles=1200, rate=rate)
    await bench.start()
    ctrl = bench.ctrl
    ctrl.kp_acq, ctrl.ki_acq = 14, 12
    for _ in range(50):
        ctrl.hold = int(bench.rng.random() < 0.5)
        await bench.run(int(bench.rng.integers(1, 8)),
                        word=lambda: bench.steady(1, 0.3))
    ctrl.hold = 0
    for _ in range(40):
        ctrl.enable = int(bench.rng.random() < 0.5)
        await bench.run(int(bench.rng.integers(1, 8)),
                        word=lambda: bench.steady(-1, 0.3))
    ctrl.enable = 1
    await bench.run(30)
    bench.summary()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_lock_and_loss(dut):
    """Two good windows lock, a bad window loses lock with a pulse."""
    await lock_and_loss(dut, R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_lock_and_loss_r212(dut):
    """The same in R212, all symbols active."""
    await lock_and_loss(dut, R212)


async def lock_and_loss(dut, rate):
    bench = Bench(dut, case_name("test_lock_and_loss", rate), 3105, max_cycles=2400, rate=rate)
    await bench.start()
    ctrl = bench.ctrl
    ctrl.enable = 0
    ctrl.lock_win = 0
    ctrl.kp_acq, ctrl.ki_acq = 4, 0
    await bench.step()
    ctrl.enable = 1

    # balanced random votes lock, steady votes break the balance
    for _ in range(3):
        await bench.run(16 * 3, valid_prob=0.9)
        await bench.run(20, word=lambda: bench.steady(1))
    # integrator movement breaks lock with balanced votes
    ctrl.kp_acq, ctrl.ki_acq = 4, 4
    await bench.run(16 * 3)
    ctrl.ki_acq = 19
    await bench.run(16 * 2, word=lambda: bench.steady(-1, 0.8))
    ctrl.ki_acq = 0
    await bench.run(16 * 3)

    # windows that are neither good nor bad keep lock but reset the count
    ctrl.enable = 0
    await bench.step()
    ctrl.bal_lock, ctrl.bal_unlock = 2, 60
    ctrl.enable = 1
    for mix in (1.0, 0.6, 0.3, 1.0, 1.0, 0.2, 1.0):
        await bench.run(16, word=lambda m=mix: bench.steady(1, m))

    # disabling clears lock without a pulse
    ctrl.enable = 0
    await bench.step()
    ctrl.bal_lock, ctrl.bal_unlock = 8, 32
    ctrl.enable = 1
    await bench.run(16 * 3)
    ctrl.enable = 0
    await bench.run(3)
    ctrl.enable = 1

    # a longer window
    ctrl.enable = 0
    await bench.step()
    ctrl.lock_win = 2
    ctrl.enable = 1
    await bench.run(64 * 3)
    await bench.run(64, word=lambda: bench.steady(1, 0.5))
    await bench.settle()
    if bench.locks < 3 or bench.losses < 2:
        bench.fail("locks and losses of lock", ">= 3 and >= 2",
                   (bench.locks, bench.losses))
    bench.summary()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_snapshot_restore_fallback(dut):
    """Capture, promote, restore and fallback of the integrator."""
    await snapshot_restore_fallback(dut, R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_snapshot_restore_fallback_r212(dut):
    """The same in R212, all symbols active."""
    await snapshot_restore_fallback(dut, R212)


async def snapshot_restore_fallback(dut, rate):
    bench = Bench(dut, case_name("test_snapshot_restore_fallback", rate), 3106, max_cycles=900, rate=rate)
    await bench.start()
    ctrl = bench.ctrl
    ctrl.kp_acq, ctrl.ki_acq = 8, 14
    await bench.run(30, word=lambda: bench.steady(1, 0.5))
    await bench.step(snap=CAPTURE)
    await bench.run(20, word=lambda: bench.steady(-1, 0.5))
    await bench.step(snap=PROMOTE)
    await bench.run(20, word=lambda: bench.steady(-1, 0.5))
    await bench.step(snap=RESTORE)
    await bench.run(10)
    await bench.step(snap=FALLBACK)
    await bench.run(10, word=lambda: bench.steady(1, 0.5))
    await bench.step(snap=RESTORE | FALLBACK)
    await bench.run(10, word=lambda: bench.steady(1, 0.5))

    # commands in hold, invalid and disabled cycles
    for hold, valid, enable in ((1, 1, 1), (0, 0, 1), (0, 1, 0)):
        ctrl.hold, ctrl.enable = hold, enable
        await bench.step(snap=CAPTURE, valid=valid)
        await bench.step(snap=PROMOTE, valid=valid)
        ctrl.hold, ctrl.enable = 0, 1
        await bench.run(15, word=lambda: bench.steady(1, 0.5))
        await bench.step(snap=RESTORE)
        await bench.run(5)

    # random commands one at a time
    for _ in range(200):
        snap = int(bench.rng.choice([0, 0, 0, CAPTURE, PROMOTE, RESTORE,
                                     FALLBACK]))
        await bench.step(bench.steady(int(bench.rng.choice([-1, 1])),
                                     0.5), snap=snap)
    bench.summary()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_reset_mid_traffic(dut):
    """Resets of one to three cycles clear the votes, loop and lock."""
    await reset_mid_traffic(dut, R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_reset_mid_traffic_r212(dut):
    """The same in R212, all symbols active."""
    await reset_mid_traffic(dut, R212)


async def reset_mid_traffic(dut, rate):
    bench = Bench(dut, case_name("test_reset_mid_traffic", rate), 3107, max_cycles=1400, rate=rate)
    await bench.start()
    ctrl = bench.ctrl
    ctrl.lock_win = 0
    ctrl.kp_acq, ctrl.ki_acq = 12, 10
    for length in (1, 2, 3):
        for distance in range(1, 8):
            await bench.run(40, valid_prob=0.9)
            await bench.run(distance, word=lambda: bench.steady(1))
            for _ in range(length):
                await bench.step(reset=True)
            await bench.run(10, word=lambda: bench.steady(-1, 0.5))
    bench.summary()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_lane_reset_keeps_phase(dut):
    """A lane reset, with or without a rate change, keeps the code and clears the rest."""
    bench = Bench(dut, "test_lane_reset_keeps_phase", 3117, max_cycles=3000)
    await bench.start()
    ctrl = bench.ctrl
    ctrl.lock_win = 0
    # R106 to R212, a restart in R212, back to R106, and two lane resets in
    # a row in R106
    rounds = ((R212, 1, 1), (R212, -1, 1), (R106, 1, 1), (R106, -1, 2))
    for new_rate, direction, length in rounds:
        # walk the code away from 0, then build up I and its copies
        ctrl.kp_acq, ctrl.ki_acq = 25, 0
        await bench.run(int(bench.rng.integers(30, 50)),
                        word=lambda d=direction: bench.steady(d))
        ctrl.kp_acq, ctrl.ki_acq = 0, 12
        for _ in range(20):
            await bench.vote(40 * direction * bench.scale)
        await bench.step(snap=CAPTURE)
        await bench.step(snap=PROMOTE)

        # lock on balanced votes, then walk the code again so that the
        # update stage holds a clamped step at the lane reset
        ctrl.kp_acq, ctrl.ki_acq = 4, 0
        await bench.run(16 * 5, valid_prob=0.9)
        if not bench.lock_flag or bench.loop.integ == 0:
            bench.fail("lock and a non-zero integrator before the lane reset",
                       "both", (bench.lock_flag, bench.loop.integ))
        ctrl.kp_acq = 25
        await bench.run(3, word=lambda d=direction: bench.steady(d))

        bench.set_rate(new_rate)
        await bench.step(bench.steady(direction), lane_reset=True)
        code = dut.o_pi_code.value.to_unsigned()
        if code == 0:
            bench.fail("code in the lane reset cycle", "not 0", code)
        for _ in range(length - 1):
            await bench.step(bench.steady(direction), lane_reset=True)
        await bench.step(bench.steady(direction))
        seen = (dut.o_pi_code.value.to_unsigned(),
                to_signed(dut.o_integ.value.to_unsigned(), 27),
                int(dut.o_lock.value), int(dut.o_loop_lock.value))
        if seen != (code, 0, 0, 0):
            bench.fail("o_pi_code, o_integ, o_lock and o_loop_lock after the lane reset",
                       (code, 0, 0, 0), seen)

        # the last-good copy was cleared too, and the loop runs on in the new rate
        await bench.step(snap=RESTORE)
        ctrl.kp_acq, ctrl.ki_acq = 14, 10
        await bench.run(40, word=lambda d=-direction: bench.steady(d, 0.3))
        await bench.run(20)
    bench.summary()


# -----------------------------------------------------------------------------
# Frequency acquisition
# -----------------------------------------------------------------------------
def acquire_gains(ctrl):
    ctrl.kp_acq, ctrl.ki_acq, ctrl.fd_step, ctrl.fd_thr = 15, 8, 4, 4


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_slipping_loop(dut):
    """Slips each way at several rates step the integrator against the slip."""
    await slipping_loop(dut, R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_slipping_loop_r212(dut):
    """The same in R212, all symbols active."""
    await slipping_loop(dut, R212)


async def slipping_loop(dut, rate):
    bench = Bench(dut, case_name("test_slipping_loop", rate), 3108, max_cycles=5000, rate=rate)
    await bench.start()
    ctrl = bench.ctrl
    acquire_gains(ctrl)
    for direction, rate in ((1, 0.5), (-1, 0.5), (1, 1.5), (-1, 1.0), (1, 0.2)):
        before = dict(bench.steps)
        integ = bench.loop.integ
        await bench.slip(int(4 * 64 / rate), direction, rate)
        # a late slip (direction +1) must lower I, an early one raise it
        against = bench.steps[-direction] - before[-direction]
        along = bench.steps[direction] - before[direction]
        if against < 2 or along:
            bench.fail(f"slip steps over four UIs slipping {direction:+d} at "
                       f"{rate} steps a cycle", "at least 2 against the slip, "
                       "none along it", (against, along))
        if (bench.loop.integ - integ) * direction >= 0:
            bench.fail("integrator moved against the slip", "yes",
                       (integ, bench.loop.integ))
        ctrl.enable = 0
        await bench.step()
        ctrl.enable = 1

    # steps off, and the track gains, leave the detector quiet
    before = dict(bench.steps)
    ctrl.fd_step = 0
    await bench.slip(600, 1, 0.5)
    ctrl.fd_step, ctrl.track = 4, 1
    await bench.slip(600, -1, 0.5)
    if bench.steps != before:
        bench.fail("slip steps with FD_STEP 0 or the track gains", "none",
                   (before, bench.steps))
    bench.summary()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_acquisition_handover(dut):
    """Slip steps stop when lock is declared, with no jump of phase or I."""
    await acquisition_handover(dut, R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_acquisition_handover_r212(dut):
    """The same in R212, all symbols active."""
    await acquisition_handover(dut, R212)


async def acquisition_handover(dut, rate):
    bench = Bench(dut, case_name("test_acquisition_handover", rate), 3109, max_cycles=3000, rate=rate)
    await bench.start()
    ctrl = bench.ctrl
    ctrl.enable = 0
    await bench.step()
    acquire_gains(ctrl)
    ctrl.lock_win = 0
    ctrl.enable = 1

    for direction in (-1, 1):
        # acquisition: the phase slips, then comes to rest at the lock point
        theta = await bench.slip(400, direction, 0.8)
        before = dict(bench.steps)
        if bench.steps[-direction] == 0:
            bench.fail("slip steps while acquiring", "some", bench.steps)
        previous = (bench.loop.phase, bench.loop.integ)
        jumps = []
        for index in range(200):
            await bench.vote(int(bench.rng.integers(-4, 5)))
            phase, integ = bench.loop.phase, bench.loop.integ
            if index < PIPELINE:
                # the last slip votes are still in the vote and sum stages
                previous = (phase, integ)
                continue
            # with |V| <= 4 at kp 15 and ki 8 no update moves further
            if (abs((phase - previous[0] + (1 << 30)) % (1 << 31) - (1 << 30))
                    > 4 * (1 << 15) + abs(previous[1])
                    or abs(integ - previous[1]) > 4 * (1 << 8)):
                jumps.append(bench.cycle)
            previous = (phase, integ)
        if not bench.lock_flag or jumps or bench.steps != before:
            bench.fail("lock after the slip stops, no step or jump from then",
                       "lock, no jump, no step",
                       (bench.lock_flag, jumps[:4], before, bench.steps))

        # a slip while locked takes no step until lock is lost
        locked_steps = dict(bench.steps)
        for _ in range(120):
            vote = slip_vote(theta) + int(bench.rng.integers(-6, 7))
            await bench.vote(vote * bench.scale)
            theta += direction * 0.8
            if bench.lock_flag and bench.steps != locked_steps:
                bench.fail("slip steps while locked", "none", bench.steps)
        if bench.lock_flag:
            bench.fail("lock lost by the slip", "lost", "held")
        await bench.slip(300, direction, 0.8, theta)
    if bench.losses < 2:
        bench.fail("losses of lock", ">= 2", bench.losses)
    bench.summary()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_false_lock(dut):
    """A fast slip averages its votes out over a window but never locks."""
    await false_lock(dut, R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_false_lock_r212(dut):
    """The same in R212, all symbols active."""
    await false_lock(dut, R212)


async def false_lock(dut, rate):
    bench = Bench(dut, case_name("test_false_lock", rate), 3110, max_cycles=4000, rate=rate)
    await bench.start()
    ctrl = bench.ctrl
    ctrl.enable = 0
    await bench.step()
    ctrl.kp_acq, ctrl.ki_acq, ctrl.fd_step = 15, 0, 0
    ctrl.enable = 1

    # one UI in 64 cycles: a 64-cycle window sums its two lobes to about
    # zero, while every 16-cycle block lies inside one lobe
    for win in (0, 2):
        ctrl.enable = 0
        await bench.step()
        ctrl.lock_win = win
        ctrl.enable = 1
        theta = -8.0
        for _ in range(16):
            for _ in range(64):
                vote = 40 if (theta + 32) % 64 - 32 < 0 else -40
                await bench.vote(vote * bench.scale)
                theta += 1.0
            if bench.lock_flag or bench.locks:
                bench.fail(f"lock on a slipping loop, window {win}",
                           "never", bench.cycle)
    bench.summary()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_integrator_200ppm(dut):
    """The integrator holds the +200 and -200 ppm values exactly."""
    await integrator_200ppm(dut, R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_integrator_200ppm_r212(dut):
    """The same in R212, all symbols active."""
    await integrator_200ppm(dut, R212)


async def integrator_200ppm(dut, rate):
    bench = Bench(dut, case_name("test_integrator_200ppm", rate), 3111, max_cycles=200, rate=rate)
    await bench.start()
    ctrl = bench.ctrl
    ctrl.kp_acq, ctrl.fd_step = 0, 0
    value = round(200e-6 * 160 * 64 * (1 << 24))
    for ppm in (200, -200):
        # I = -x 10^-6 160 64 2^24 tracks an offset of x ppm
        sign = -1 if ppm > 0 else 1
        ctrl.enable = 0
        await bench.step(valid=False, snap=FALLBACK)
        ctrl.enable = 1
        for vote, ki in ((98, 13), (77, 5), (26, 0), (64, 19)):
            ctrl.ki_acq = ki
            await bench.vote(sign * vote)
            await bench.vote(0, valid=False)
        for _ in range(3):
            await bench.vote(0, valid=False)
        seen = to_signed(dut.o_integ.value.to_unsigned(), 27)
        if value != 34_359_738 or seen != sign * value:
            bench.fail(f"o_integ, read as CDR_INTEG, at {ppm:+d} ppm",
                       sign * value, seen)
        dut._log.info(f"{ppm:+d} ppm: o_integ {seen}")
    bench.summary()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_random_slips(dut):
    """Random slips, gains, holds, gaps and track changes against the model."""
    await random_slips(dut, R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_random_slips_r212(dut):
    """The same in R212, all symbols active."""
    await random_slips(dut, R212)


async def random_slips(dut, rate):
    bench = Bench(dut, case_name("test_random_slips", rate), 3112, max_cycles=4200, rate=rate)
    await bench.start()
    ctrl = bench.ctrl
    rng = bench.rng
    theta = 0.0
    for _ in range(16):
        ctrl.kp_acq = int(rng.integers(8, 21))
        ctrl.ki_acq = int(rng.integers(4, 19))
        ctrl.fd_step = int(rng.integers(0, 8))
        ctrl.fd_thr = int(rng.integers(3, 5))
        ctrl.track = int(rng.random() < 0.15)
        direction = 1 if rng.random() < 0.5 else -1
        rate = float(rng.uniform(0.3, 1.2))
        for _ in range(int(rng.integers(120, 300))):
            ctrl.hold = int(rng.random() < 0.08)
            ctrl.enable = int(rng.random() > 0.002)
            vote = slip_vote(theta) + int(rng.integers(-6, 7))
            await bench.vote(vote * bench.scale, valid=rng.random() < 0.9)
            theta += direction * rate
    if min(bench.steps.values()) < 10 or bench.steps_dropped < 1:
        bench.fail("slip steps each way and steps dropped in the clamp",
                   ">= 10 each way, >= 1 dropped",
                   (bench.steps, bench.steps_dropped))
    bench.summary()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_eye_lock_and_loss(dut):
    """A closed eye clears lock with a pulse and keeps the loop flag."""
    await eye_lock_and_loss(dut, R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_eye_lock_and_loss_r212(dut):
    """The same in R212, all symbols active."""
    await eye_lock_and_loss(dut, R212)


async def eye_lock_and_loss(dut, rate):
    bench = Bench(dut, case_name("test_eye_lock_and_loss", rate), 3113, max_cycles=1200, rate=rate)
    await bench.start()
    ctrl = bench.ctrl
    ctrl.enable = 0
    await bench.step()
    ctrl.lock_win = 0
    ctrl.kp_acq, ctrl.ki_acq = 4, 0
    ctrl.eye_thr, ctrl.eye_lock, ctrl.eye_unlock = 40, 32, 64
    ctrl.enable = 1

    async def spell(cycles, wide):
        for _ in range(cycles):
            await bench.vote(int(bench.rng.integers(-4, 5)), wide=wide)

    # open eye locks; a share of about 1/2 is bad and 1/5 is neither
    await spell(16 * 3, 0.03)
    if not bench.lock_flag:
        bench.fail("lock with balanced votes and an open eye", 1, 0)
    losses = bench.losses
    await spell(16 * 2, 0.5)
    if bench.lock_flag or not bench.loop_flag or bench.losses != losses + 1:
        bench.fail("closed eye: lock, loop flag, losses", (0, 1, losses + 1),
                   (bench.lock_flag, bench.loop_flag, bench.losses))
    await spell(16 * 3, 0.2)
    if bench.lock_flag:
        bench.fail("lock with a share between the thresholds", 0, 1)
    await spell(16 * 3, 0.0)
    if not bench.lock_flag:
        bench.fail("lock after two open windows", 1, 0)

    # every sample wide saturates the share; the eye test off ignores it
    await spell(16 * 2, 1.0)
    ctrl.enable = 0
    await bench.step()
    ctrl.eye_thr = 0
    ctrl.enable = 1
    await spell(16 * 3, 1.0)
    if not bench.lock_flag:
        bench.fail("lock with EYE_THR 0 and every error wide", 1, 0)
    await bench.settle()
    bench.summary()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_closed_eye_never_locks(dut):
    """Balanced votes at a closed eye, as on a mismatched channel, never lock."""
    await closed_eye_never_locks(dut, R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_closed_eye_never_locks_r212(dut):
    """The same in R212, all symbols active."""
    await closed_eye_never_locks(dut, R212)


async def closed_eye_never_locks(dut, rate):
    bench = Bench(dut, case_name("test_closed_eye_never_locks", rate), 3114, max_cycles=3000, rate=rate)
    await bench.start()
    ctrl = bench.ctrl
    ctrl.enable = 0
    await bench.step()
    ctrl.lock_win = 2
    ctrl.kp_trk, ctrl.ki_trk, ctrl.track = 12, 4, 1
    ctrl.eye_thr = 40
    ctrl.enable = 1
    for _ in range(40 * 64):
        await bench.vote(int(bench.rng.integers(-8, 9)), wide=0.45)
        if bench.lock_flag:
            bench.fail("lock with a closed eye", "never", bench.cycle)
    if not bench.loop_flag:
        bench.fail("loop flag with balanced votes and a still integrator", 1, 0)
    bench.summary()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_slip_closes_eye(dut):
    """A locked loop that starts to slip loses lock when the phase crosses the closed eye."""
    await slip_closes_eye(dut, R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_slip_closes_eye_r212(dut):
    """The same in R212, all symbols active."""
    await slip_closes_eye(dut, R212)


async def slip_closes_eye(dut, rate):
    bench = Bench(dut, case_name("test_slip_closes_eye", rate), 3115, max_cycles=2500, rate=rate)
    await bench.start()
    ctrl = bench.ctrl
    ctrl.enable = 0
    await bench.step()
    ctrl.lock_win = 4
    ctrl.kp_trk, ctrl.ki_trk, ctrl.track = 12, 4, 1
    ctrl.eye_thr = 40
    # balance and movement alone would hold lock through this slip
    ctrl.bal_unlock, ctrl.mov_unlock = 255, 255
    ctrl.enable = 1
    for _ in range(256 * 3):
        await bench.vote(int(bench.rng.integers(-6, 7)), wide=0.04)
    if not bench.lock_flag:
        bench.fail("lock before the slip", 1, 0)

    # the phase walks one UI in 512 cycles; the eye is closed over a third
    theta = 0.0
    lost_at = None
    for _ in range(512):
        wrapped = (theta + 32) % 64 - 32
        closed = abs(wrapped) > 22
        await bench.vote(int(bench.rng.integers(-6, 7)), wide=0.55 if closed else 0.04)
        theta += 64 / 512
        if lost_at is None and not bench.lock_flag:
            lost_at = bench.cycle
    if lost_at is None or bench.losses != 1:
        bench.fail("one loss of lock during the slip", 1, bench.losses)
    dut._log.info(f"lock lost at cycle {lost_at}")
    bench.summary()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_random_eye(dut):
    """Random eye shares, thresholds and windows against the model."""
    await random_eye(dut, R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_random_eye_r212(dut):
    """The same in R212, all symbols active."""
    await random_eye(dut, R212)


async def random_eye(dut, rate):
    bench = Bench(dut, case_name("test_random_eye", rate), 3116, max_cycles=12000, rate=rate)
    await bench.start()
    ctrl = bench.ctrl
    rng = bench.rng
    ctrl.kp_acq, ctrl.ki_acq = 6, 2
    for _ in range(24):
        ctrl.enable = 0
        await bench.step()
        ctrl.lock_win = int(rng.integers(0, 3))
        ctrl.eye_thr = int(rng.choice([0, 1, 20, 40, 255]))
        ctrl.eye_lock = int(rng.choice([0, 16, 32, 64, 128]))
        ctrl.eye_unlock = min(255, ctrl.eye_lock + int(rng.integers(-16, 64)))
        ctrl.enable = 1
        # open and closed spells take turns, each two to three windows long
        for spell in range(int(rng.integers(3, 8))):
            wide = float(rng.choice([0.0, 0.05, 0.15] if spell % 2 == 0
                                    else [0.25, 0.5, 1.0]))
            for _ in range(int(rng.integers(2, 4)) * (16 << ctrl.lock_win)):
                await bench.vote(int(rng.integers(-5, 6)), wide=wide,
                                 valid=rng.random() < 0.95)
    await bench.settle()
    if bench.locks < 5 or bench.losses < 3:
        bench.fail("locks and losses of lock", ">= 5 and >= 3",
                   (bench.locks, bench.losses))
    bench.summary()
