# =============================================================================
# test_h2_drain.py : pending MLSE switch and the h2 drain
# =============================================================================

from dataclasses import replace

import cocotb
from cocotb.handle import Force, Release

from nt_ref import MODE_DFE, MODE_MLSE, N_TAPS, SRC_PRBS31, CoefSet
from nt_tb import REGS, uint
from nt_tb_adapt import NORMAL, AdaptBench, freeze_word
from nt_tb_mon import SNAP_BITS

SEED = 2417

# =============================================================================
# Constants of the specification
# =============================================================================
# Adaptation Unit document, sections Loop timing and Pipeline depths
SETTLE = 17                 # first term of a set loaded in cycle c: c + 18
H2_GROUP = 7                # last visit group (levels 2 and 3, VGA, h2)
VISIT_TO_LIVE = 3           # group g stepped set is live from C + 3 + g
RESTART = 19                # next close after a step of group g: C + 19 + g + N
WIN_BASE = 4                # window of 2^(E + 4) words

# Looped-back traffic of the adaptation cases
FIR = {"pre": -1, "main": 14, "post1": 3, "post2": 1}
SIGMA = 2.0
ADAPT_WIN = 0               # 16-word windows in both gears
WINDOW = 1 << (ADAPT_WIN + WIN_BASE)
SPACING = WINDOW + RESTART + H2_GROUP
TRACK_DEAD_ZONE = 8         # tracking dead zone 4 with TRK_DZ = 1
WIDE_DEAD_ZONE = 255        # above every tap, h1, h2 and a sum of a window
PACED_DEAD_ZONE = 2         # T = c(m + 3) due on noise in many windows
H2_START = 6
CHECK_WINDOWS = 4           # windows watched after a drain ends
H2_BIT = N_TAPS + 7         # coef_mask_t: taps, h1, a, four levels, VGA, h2

TRANSFER = 5                # T = c(m + 3) of BASE_SET
T_GROUP = TRANSFER // 4     # visit group of T, H2_GROUP - T_GROUP cycles before h2

# A pending h2 step waits on a window on which T is allowed and due. A tap
# term is at most N_SYM = 160 a word, 2560 a window, below the bound 4080 of
# WIDE_DEAD_ZONE, so T is never due there and h2 steps on every window. The
# tracking case freezes T for the same reason.

BASE_SET = CoefSet(mode=MODE_DFE, main_pos=2,
                   ffe=tuple(160 if k == 2 else (-10 if k == 1 else
                                                 (34 if k == 3 else 0))
                             for k in range(N_TAPS)),
                   h1=40, h2=H2_START, a=150,
                   level=(-480, -160, 160, 480))


# =============================================================================
# Live bank of nt_top, packed from the CTLE code upwards
# =============================================================================
LIVE_FIELDS = (("ctle", 4), ("vga", 6), ("level", 10, 4), ("a", 8),
               ("h2", 10), ("h1", 10), ("ffe", 10, N_TAPS), ("main_pos", 3),
               ("mode", 1))
SIGNED = ("level", "h2", "h1", "ffe")


def to_signed(value, width):
    return value - (1 << width) if value >> (width - 1) & 1 else value


def live_set(word):
    fields = {}
    for name, width, *count in LIVE_FIELDS:
        values = []
        for _ in range(count[0] if count else 1):
            value = word & ((1 << width) - 1)
            word >>= width
            values.append(to_signed(value, width) if name in SIGNED else value)
        fields[name] = tuple(values) if count else values[0]
    return CoefSet(**fields)


# =============================================================================
# Expected drain
# =============================================================================
def toward_zero(h2):
    return h2 - 1 if h2 > 0 else h2 + 1


def drain_steps(first_close, h2):
    """(cycle from which h2 holds the value, value) of each drain step.

    Every window of the drain steps h2 from the last group, so each window
    after the first closes SPACING cycles after the one before.
    """
    steps = []
    close = first_close
    while h2 != 0:
        h2 = toward_zero(h2)
        steps.append((close + VISIT_TO_LIVE + H2_GROUP, h2))
        close += SPACING
    return steps


def first_close(request):
    """Close of the first window after a bank request or restart in cycle request."""
    return request + SETTLE + WINDOW


