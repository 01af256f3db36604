# =============================================================================
# test_seqprog.py : random loop status through the sequencer progress harness
# =============================================================================

import copy
from collections import deque
from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from nt_ref_seq import (CAPTURE, FALLBACK, IDLE, PROMOTE, RESTORE, STATE_NAME,
                        SeqInputs, Sequencer)

CLOCK_NS = 4
CYCLES = 60000


class Flag:
    """A status input that holds its level for random spells."""

    def __init__(self, rng, high, mean_spell):
        self.rng = rng
        self.high = high
        self.mean_spell = mean_spell
        self.value = 1
        self.left = 0

    def step(self):
        if self.left == 0:
            self.value = int(self.rng.random() < self.high)
            self.left = int(self.rng.geometric(1.0 / self.mean_spell))
        self.left -= 1
        return self.value


@cocotb.test()
async def test_random_status(dut):
    """Signal, lock and divergence in random spells, with restarts and resets."""
    rng = np.random.default_rng(4301)
    rate_rng = np.random.default_rng(4302)
    dut.i_rst_n.value = 0
    dut.i_rate.value = 0
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
    flags = {
        "i_sig_det": Flag(rng, 0.9, 800),
        "i_loop_lock": Flag(rng, 0.8, 300),
        "i_cdr_lock": Flag(rng, 0.7, 300),
        "i_diverged": Flag(rng, 0.1, 50),
        "i_vga_settled": Flag(rng, 0.5, 100),
        "i_mse_valid": Flag(rng, 0.2, 2),
        "i_preset": Flag(rng, 0.8, 6000),
        "i_search_en": Flag(rng, 0.8, 6000),
    }
    vga_walk = Flag(rng, 0.3, 400)
    for name in ("i_restart", "i_clear", "i_manual_cdr_en", "i_manual_track",
                 "i_manual_adapt", "i_manual_slice"):
        getattr(dut, name).value = 0
    dut.i_enable.value = 1
    dut.i_max_rollback.value = 3
    dut.i_search_tries.value = 1
    dut.i_mse.value = 0
    dut.i_mse_limit.value = 4096
    dut.i_mse_win.value = 0
    dut.i_lock_win.value = 0
    dut.i_sd_win.value = 0
    dut.i_small_timeouts.value = int(rng.integers(0, 16))
    dut.i_profile.value = int(rng.integers(0, 1 << 63))
    for cycle in range(CYCLES):
        await FallingEdge(dut.i_clk)
        in_reset = cycle < 3 or rng.random() < 0.0002
        dut.i_rst_n.value = 0 if in_reset else 1
        # the rate changes only in reset
        if in_reset:
            dut.i_rate.value = int(rate_rng.integers(0, 2))
        for name, flag in flags.items():
            getattr(dut, name).value = flag.step()
        dut.i_restart.value = int(rng.random() < 0.0005)
        dut.i_clear.value = int(rng.random() < 0.001)
        dut.i_mse.value = int(rng.integers(0, 8192))
        dut.i_committed_vga.value = 32 if rng.random() < 0.99 else int(rng.integers(0, 64))
        dut.i_vga_code.value = int(rng.integers(0, 64)) if vga_walk.step() else 32
        if rng.random() < 0.002:
            dut.i_small_timeouts.value = int(rng.integers(0, 16))
            dut.i_profile.value = int(rng.integers(0, 1 << 63))
            dut.i_max_rollback.value = int(rng.integers(0, 5))
            dut.i_search_tries.value = int(rng.integers(0, 4))
    await RisingEdge(dut.i_clk)


# -----------------------------------------------------------------------------
# Directed preset search cases
# -----------------------------------------------------------------------------
# Encodings of the States table and the snapshot command bits
SIGDET, VGA, CDR, STAGE0, STAGE1, TRACK = 2, 3, 4, 5, 6, 7
RESTORE_BIT = 1
FALLBACK_BIT = 0
ALL_TIMEOUTS_256 = 0xF   # every timeout field 1, so 256 cycles
MSE_PERIOD = 16
STAGE_DWELL = 8 * 16     # STAGE_WINDOWS x 2^(adapt_win + 4), adapt_win 0
STAGE_TIMEOUT = 256


