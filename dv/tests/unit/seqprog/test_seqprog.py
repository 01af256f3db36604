# =============================================================================
# test_seqprog.py : random loop status through the sequencer progress harness
# =============================================================================

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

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
    dut.i_rst_n.value = 0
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
        dut.i_rst_n.value = 0 if cycle < 3 or rng.random() < 0.0002 else 1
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
                 "i_mse_valid", "i_mse_win", "i_lock_win", "i_sd_win", "i_profile"):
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