# =============================================================================
# Bench
# =============================================================================
class DrainBench(AdaptBench):
    """Loopback traffic with the live bank of nt_top sampled in every cycle.

    The lane model does not drain h2, so only the live bank is compared,
    with values worked out from the drain rule.
    """

    def __init__(self, dut, test, seed, max_cycles):
        super().__init__(dut, test, seed, max_cycles, sigma=SIGMA)
        self.trace = {}
        self.forces = {}            # cycle: [(net, value)] forced in it
        self.forced = []

    def compare(self, out, live):
        self.trace[self.cycle] = live_set(uint(self.dut.live_bank))

    def drive_apb(self):
        super().drive_apb()
        for net in self.forced:
            net.value = Release()
        self.forced = []
        for net, value in self.forces.pop(self.cycle, ()):
            net.value = Force(value)
            self.forced.append(net)

    def check_span(self, start, end, expect, label):
        """expect(cycle) gives (mode, h2) for every cycle in start .. end - 1."""
        for cycle in range(start, end):
            seen = self.trace[cycle]
            wanted = expect(cycle)
            self.expect((seen.mode, seen.h2) == wanted,
                        f"{label}: live (mode, h2) in cycle {cycle}", wanted,
                        (seen.mode, seen.h2))

    def check_drain(self, load, end, h2, steps, label):
        """Live h2 from load to end along steps, DFE until h2 reaches 0."""
        def expect(cycle):
            value = h2
            for begin, step in steps:
                if cycle >= begin:
                    value = step
            return (MODE_MLSE if value == 0 else MODE_DFE, value)
        self.check_span(load, end, expect, label)

    async def commit_at(self, coef):
        """Commit coef; returns the cycle of the bank request."""
        first = await self.commit(coef)
        return first - 1

    async def read_mode(self, bank):
        word = await self.read(self.regs.bank(bank, "CFG"))
        return self.regs.get("BANK_CFG", "MODE", word)

    async def run_to(self, cycle):
        while self.cycle < cycle:
            await self.step()


async def drain_start(dut, name, dead_zone, trk_dz, freeze, adapt=True,
                      max_cycles=4000):
    bench = DrainBench(dut, name, SEED, max_cycles=max_cycles)
    await bench.start()
    regs = bench.regs
    await bench.set_fir(**FIR)
    word = regs.put("PROF_ADAPT", "WIN", ADAPT_WIN)
    word = regs.put("PROF_ADAPT", "DEAD_ZONE", dead_zone, word)
    word = regs.put("PROF_ADAPT", "SLICE_WIN", 8, word)
    word = regs.put("PROF_ADAPT", "TRK_DZ", trk_dz, word)
    await bench.write(regs.addr("PROF_ADAPT", NORMAL), word)
    await bench.write(regs.addr("ADAPT_FREEZE"), freeze)
    await bench.commit(BASE_SET)
    await bench.set_ctrl(tx_src=SRC_PRBS31, adapt_en=int(adapt))
    await bench.run(3 * SPACING)
    return bench


def quiet_freeze(regs, h2=False):
    """Levels and VGA held, so with the wide dead zone only h2 can step."""
    return freeze_word(regs, levels=True, vga=True, h2=h2)


# =============================================================================
# Drain in the tracking gear
# =============================================================================
@cocotb.test()
async def test_drain_tracking(dut):
    """A DFE set with h2 = 6 committed again in MLSE mode drains h2 first.

    Every coefficient but the VGA code and T adapts with the tracking dead
    zone. h2 steps one LSB toward zero per window whatever its sum, and the
    mode turns to MLSE in the cycle in which h2 reaches 0.
    """
    bench = await drain_start(dut, "test_drain_tracking", TRACK_DEAD_ZONE, 1,
                              freeze_word(REGS, taps=(TRANSFER,), vga=True))
    request = await bench.commit_at(replace(BASE_SET, mode=MODE_MLSE))
    load = request + 1
    steps = drain_steps(first_close(request), H2_START)

    # register view while the switch is pending
    await bench.run_to(steps[1][0] + 2)
    live_mode = await bench.read_mode("LIVE")
    committed_mode = await bench.read_mode("COMMITTED")
    live_h2 = to_signed(REGS.get("BANK_DFE", "H2", await bench.read(
        REGS.bank("LIVE", "DFE"))), 10)
    bench.expect(live_mode == MODE_DFE, "LIVE CFG.MODE while pending",
                 MODE_DFE, live_mode)
    bench.expect(committed_mode == MODE_MLSE, "COMMITTED CFG.MODE",
                 MODE_MLSE, committed_mode)
    bench.expect(live_h2 == H2_START - 2, "LIVE DFE.H2 after two drain steps",
                 H2_START - 2, live_h2)

    switch = steps[-1][0]
    await bench.run_to(switch + 1)
    bench.check_drain(load, switch + 1, H2_START, steps, "drain")

    # MLSE from the switch on, h2 now adapting by its own sign-sign rule
    end = switch + CHECK_WINDOWS * SPACING
    await bench.run_to(end)
    for cycle in range(switch, end):
        seen = bench.trace[cycle]
        bench.expect(seen.mode == MODE_MLSE, f"live mode in cycle {cycle}",
                     MODE_MLSE, seen.mode)
        bench.expect(abs(seen.h2) <= CHECK_WINDOWS,
                     f"live h2 in cycle {cycle}", f"|h2| <= {CHECK_WINDOWS}",
                     seen.h2)