async def start_search(dut, max_rollback, tries):
    """Reset, then run the sequencer on presets with a fixed profile."""
    for name in ("i_restart", "i_clear", "i_manual_cdr_en", "i_manual_track",
                 "i_manual_adapt", "i_manual_slice", "i_diverged", "i_mse",
                 "i_mse_valid", "i_mse_win", "i_lock_win", "i_sd_win", "i_profile", "i_rate"):
        getattr(dut, name).value = 0
    dut.i_enable.value = 1
    dut.i_sig_det.value = 1
    dut.i_vga_settled.value = 1
    dut.i_preset.value = 1
    dut.i_search_en.value = 1
    dut.i_vga_code.value = 32
    dut.i_committed_vga.value = 32
    dut.i_mse_limit.value = 4096
    dut.i_small_timeouts.value = ALL_TIMEOUTS_256
    dut.i_max_rollback.value = max_rollback
    dut.i_search_tries.value = tries
    dut.i_rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


class Events:
    """Load pulses, restores and timeouts seen on the harness, by cycle."""

    def __init__(self):
        self.loads = []
        self.restores = []
        self.timeouts = []
        self.load_from = []

    def sample(self, dut, cycle, state_before):
        snap = int(dut.snap.value)
        if int(dut.load.value):
            self.loads.append(cycle)
            self.load_from.append(state_before)
        if snap >> RESTORE_BIT & 1:
            self.restores.append(cycle)
        if int(dut.timeout_event.value):
            self.timeouts.append(cycle)


async def run_search(dut, cycles, lock_rule):
    """Run a directed case; lock_rule(state, track_cycles) gives the two lock inputs."""
    events = Events()
    state_before = 0
    track_cycles = 0
    for cycle in range(cycles):
        await FallingEdge(dut.i_clk)
        state = int(dut.state.value)
        events.sample(dut, cycle, state_before)
        track_cycles = track_cycles + 1 if state == TRACK else 0
        loop_lock, cdr_lock = lock_rule(state, track_cycles)
        dut.i_loop_lock.value = loop_lock
        dut.i_cdr_lock.value = cdr_lock
        dut.i_mse_valid.value = int(cycle % MSE_PERIOD == 0)
        state_before = state
    return events


@cocotb.test()
async def test_tries_per_preset(dut):
    """CDR that never locks: timeouts per load are min(max(N, 1), MAX_ROLLBACK + 1)."""
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
    failures = []
    for max_rollback, tries in ((0, 2), (0, 3), (1, 2), (1, 3), (4, 0), (4, 1), (4, 3), (2, 3)):
        await start_search(dut, max_rollback, tries)
        events = await run_search(dut, 6000, lambda state, track: (0, 0))
        expected = min(max(tries, 1), max_rollback + 1)
        counts = []
        for first, last in zip(events.loads, events.loads[1:]):
            counts.append(sum(1 for t in events.timeouts if first < t <= last))
        dut._log.info(f"MAX_ROLLBACK {max_rollback}, SEARCH_TRIES {tries}: "
                      f"{len(events.loads)} loads, timeouts per load {counts}")
        if len(counts) < 3 or any(count != expected for count in counts):
            failures.append(f"MAX_ROLLBACK {max_rollback}, SEARCH_TRIES {tries}: "
                            f"expected {expected} timeouts per load, seen {counts}")
    assert not failures, "; ".join(failures)


@cocotb.test()
async def test_stage_failure_steps(dut):
    """Loop flag with a closed eye: each STAGE1 timeout loads the next preset."""
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
    await start_search(dut, 4, 1)
    events = await run_search(dut, 4000, lambda state, track: (1, 0))
    # SIGDET 2, VGA 1, CDR 1, STAGE0 dwell, STAGE1 timeout
    expected = 2 + 1 + 1 + STAGE_DWELL + STAGE_TIMEOUT
    gaps = [b - a for a, b in zip(events.loads, events.loads[1:])]
    dut._log.info(f"loads at {events.loads}, gaps {gaps}, restores {events.restores}")
    assert len(gaps) >= 3, f"at least four loads in 4000 cycles, seen {events.loads}"
    assert all(gap == expected for gap in gaps), f"load every {expected} cycles, seen {gaps}"
    assert all(state == STAGE1 for state in events.load_from), \
        f"every load decided in STAGE1, seen states {events.load_from}"
    assert not events.restores, f"no restore while searching, seen {events.restores}"
    assert set(events.loads) <= set(events.timeouts), "every load carries its STAGE1 timeout"