# =============================================================================
# Drain paced by T
# =============================================================================
@cocotb.test()
async def test_drain_paced(dut):
    """With T free and a narrow dead zone, h2 waits on windows on which T is
    due, never on two in a row.

    In the drain T steps by its own sum, so a step of T is a window on which
    T was due, and it lands H2_GROUP - T_GROUP cycles before the h2 step of
    that window would. Every window of the drain steps T or h2, so the rounds
    are read from the steps. h2 waits in a round with a step of T unless it
    waited in the round before, and steps in every other round. The drain
    takes between H2_START and 2 H2_START windows.
    """
    windows = 2 * H2_START
    bench = await drain_start(dut, "test_drain_paced", PACED_DEAD_ZONE, 0,
                              freeze_word(REGS, vga=True),
                              max_cycles=1000 + (windows + 3) * SPACING)
    request = await bench.commit_at(replace(BASE_SET, mode=MODE_MLSE))
    load = request + 1
    limit = (first_close(request) + (windows - 1) * SPACING + VISIT_TO_LIVE
             + H2_GROUP)
    while bench.cycle <= limit and bench.trace[max(bench.trace)].mode == MODE_DFE:
        await bench.step()
    end = max(bench.trace)

    trace = [bench.trace[cycle] for cycle in range(load, end + 1)]
    h2_steps, t_steps = [], []
    for offset, (before, after) in enumerate(zip(trace, trace[1:])):
        cycle = load + 1 + offset
        if after.h2 != before.h2:
            h2_steps.append((cycle, before.h2, after.h2, after.mode))
        if after.ffe[TRANSFER] != before.ffe[TRANSFER]:
            t_steps.append(cycle)
    switch = h2_steps[-1][0] if h2_steps else None
    lag = H2_GROUP - T_GROUP
    stepped = {cycle for cycle, *_ in h2_steps}
    rounds = sorted(stepped | {t + lag for t in t_steps
                               if switch is not None and t + lag <= switch})
    waits = [cycle for cycle in rounds if cycle not in stepped]
    dut._log.info(f"test_drain_paced: load {load}, switch {switch}, "
                  f"{switch - load if switch else None} cycles, rounds "
                  f"{len(rounds)}, h2 steps {sorted(stepped)}, waits {waits}")
    wrong = [step for step in h2_steps
             if step[2] != toward_zero(step[1])
             or step[3] != (MODE_MLSE if step[2] == 0 else MODE_DFE)]
    bench.expect(not wrong and len(h2_steps) == H2_START,
                 "h2 steps of one LSB toward zero, MLSE mode with h2 = 0",
                 f"{H2_START} steps", h2_steps)

    # the wait flag, clear at the load
    waited = False
    broken = []
    for cycle in rounds:
        wait = cycle - lag in t_steps and not waited
        if wait == (cycle in stepped):
            broken.append((cycle, "wait" if wait else "step"))
        waited = wait
    bench.expect(not broken, "h2 waits in a round with a step of T unless it "
                 "waited in the round before, and steps otherwise",
                 "none broken", f"(round, expected) {broken}")
    # a round restarts the window from its last group that steps, h2's
    # group or at least T's
    starts = [first_close(request) + VISIT_TO_LIVE + H2_GROUP] + [
        cycle + (SPACING if cycle in stepped else SPACING - lag)
        for cycle in rounds[:-1]]
    early = [(begin, cycle) for begin, cycle in zip(starts, rounds)
             if cycle < begin]
    bench.expect(not early, "each round at least one window after the one "
                 "before", "none", f"(earliest, seen) {early}")
    bench.expect(switch is not None and switch <= limit and waits,
                 f"switch within {windows} windows, by cycle {limit}, with "
                 "h2 waiting on some window", "both", (switch, waits))


# =============================================================================
# Frozen h2 holds the lane in DFE mode
# =============================================================================
@cocotb.test()
async def test_drain_frozen(dut):
    """With ADAPT_FREEZE.H2 set h2 holds and the mode stays DFE.

    Clearing the freeze lets the drain go on from the next visit of h2.
    """
    regs = REGS
    bench = await drain_start(dut, "test_drain_frozen", WIDE_DEAD_ZONE, 0,
                              quiet_freeze(regs, h2=True))
    request = await bench.commit_at(replace(BASE_SET, mode=MODE_MLSE))
    load = request + 1

    # no coefficient steps, so windows close every WINDOW words
    held_until = first_close(request) + 8 * WINDOW
    await bench.run_to(held_until)
    bench.check_span(load, held_until, lambda cycle: (MODE_DFE, H2_START),
                     "h2 frozen")

    release = await bench.write(regs.addr("ADAPT_FREEZE"), quiet_freeze(regs))
    in_force = release.access_cycle + 1
    close = first_close(request)
    while close + H2_GROUP + 1 < in_force:
        close += WINDOW
    steps = drain_steps(close, H2_START)
    switch = steps[-1][0]
    end = switch + CHECK_WINDOWS * SPACING
    await bench.run_to(end)
    bench.check_drain(held_until, end, H2_START, steps, "after the freeze")


# =============================================================================
# Restore and fallback during the drain
# =============================================================================
async def drain_reload(dut, name, kind):
    """A restore or fallback during the drain of a negative h2.

    Last-good is the committed set, so either command loads h2 = -4 in DFE
    mode with the switch pending again, and the drain starts over.
    """
    start = -4
    bench = await drain_start(dut, name, WIDE_DEAD_ZONE, 0, quiet_freeze(REGS))
    committed = replace(BASE_SET, h2=start, mode=MODE_MLSE)
    request = await bench.commit_at(committed)
    steps = drain_steps(first_close(request), start)
    reload = steps[1][0] + 5
    bench.forces[reload] = [(dut.snap, SNAP_BITS[kind])]
    await bench.run_to(reload + 1)
    bench.check_drain(request + 1, reload + 1, start, steps, f"before the {kind}")

    again = drain_steps(first_close(reload), start)
    switch = again[-1][0]
    end = switch + CHECK_WINDOWS * SPACING
    await bench.run_to(end)
    bench.check_drain(reload + 1, end, start, again, f"after the {kind}")
    seen = bench.trace[reload + 1]
    bench.expect(replace(seen, mode=MODE_MLSE) == committed,
                 f"live set after the {kind} but its mode", committed, seen)


@cocotb.test()
async def test_drain_restore(dut):
    await drain_reload(dut, "test_drain_restore", "restore")


@cocotb.test()
async def test_drain_fallback(dut):
    await drain_reload(dut, "test_drain_fallback", "fallback")


# =============================================================================
# Loads that end the pending switch
# =============================================================================
@cocotb.test()
async def test_drain_ended(dut):
    """A commit of the DFE set ends the drain, and an MLSE set with h2 = 0
    switches at its load."""
    regs = REGS
    bench = await drain_start(dut, "test_drain_ended", WIDE_DEAD_ZONE, 0,
                              quiet_freeze(regs))
    request = await bench.commit_at(replace(BASE_SET, mode=MODE_MLSE))
    steps = drain_steps(first_close(request), H2_START)
    await bench.run_to(steps[1][0] + 3)
    drained = request

    request = await bench.commit_at(BASE_SET)
    end = request + 1 + 6 * SPACING
    await bench.run_to(end)
    bench.check_drain(drained + 1, request + 1, H2_START, steps,
                      "drain before the DFE commit")
    bench.check_span(request + 1, end, lambda cycle: (MODE_DFE, H2_START),
                     "DFE set committed during the drain")

    request = await bench.commit_at(replace(BASE_SET, mode=MODE_MLSE, h2=0))
    end = request + 1 + 4 * SPACING
    await bench.run_to(end)
    bench.check_span(request + 1, end, lambda cycle: (MODE_MLSE, 0),
                     "MLSE set with h2 = 0")


# =============================================================================
# Loops off and forced steps
# =============================================================================
@cocotb.test()
async def test_drain_forced_steps(dut):
    """With the loops off h2 holds in DFE mode, and forced steps act on it.

    A forced step of h2 away from zero is not taken while the switch is
    pending, a forced step to zero switches the mode in its cycle, and a
    step after that is an ordinary step in MLSE mode.
    """
    start = 2
    bench = await drain_start(dut, "test_drain_forced_steps", WIDE_DEAD_ZONE,
                              0, quiet_freeze(REGS), adapt=False)
    request = await bench.commit_at(replace(BASE_SET, h2=start,
                                            mode=MODE_MLSE))
    adapt = dut.u_adapt
    held = request + 1 + 6 * SPACING
    plan = ((held, "step_up", (MODE_DFE, start)),
            (held + 10, "step_down", (MODE_DFE, start - 1)),
            (held + 20, "step_down", (MODE_MLSE, 0)),
            (held + 30, "step_down", (MODE_MLSE, -1)))
    for cycle, mask, _ in plan:
        bench.forces[cycle] = [(adapt.step_valid, 1),
                               (getattr(adapt, mask), 1 << H2_BIT)]
    end = plan[-1][0] + 10
    await bench.run_to(end)

    def expect(cycle):
        value = (MODE_DFE, start)
        for forced, _, after in plan:
            if cycle > forced:
                value = after
        return value
    bench.check_span(request + 1, end, expect, "forced steps")