@cocotb.test()
async def test_track_failure_steps(dut):
    """Lock lost in TRACK before the lane settles: the next preset is loaded."""
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
    await start_search(dut, 4, 1)
    events = await run_search(dut, 4000, lambda state, track: (1, int(track < 10)))
    gaps = [b - a for a, b in zip(events.loads, events.loads[1:])]
    dut._log.info(f"loads at {events.loads}, gaps {gaps}, restores {events.restores}")
    assert len(gaps) >= 3, f"at least four loads in 4000 cycles, seen {events.loads}"
    assert all(state == TRACK for state in events.load_from), \
        f"every load decided in TRACK, seen states {events.load_from}"
    assert not events.restores, f"no restore while searching, seen {events.restores}"
    assert not set(events.loads) & set(events.timeouts), "a loss of lock is no timeout"


# -----------------------------------------------------------------------------
# Directed fit check cases
# -----------------------------------------------------------------------------
PRESET_VGA = 32
STEP_CYCLES = 8          # one VGA step every 8 cycles of VGA adaptation
FIT_BELOW = 5
FIT_ABOVE = 7
FIT_ROUND = 3
ADAPTING = (VGA, CDR)


async def run_fit(dut, cycles, offset_limit, restart_at=None, direction=-1,
                  settled_after=None):
    """A VGA that walks away from the preset code by one code every STEP_CYCLES
    cycles in VGA and CDR, up to offset_limit codes, and a CDR that never locks.
    offset_limit is one number, or one per preset in ladder order from P0.
    direction -1 walks down and +1 up. With settled_after, i_vga_settled rises
    after that many VGA cycles, so VGA ends before the walk does.
    Returns the load and restore cycles with the states they were decided in."""
    limits = offset_limit if isinstance(offset_limit, (list, tuple)) else [offset_limit] * 3
    loads, restores, timeouts = [], [], []
    state_before = 0
    vga_cycles = 0
    dut.i_committed_vga.value = PRESET_VGA
    dut.i_vga_code.value = PRESET_VGA
    dut.i_vga_settled.value = 0
    dut.i_loop_lock.value = 0
    dut.i_cdr_lock.value = 0
    for cycle in range(cycles):
        await FallingEdge(dut.i_clk)
        state = int(dut.state.value)
        snap = int(dut.snap.value)
        if int(dut.load.value):
            loads.append((cycle, state_before))
        if snap >> RESTORE_BIT & 1:
            restores.append((cycle, state_before))
        if int(dut.timeout_event.value):
            timeouts.append(cycle)
        adapting = state in ADAPTING and state_before in ADAPTING
        vga_cycles = vga_cycles + 1 if adapting else 0
        # A restore or load puts the committed code back on the live bank
        if snap or int(dut.load.value):
            vga_cycles = 0
        offset = min(vga_cycles // STEP_CYCLES, limits[len(loads) % 3])
        dut.i_vga_code.value = PRESET_VGA + direction * offset
        if settled_after is not None:
            dut.i_vga_settled.value = int(state == VGA and vga_cycles >= settled_after)
        dut.i_restart.value = int(cycle == restart_at)
        dut.i_mse_valid.value = int(cycle % MSE_PERIOD == 0)
        state_before = state
    return loads, restores, timeouts


def load_states(loads):
    return [state for _, state in loads]


@cocotb.test()
async def test_fit_rejection_round(dut):
    """VGA 10 codes off: three fit rejections, then CDR tries alone until a restart."""
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
    await start_search(dut, 4, 1)
    restart_at = 3000
    loads, restores, timeouts = await run_fit(dut, 4000, 10, restart_at)
    dut._log.info(f"loads {loads}, restores {restores}, timeouts {timeouts}")
    before = load_states([load for load in loads if load[0] <= restart_at])
    after = load_states([load for load in loads if load[0] > restart_at])
    assert len(before) >= 6, f"at least six loads before the restart, seen {before}"
    assert before[:FIT_ROUND] == [VGA] * FIT_ROUND and set(before[FIT_ROUND:]) == {CDR}, \
        f"three fit loads, then CDR loads alone, seen {before}"
    assert after[:FIT_ROUND] == [VGA] * FIT_ROUND, \
        f"the restart turns the fit check on again, seen {after}"
    assert not restores, f"no restore with one try per preset, seen {restores}"
    # The code leaves the window with its sixth step down, in the VGA cycle
    # 6 x STEP_CYCLES after the first, and the next VGA begins 3 cycles later.
    fit_gap = (FIT_BELOW + 1) * STEP_CYCLES + 3
    gaps = [b[0] - a[0] for a, b in zip(loads, loads[1:]) if a[1] == VGA and b[1] == VGA]
    assert gaps and all(gap == fit_gap for gap in gaps), f"fit loads {fit_gap} apart, seen {gaps}"
    fit_cycles = {cycle for cycle, state in loads if state == VGA}
    assert not fit_cycles & set(timeouts), "a fit rejection is no timeout"


@cocotb.test()
async def test_fit_window_edge(dut):
    """VGA 5 codes below or 7 above fits, and every load comes from a CDR
    timeout; 6 codes below or 8 above is rejected."""
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
    for direction, edge in ((-1, FIT_BELOW), (1, FIT_ABOVE)):
        way = "up" if direction > 0 else "down"
        await start_search(dut, 4, 1)
        loads, restores, timeouts = await run_fit(dut, 3000, edge, direction=direction)
        dut._log.info(f"{edge} codes {way}: loads {loads}")
        assert len(loads) >= 3 and set(load_states(loads)) == {CDR}, \
            f"every load from CDR at the window edge, seen {loads}"
        assert {cycle for cycle, _ in loads} <= set(timeouts), \
            f"every load carries its CDR timeout, loads {loads}, timeouts {timeouts}"
        assert not restores, f"no restore with one try per preset, seen {restores}"
        await start_search(dut, 4, 1)
        loads, _, _ = await run_fit(dut, 1000, edge + 1, direction=direction)
        dut._log.info(f"{edge + 1} codes {way}: loads {loads}")
        assert load_states(loads)[:FIT_ROUND] == [VGA] * FIT_ROUND, \
            f"the first three loads are fit rejections, seen {loads}"


@cocotb.test()
async def test_fit_rejection_in_cdr(dut):
    """VGA settled before the code leaves the window: the check rejects in CDR."""
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
    await start_search(dut, 4, 1)
    loads, restores, timeouts = await run_fit(dut, 1000, 10, settled_after=2 * STEP_CYCLES)
    dut._log.info(f"loads {loads}, restores {restores}, timeouts {timeouts}")
    assert load_states(loads)[:FIT_ROUND] == [CDR] * FIT_ROUND, \
        f"the first three loads are fit rejections decided in CDR, seen {loads}"
    assert not restores, f"no restore for a fit rejection with one try, seen {restores}"
    # VGA ends on its settled flag, the walk goes on in CDR, and the code
    # leaves the window with its sixth step
    fit_gap = (FIT_BELOW + 1) * STEP_CYCLES + 3
    gaps = [b[0] - a[0] for a, b in zip(loads[:FIT_ROUND], loads[1:FIT_ROUND])]
    assert all(gap == fit_gap for gap in gaps), f"fit loads {fit_gap} apart, seen {gaps}"
    fit_cycles = {cycle for cycle, _ in loads[:FIT_ROUND]}
    assert not fit_cycles & set(timeouts), "a fit rejection is no timeout"


@cocotb.test()
async def test_fit_two_tries(dut):
    """SEARCH_TRIES 2: a first fit rejection restores into VGA, the second loads."""
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
    await start_search(dut, 4, 2)
    loads, restores, _ = await run_fit(dut, 5000, 10)
    states = load_states(loads)
    dut._log.info(f"loads {loads}, restores {restores}")
    assert len(states) >= 5 and states[:FIT_ROUND] == [VGA] * FIT_ROUND \
        and set(states[FIT_ROUND:]) == {CDR}, f"three fit loads, then CDR loads, seen {states}"
    for cycle, state in loads:
        before = [r for r in restores if r[0] < cycle]
        assert before, f"a restore before the load in cycle {cycle}"
        assert before[-1][1] == state, \
            f"the restore before the load in cycle {cycle} comes from state {state}, seen {before[-1]}"


@cocotb.test()
async def test_fit_off_with_host_set(dut):
    """Preset flag clear: the search is off and nothing is decided in VGA."""
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
    await start_search(dut, 4, 1)
    dut.i_preset.value = 0
    loads, restores, _ = await run_fit(dut, 2000, 10)
    dut._log.info(f"loads {loads}, restores {restores}")
    assert not loads, f"no load with the preset flag clear, seen {loads}"
    assert restores and not any(state == VGA for _, state in restores), \
        f"restores from CDR only, seen {restores}"


@cocotb.test()
async def test_fit_count_cleared(dut):
    """P1 fits and fails its CDR try: that try clears the count, so the check stays on."""
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
    await start_search(dut, 4, 1)
    loads, restores, _ = await run_fit(dut, 5000, (10, 0, 10))
    states = load_states(loads)
    dut._log.info(f"loads {loads}, restores {restores}")
    expected = [VGA, CDR, VGA] * (len(states) // 3)
    assert len(states) >= 9 and states[:len(expected)] == expected, \
        f"P0 and P2 rejected, P1 tried on CDR, in every round, seen {states}"


# -----------------------------------------------------------------------------
# Random stimulus against the sequencer model
# -----------------------------------------------------------------------------
SNAP_CODE = {None: 0, CAPTURE: 8, PROMOTE: 4, RESTORE: 2, FALLBACK: 1}
HISTORY = 8
MSE_MAX = (1 << 16) - 1
VGA_MAX = 63
SETTLED_RESTART = 0.003
RANDOM_CYCLES = 150000

# Fields of profile_t that the sequencer reads, as (name, low bit, width)
PROFILE_FIELDS = (("snap_clean", 0, 8), ("snap_interval", 8, 8),
                  ("to_adapt", 16, 8), ("to_cdr", 24, 8), ("to_vga", 32, 8),
                  ("to_sd", 40, 8), ("adapt_win", 60, 4))
PROFILE_BITS = 90

OUTPUTS = ("o_state", "o_snap", "o_preset_load", "o_search", "o_link_up",
           "o_rollbacks", "o_fallbacks", "o_timeouts", "o_timeout_event",
           "o_link_event", "o_cdr_en", "o_cdr_track", "o_hold", "o_adapt_en",
           "o_adapt_stage", "o_vga_en", "o_slice_adapt_en")

STATUS_INPUTS = ("i_sig_det", "i_loop_lock", "i_cdr_lock", "i_diverged",
                 "i_vga_settled")
MANUAL_INPUTS = ("i_manual_cdr_en", "i_manual_track", "i_manual_adapt",
                 "i_manual_slice")


class Spell:
    """A value drawn anew at the start of each random spell."""

    def __init__(self, rng, draw, mean_spell):
        self.rng = rng
        self.draw = draw
        self.mean_spell = mean_spell
        self.value = draw()
        self.left = 0

    def step(self):
        if self.left == 0:
            self.value = self.draw()
            self.left = int(self.rng.geometric(1.0 / self.mean_spell))
        self.left -= 1
        return self.value


@dataclass(frozen=True)
class Scenario:
    """Ranges and rates of one random run."""
    seed: int
    snap: int
    adapt_win: int
    window: int
    timeout_set: float
    mse_periods: tuple
    healthy: float
    restart_rate: float
    disable_rate: float


def model_outputs(seq, inputs):
    controls = seq.controls(inputs)
    return (seq.state, SNAP_CODE[seq.snap], seq.preset_load,
            int(seq.searching(inputs)), seq.link_up, seq.rollbacks,
            seq.fallbacks, seq.timeouts, seq.timeout_event, seq.link_event,
            controls.cdr_en, controls.track, controls.hold, controls.adapt_en,
            controls.stage, controls.vga_en, controls.slice_en)


def decode_profile(word, inputs):
    for name, low, width in PROFILE_FIELDS:
        setattr(inputs, name, word >> low & ((1 << width) - 1))


def describe(inputs):
    return (f"en {inputs.enable} rs {inputs.restart} clr {inputs.clear} "
            f"sd {inputs.sig_det} loop {inputs.loop_lock} lock {inputs.cdr_lock} "
            f"div {inputs.diverged} vset {inputs.vga_settled} "
            f"mse {inputs.mse_valid}:{inputs.mse}/{inputs.mse_limit} "
            f"vga {inputs.vga_code}/{inputs.committed_vga} "
            f"pre {inputs.preset} sen {inputs.search_en} "
            f"rb {inputs.max_rollback} tries {inputs.search_tries}")


def model_registers(seq):
    return (f"timer {seq.timer} streak {seq.streak} tries {seq.tries} "
            f"fits {seq.fits} found {seq.found} mse_flag {seq.mse_flag} "
            f"steady {seq.steady} last_mse {seq.last_mse} "
            f"mse_fault {seq.mse_fault} armed {seq.armed} "
            f"arm_wait {seq.arm_wait} pending {seq.pending} "
            f"interval {seq.interval} clean {seq.clean} run {seq.run}")


class RandomLane:
    """Random harness inputs in spells, with the matching model inputs."""

    def __init__(self, dut, scenario):
        self.dut = dut
        self.scenario = scenario
        rng = np.random.default_rng(scenario.seed)
        self.rng = rng
        self.inputs = SeqInputs()
        self.driven = {}

        # loop status in a healthy and a stressed regime
        self.regime = Flag(rng, scenario.healthy, 3000)
        self.healthy = {
            "i_sig_det": Flag(rng, 0.998, 4000),
            "i_loop_lock": Flag(rng, 0.99, 2000),
            "i_cdr_lock": Flag(rng, 0.98, 2000),
            "i_diverged": Flag(rng, 0.005, 40),
            "i_vga_settled": Flag(rng, 0.8, 300),
        }
        self.stressed = {
            "i_sig_det": Flag(rng, 0.85, 150),
            "i_loop_lock": Flag(rng, 0.6, 80),
            "i_cdr_lock": Flag(rng, 0.5, 60),
            "i_diverged": Flag(rng, 0.15, 20),
            "i_vga_settled": Flag(rng, 0.4, 40),
        }
        self.manual = {name: Flag(rng, 0.5, 40) for name in MANUAL_INPUTS}
        self.preset = Flag(rng, 0.8, 4000)
        self.search_en = Flag(rng, 0.85, 6000)
        self.max_rollback = Spell(
            rng, lambda: int(rng.choice([0, 1, 2, 3, 4, 4, 4, 15])), 5000)
        self.search_tries = Spell(rng, lambda: int(rng.integers(0, 4)), 5000)

        # VGA codes about the fit window edges
        self.committed = Spell(rng, lambda: int(rng.choice(
            [32, 32, 32, 18, 45, int(rng.integers(0, 6)),
             int(rng.integers(58, 64)), int(rng.integers(0, 64))])), 4000)
        self.offset = Spell(rng, lambda: int(rng.choice(
            [0, 0, 0, 0, -3, 3, -5, -5, -6, -6, 7, 7, 8, 8, -7, 9, -20, 20])), 120)

        # MSE windows about the limit
        self.mse_period = Spell(rng, lambda: int(rng.choice(scenario.mse_periods)), 1500)
        self.mse_mode = Spell(rng, lambda: str(rng.choice(
            ["below", "below", "equal", "above", "steady", "steady", "edge",
             "falling", "wide"])), 12)
        self.mse_limit = Spell(rng, lambda: int(rng.choice(
            [0, 1, 100, 4096, 4096, 30000, MSE_MAX,
             int(rng.integers(0, MSE_MAX + 1))])), 4000)
        self.mse_countdown = 0
        self.edge_windows = Flag(rng, 0.5, 2000)
        self.last_mse = 0

        self.reset_left = 3
        self.disabled_left = 0

    # -------------------------------------------------------------------------
    # Drive
    # -------------------------------------------------------------------------
    def drive(self, name, value):
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    def draw_config(self):
        rng = self.rng
        scenario = self.scenario
        # The harness sets each timeout field from one bit of
        # i_small_timeouts, so a stage ends within its timeout of 256 cycles
        # only with adapt_win 0.
        adapt_win = 0
        if rng.random() >= 0.85:
            adapt_win = int(rng.integers(0, scenario.adapt_win + 1))
        small = sum(int(rng.random() < scenario.timeout_set) << bit for bit in range(4))
        fields = {
            "snap_interval": int(rng.integers(0, scenario.snap + 1)),
            "snap_clean": int(rng.integers(0, scenario.snap + 1)),
            "adapt_win": adapt_win,
        }
        profile = int(rng.integers(0, 1 << 62)) << 28 | int(rng.integers(0, 1 << 28))
        profile &= (1 << PROFILE_BITS) - 1
        for name, low, width in PROFILE_FIELDS:
            if name in fields:
                profile &= ~(((1 << width) - 1) << low)
                profile |= fields[name] << low
        self.drive("i_profile", profile)
        self.drive("i_small_timeouts", small)
        for name in ("i_mse_win", "i_lock_win", "i_sd_win"):
            window = int(rng.integers(0, scenario.window + 1))
            self.drive(name, window)
            setattr(self.inputs, name[2:], window)

    def next_mse(self, healthy):
        rng = self.rng
        limit = self.inputs.mse_limit
        last = self.last_mse
        mode = self.mse_mode.step()
        spread = max(limit >> 2, 2)
        if mode == "below":
            value = limit - int(rng.integers(1, spread))
        elif mode == "equal":
            value = limit
        elif mode == "above":
            value = limit + int(rng.integers(1, spread))
        elif mode == "steady":
            value = last - (last >> 3) + int(rng.integers(0, max(last >> 2, 2)))
        elif mode == "edge":
            value = last - (last >> 3) - int(rng.integers(0, 2))
        elif mode == "falling":
            value = last - (last >> 3) - 1 - int(rng.integers(0, max(last >> 3, 1)))
            if value < limit >> 2:
                value = limit + int(rng.integers(0, spread))
        else:
            value = int(rng.integers(0, MSE_MAX + 1))
        # a healthy lane has a rare bad window, so that it settles
        if healthy and rng.random() < 0.995:
            value = min(value, limit)
        self.last_mse = min(max(value, 0), MSE_MAX)
        return self.last_mse

    def step(self, seq):
        """Drive the inputs of one cycle and set the model inputs to them."""
        rng = self.rng
        scenario = self.scenario
        inputs = self.inputs

        # reset and enable spells, the profile and windows changed while idle
        if self.reset_left == 0 and rng.random() < 0.00003:
            self.reset_left = int(rng.integers(1, 4))
        reset = self.reset_left > 0
        self.reset_left -= int(reset)
        if self.disabled_left == 0 and rng.random() < scenario.disable_rate:
            self.disabled_left = 5 + int(rng.geometric(0.1))
        disabled = self.disabled_left > 0
        if disabled:
            self.disabled_left -= 1
            # A change of the windows or the profile reaches the limit
            # registers two cycles late, so it is made only in IDLE and at
            # least three cycles before the enable rises.
            if self.disabled_left == 3:
                self.draw_config()
        self.drive("i_rst_n", int(not reset))
        inputs.enable = int(not disabled)
        # a settled lane is restarted sooner, as it tests little more
        restart_rate = SETTLED_RESTART if seq.found else scenario.restart_rate
        inputs.restart = int(rng.random() < restart_rate)
        inputs.clear = int(rng.random() < 0.0007)

        # loop status and manual controls
        healthy = self.regime.step()
        status = self.healthy if healthy else self.stressed
        for name in STATUS_INPUTS:
            setattr(inputs, name[2:], status[name].step())
        for name, flag in self.manual.items():
            setattr(inputs, name[2:], flag.step())

        # preset search
        inputs.preset = self.preset.step()
        inputs.search_en = self.search_en.step()
        inputs.max_rollback = self.max_rollback.step()
        inputs.search_tries = self.search_tries.step()
        inputs.committed_vga = self.committed.step()
        code = inputs.committed_vga + self.offset.step()
        if rng.random() < 0.01:
            code = int(rng.integers(0, VGA_MAX + 1))
        inputs.vga_code = min(max(code, 0), VGA_MAX)

        # MSE windows, with a random word between them
        inputs.mse_limit = self.mse_limit.step()
        if self.mse_countdown == 0:
            period = self.mse_period.step()
            self.mse_countdown = period + int(rng.integers(0, 3)) if period > 1 else 1
            inputs.mse_valid = 1
            inputs.mse = self.next_mse(healthy)
        else:
            inputs.mse_valid = 0
            inputs.mse = int(rng.integers(0, MSE_MAX + 1))
        self.mse_countdown -= 1

        # A window that ends in a cycle of a decision tests the rules that
        # drop it, so one is put there often. The decision does not depend on
        # the window of its own cycle, so a copy of the model finds it.
        if seq.state != IDLE and not reset and self.edge_windows.step():
            ahead = copy.copy(seq)
            ahead.step(inputs)
            if ahead.state != seq.state or ahead.snap or ahead.preset_load:
                limit = inputs.mse_limit
                inputs.mse_valid = 1
                inputs.mse = int(rng.choice([min(limit + 1, MSE_MAX), MSE_MAX,
                                             limit, max(limit - 1, 0)]))

        for name in (("i_enable", "i_restart", "i_clear") + STATUS_INPUTS
                     + MANUAL_INPUTS + ("i_preset", "i_search_en",
                                        "i_max_rollback", "i_search_tries",
                                        "i_committed_vga", "i_vga_code",
                                        "i_mse_valid", "i_mse", "i_mse_limit")):
            self.drive(name, getattr(inputs, name[2:]))
        return reset


async def run_against_model(dut, scenario, cycles):
    """Drive random inputs and compare every sequencer output with the model."""
    dut.i_rst_n.value = 0
    dut.i_rate.value = 0
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
    lane = RandomLane(dut, scenario)
    lane.draw_config()
    seq = Sequencer()
    ports = [getattr(dut.u_seq, name) for name in OUTPUTS]
    profile_port = dut.u_seq.i_profile
    history = deque(maxlen=HISTORY)
    checked = False
    profile_word = None
    visits = {name: 0 for name in STATE_NAME.values()}
    commands = {CAPTURE: 0, PROMOTE: 0, RESTORE: 0, FALLBACK: 0, "load": 0}

    for cycle in range(cycles):
        await FallingEdge(dut.i_clk)
        reset = lane.step(seq)
        await ReadOnly()

        # profile as the sequencer sees it, after the small timeouts
        word = int(profile_port.value)
        if word != profile_word:
            profile_word = word
            decode_profile(word, lane.inputs)

        inputs = lane.inputs
        history.append(f"cycle {cycle}: rst_n {int(not reset)} "
                       f"model {STATE_NAME[seq.state]} {describe(inputs)}")
        if checked:
            expected = model_outputs(seq, inputs)
            seen = tuple(int(port.value) for port in ports)
            if seen != expected:
                wrong = [f"{name} RTL {rtl} model {model}"
                         for name, rtl, model in zip(OUTPUTS, seen, expected)
                         if rtl != model]
                raise AssertionError(
                    f"cycle {cycle}: {', '.join(wrong)}\n"
                    f"model registers: {model_registers(seq)}\n"
                    f"profile: " + " ".join(f"{name} {getattr(inputs, name)}"
                                            for name, _, _ in PROFILE_FIELDS)
                    + f" mse_win {inputs.mse_win} lock_win {inputs.lock_win}"
                    f" sd_win {inputs.sd_win}\n" + "\n".join(history))
            visits[STATE_NAME[seq.state]] += 1
            if seq.snap:
                commands[seq.snap] += 1
            commands["load"] += seq.preset_load

        if reset:
            seq.reset()
            checked = True
        else:
            seq.step(inputs)

    dut._log.info(f"{cycles} cycles, cycles per state {visits}, commands {commands}, "
                  f"counts {seq.rollbacks} {seq.fallbacks} {seq.timeouts}")
    return visits, commands


@cocotb.test()
async def test_random_against_model(dut):
    """Random inputs in spells, every output equal to the model in every cycle."""
    scenario = Scenario(seed=5210, snap=3, adapt_win=2, window=4, timeout_set=0.8,
                        mse_periods=(1, 4, 8, 16, 16, 32, 64, 128),
                        healthy=0.8, restart_rate=0.0005, disable_rate=0.0005)
    visits, commands = await run_against_model(dut, scenario, RANDOM_CYCLES)
    assert visits["TRACK"] and commands[PROMOTE] and commands["load"], \
        f"the run reaches tracking, a promote and a load, seen {visits} {commands}"


@cocotb.test()
async def test_random_against_model_fast(dut):
    """Small timeouts and frequent MSE windows against the model."""
    scenario = Scenario(seed=5214, snap=1, adapt_win=0, window=1, timeout_set=0.5,
                        mse_periods=(1, 1, 2, 3, 8, 16),
                        healthy=0.5, restart_rate=0.002, disable_rate=0.001)
    visits, commands = await run_against_model(dut, scenario, RANDOM_CYCLES)
    assert visits["TRACK"] and commands[PROMOTE] and commands["load"], \
        f"the run reaches tracking, a promote and a load, seen {visits} {commands}"
