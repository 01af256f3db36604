# =============================================================================
# test_visit_round.py : bank requests inside an adaptation visit round
# =============================================================================

from dataclasses import dataclass, field

import cocotb
from cocotb.handle import Force, Release

from nt_ref import CoefSet, pack_bits
from nt_ref_closed import GROUPS, N_COEF, ClosedLane, gear
from nt_ref_seq import (FALLBACK, IDLE, RESTORE, STAGE0, STAGE1,
                        STATE_CONTROLS, STATE_NAME, TRACK)
from nt_regmap import CONTROL_RESET, PROFILE_RESET
from nt_tb_channel import RESET_CYCLES, SequencerBench, sequencer_start
from nt_tb_loops import bank_set
from nt_tb_mon import SNAP_BITS, force_handle

# =============================================================================
# Constants
# =============================================================================
SEED = 2301
KINDS = ("commit", "restore", "fallback")
# cycle of the bank request from the close C of the window: C is the close
# itself, C + 1 + g the visit of group g and C + 9 the cycle after the round
ALL_OFFSETS = tuple(range(GROUPS + 2))
NAMED_OFFSETS = (1, 4, GROUPS, GROUPS + 1)
WATCH_CYCLES = 80           # compared cycles after the bank request
HISTORY = 256               # cycles of model live banks kept for reads
PLACE_LIMIT = 600           # cycles to wait for a window that fits the plan
TRIES = 3
COMMIT_LEAD = 2             # CMD.COMMIT setup cycle to the bank change
MANUAL_WIN = 0              # 16-word windows
MANUAL_DEAD_ZONE = 1
BRING_UP_LIMIT = 30000
SEQ_PLACE_LIMIT = 30000     # bring-up through the stages to the state wanted
MSE_LIMIT = 4096
ADAPTING = (STAGE0, STAGE1, TRACK)
MODEL_SNAP = {"restore": RESTORE, "fallback": FALLBACK}


def mask_set(mask):
    return {index for index in range(N_COEF) if mask >> index & 1}


def offset_name(offset):
    if offset == 0:
        return "close cycle C"
    if offset <= GROUPS:
        return f"visit of group {offset - 1} (C + {offset})"
    return f"cycle after the round (C + {offset})"


def set_difference(expected, seen):
    """Fields of two coefficient sets that differ, as name: (expected, seen)."""
    out = {}
    for name in ("mode", "main_pos", "h1", "h2", "a", "vga", "ctle"):
        if getattr(expected, name) != getattr(seen, name):
            out[name] = (getattr(expected, name), getattr(seen, name))
    for name, label in (("ffe", "c"), ("level", "L")):
        for index, (want, got) in enumerate(zip(getattr(expected, name),
                                                getattr(seen, name))):
            if want != got:
                out[f"{label}({index})"] = (want, got)
    return out


# =============================================================================
# Model with forced snapshot commands
# =============================================================================
class ForcedSnapLane(ClosedLane):
    """Closed lane whose snapshot command can be forced for one cycle.

    A forced command reaches the banks, the CDR and the slices in place of
    the sequencer's own, and the sequencer decides on its own command, as
    the test access rules give for the snap net of nt_top.
    """

    def reset(self):
        super().reset()
        self.forced_snap = None
        self.own_snap = None
        seq = self.seq
        decide = seq.step

        def step(inputs, cycle=None):
            seq.snap = self.own_snap
            return decide(inputs, cycle)

        seq.step = step

    def step_closed(self, adc, transfer=None, forced=None):
        self.own_snap = self.seq.snap
        if self.forced_snap is not None:
            self.seq.snap = self.forced_snap
        self.forced_snap = None
        return super().step_closed(adc, transfer, forced)


# =============================================================================
# Bench
# =============================================================================
@dataclass
class Placement:
    kind: str
    offset: int
    request: int = None         # model cycle of the planned bank request
    close: int = None           # model cycle of the predicted close
    commit_setup: int = None
    landed: int = None          # model cycle of the bank change seen
    landed_kind: str = None
    state: int = None           # sequencer state the plan waits for
    due: int = 0                # model steps at the core left in the round
    cancelled: int = 0          # group visits pending when the request landed
    mismatches: list = field(default_factory=list)
    counts: dict = field(default_factory=dict)


class VisitBench(SequencerBench):
    """SequencerBench that places one bank request against a visit round.

    Every cycle it compares the host word, the PI, VGA and CTLE codes and
    o_link_up with the closed lane model, and also the live and last-good
    banks of nt_top and the step request at the bank core. Mismatches are
    collected per placement rather than raised, so that every position of
    the round is reported.
    """

    def __init__(self, dut, test, seed, max_cycles, start_error=0):
        super().__init__(dut, test, seed, max_cycles, start_error=start_error,
                         follow=True)
        self.lane = ForcedSnapLane()
        self.polling = False
        self.snap_net = force_handle(self, "snap")
        adapt = dut.u_adapt
        self.step_nets = (adapt.step_valid, adapt.step_up, adapt.step_down)
        self.placement = None
        self.forced_at = None
        self.closes = []
        self.history = {}           # bench cycle: (model cycle, live bank)
        self.model_request = None   # model request that meets the core next
        self.background = Placement("none", None)
        self.forces["visit"] = lambda bench: bench.place()

    async def reset(self, cycles=3):
        await super().reset(cycles)
        self.model_request = None

    # -------------------------------------------------------------------------
    # Planning, at the falling edge of a cycle
    # -------------------------------------------------------------------------
    def window_words(self):
        model = self.lane
        state = model.seq.state
        stage = 2 if state == IDLE else STATE_CONTROLS[state].stage
        exponent, _ = gear(model.registers.config, stage)
        return 1 << (exponent + 4)

    def place(self):
        model = self.lane
        cycle = model.cycle
        plan = self.placement
        if self.forced_at is not None and cycle > self.forced_at:
            self.snap_net.value = Release()
            self.forced_at = None
        if plan is None:
            return
        adapt = model.adapt
        if plan.request is None:
            # a window whose close is known from the count alone
            if (adapt.visits or adapt.request is not None or adapt.count == 0
                    or self.current is not None or self.queue):
                return
            wanted = (ADAPTING + (IDLE,) if plan.state is None
                      else (plan.state,))
            if model.seq.state not in wanted:
                return
            if model.seq.snap is not None or model.seq.preset_load:
                return
            close = (max(cycle, adapt.discard_until) + self.window_words()
                     - adapt.count - 1)
            request = close + plan.offset
            setup = request - COMMIT_LEAD if plan.kind == "commit" else request
            if setup < cycle:
                return
            plan.close, plan.request = close, request
            plan.commit_setup = setup if plan.kind == "commit" else None
        if plan.kind == "commit" and cycle == plan.commit_setup:
            regs = self.regs
            self.post(regs.addr("CMD"), regs.const("CMD_COMMIT_MASK"))
        elif plan.kind != "commit" and cycle == plan.request:
            self.snap_net.value = Force(SNAP_BITS[plan.kind])
            model.forced_snap = MODEL_SNAP[plan.kind]
            self.forced_at = cycle

    # -------------------------------------------------------------------------
    # Comparison, once per cycle
    # -------------------------------------------------------------------------
    def compare_model(self, word, transfer, pi_code):
        model = self.lane
        adapt = model.adapt
        cycle = model.cycle
        live, lastgood = adapt.live, adapt.lastgood
        self.history[self.cycle] = (cycle, live)
        self.history.pop(self.cycle - HISTORY, None)
        request, self.model_request = self.model_request, None
        forced = model.forced_snap
        visits = set(adapt.visits)
        changes = len(model.bank_changes)
        out = model.step_closed(word, transfer, None)
        self.model_request = adapt.request

        seen = {}
        expected = {}
        valid = self.rx_valid
        expected["o_rx_valid"], seen["o_rx_valid"] = out.rx_valid, valid
        if valid and out.rx_valid:
            expected["o_rx_data"] = pack_bits(out.rx_bits)
            seen["o_rx_data"] = self.rx_data
        for name, wanted, value in (
                ("o_pi_code", out.pi_code, pi_code),
                ("o_vga_code", out.vga_code, self.vga_code),
                ("o_ctle_code", out.ctle_code, self.ctle_code),
                ("o_link_up", out.link_up, self.link_up)):
            expected[name], seen[name] = wanted, value
        dut = self.dut
        expected["live_bank"] = live
        seen["live_bank"] = bank_set(int(dut.live_bank.value))
        expected["lastgood_bank"] = lastgood
        seen["lastgood_bank"] = bank_set(int(dut.lastgood_bank.value))
        if forced is not None:
            expected["snap"] = SNAP_BITS[self.placement.kind]
            seen["snap"] = int(self.snap_net.value)

        # step request at the bank core, when no bank request meets it
        bank_change = len(model.bank_changes) > changes
        if not bank_change:
            up, down = (request if request is not None else (set(), set()))
            valid_step = int(self.step_nets[0].value)
            rtl = ((mask_set(int(self.step_nets[1].value)),
                    mask_set(int(self.step_nets[2].value)))
                   if valid_step else (set(), set()))
            expected["step request"] = (sorted(up), sorted(down))
            seen["step request"] = (sorted(rtl[0]), sorted(rtl[1]))

        # windows closed in this cycle, and the bank request that landed
        fresh = set(adapt.visits) - visits
        if fresh:
            self.closes.append(min(fresh) - 1)
        plan = self.placement
        if (plan is not None and plan.request is not None and bank_change
                and plan.landed is None):
            plan.landed, plan.landed_kind = model.bank_changes[-1]
            plan.cancelled = len(visits)
        if (plan is not None and plan.landed is not None
                and plan.landed < cycle <= plan.close + GROUPS + 1
                and request is not None and (request[0] or request[1])):
            plan.due += 1
        if plan is None or plan.request is None:
            plan = self.background
        for name in expected:
            if expected[name] == seen[name]:
                continue
            plan.counts[name] = plan.counts.get(name, 0) + 1
            if len(plan.mismatches) < 6:
                detail = (set_difference(expected[name], seen[name])
                          if name.endswith("_bank") else
                          (expected[name], seen[name]))
                plan.mismatches.append((cycle, name, detail))

    # -------------------------------------------------------------------------
    # One placement
    # -------------------------------------------------------------------------
    async def run_placement(self, kind, offset, state=None, limit=PLACE_LIMIT):
        """Place one request; returns the Placement, landed or not."""
        plan = Placement(kind, offset, state=state)
        self.placement = plan
        start = self.lane.cycle
        while plan.landed is None and self.lane.cycle - start < limit:
            await self.step()
        if plan.landed is not None:
            end = self.cycle + WATCH_CYCLES
            await self.live_reads(plan)
            if self.cycle < end:
                await self.run(end - self.cycle)
        return plan

    async def live_reads(self, plan):
        """LIVE read back to back over the round, against the model.

        A read returns the register as it stands in its setup or its access
        cycle, so a word that the model holds in neither cycle is a mismatch.
        """
        base = self.regs.bank("LIVE")
        reads = [self.post(base + 4 * index) for index in range(32)]
        await self.wait(reads[-1])
        for index, read in enumerate(reads):
            setup, access = (self.history.get(read.setup_cycle),
                             self.history.get(read.access_cycle))
            wanted = {state[1].bank_words()[index]
                      for state in (setup, access) if state is not None}
            if read.rdata in wanted:
                continue
            name = "LIVE read"
            plan.counts[name] = plan.counts.get(name, 0) + 1
            if len(plan.mismatches) < 6:
                plan.mismatches.append((
                    setup[0] if setup else None, name,
                    (f"word {index}", sorted(wanted), read.rdata)))

    def placed_offset(self, plan):
        """Offset of the landed request from the last close at or before it."""
        if plan.landed is None:
            return None
        closes = [close for close in self.closes if close <= plan.landed]
        last = closes[-1] if closes else None
        if plan.offset == 0:
            # a request in the close cycle keeps the window from closing
            if last is not None and plan.landed - last <= GROUPS + 1:
                return plan.landed - last
            return 0 if plan.landed == plan.close else None
        return None if last is None else plan.landed - last

    async def final_banks(self):
        """Banks read over APB once adaptation is off, against the model."""
        regs = self.regs
        adapt = self.lane.adapt
        failures = []
        for name, wanted in (("LIVE", adapt.live),
                             ("LASTGOOD", adapt.lastgood),
                             ("COMMITTED", adapt.committed)):
            base = regs.bank(name)
            reads = [self.post(base + 4 * index) for index in range(32)]
            await self.wait(reads[-1])
            seen = CoefSet.from_bank_words([read.rdata for read in reads])
            difference = set_difference(wanted, seen)
            if difference:
                failures.append(f"{name} read over APB: {difference}")
        return failures


# =============================================================================
# Reports
# =============================================================================
def report_line(context, plan, placed, bank_failures):
    where = offset_name(plan.offset)
    if plan.landed is None:
        return (f"{context}: {plan.kind} at the {where}: no window fitted the "
                f"plan")
    if placed != plan.offset:
        return (f"{context}: {plan.kind} planned at the {where} landed at "
                f"offset {placed} (cycle {plan.landed}, {plan.landed_kind})")
    if not plan.mismatches and not bank_failures:
        return None
    line = (f"{context}: {plan.kind} at the {where}, bank change in cycle "
            f"{plan.landed} after the close in cycle "
            f"{plan.landed - plan.offset}, {plan.due} model step requests "
            f"left in the round: mismatching cycles per signal {plan.counts}, "
            f"first (cycle, signal, expected/seen) {plan.mismatches[:4]}")
    if bank_failures:
        line += ", " + "; ".join(bank_failures)
    return line


def background_failures(bench):
    plan = bench.background
    if not plan.mismatches:
        return []
    return [f"outside the placements: mismatching cycles per signal "
            f"{plan.counts}, first (cycle, signal, expected/seen) "
            f"{plan.mismatches[:4]}"]


def log_plan(dut, context, plan, placed):
    dut._log.info(f"{context}: {plan.kind} at offset {plan.offset} "
                  f"({offset_name(plan.offset)}): planned close {plan.close}, "
                  f"request {plan.request}, landed {plan.landed} "
                  f"({plan.landed_kind}), placed offset {placed}, model steps "
                  f"left in the round {plan.due}, visits cancelled {plan.cancelled}, "
                  f"mismatches {plan.counts}")


# =============================================================================
# Manual adaptation
# =============================================================================
async def manual_start(bench, first):
    regs = bench.regs
    bench.placement = None
    if first:
        await bench.start(RESET_CYCLES)
    else:
        await bench.reset(RESET_CYCLES)
    await bench.commit_set(bench.committed_set())
    word = PROFILE_RESET[0]["PROF_ADAPT"]
    word = regs.put("PROF_ADAPT", "WIN", MANUAL_WIN, word)
    word = regs.put("PROF_ADAPT", "DEAD_ZONE", MANUAL_DEAD_ZONE, word)
    word = regs.put("PROF_ADAPT", "TRK_WIN", 0, word)
    await bench.write(regs.addr("PROF_ADAPT", 0), word)
    await bench.write(regs.addr("CTRL"), regs.put("CTRL", "ADAPT_EN", 1))


@cocotb.test()
async def test_visit_round_manual(dut):
    """Commit, restore and fallback at every cycle of a manual visit round."""
    bench = VisitBench(dut, "test_visit_round_manual", SEED, 200000)
    regs = bench.regs
    failures = []
    first = True
    for kind in KINDS:
        for offset in ALL_OFFSETS:
            context = f"manual, {kind}"
            for _ in range(TRIES):
                await manual_start(bench, first)
                first = False
                bench.closes = []
                plan = await bench.run_placement(kind, offset)
                placed = bench.placed_offset(plan)
                log_plan(dut, context, plan, placed)
                if placed == offset and (plan.cancelled or offset in (0, GROUPS, GROUPS + 1)):
                    break
            await bench.write(regs.addr("CTRL"), CONTROL_RESET["CTRL"])
            await bench.run(4)
            bank_failures = await bench.final_banks()
            line = report_line(context, plan, placed, bank_failures)
            if line:
                failures.append(line)
                dut._log.warning(line)
    failures += background_failures(bench)
    bench.expect(not failures, "every bank request in and around a manual visit "
                 "round against the closed lane model", "no mismatch",
                 "\n".join(failures))


# =============================================================================
# Under the sequencer
# =============================================================================
async def sequencer_adapting(bench, first):
    bench.placement = None
    if not first:
        await bench.reset(RESET_CYCLES)
    await sequencer_start(bench, MSE_LIMIT, reset=first)
    start = bench.lane.cycle
    while bench.lane.seq.state not in ADAPTING:
        if bench.lane.cycle - start > BRING_UP_LIMIT:
            return False
        await bench.step()
    return True


@cocotb.test()
async def test_visit_round_sequencer(dut):
    """Commit, forced restore and fallback in visit rounds of each stage.

    The lane is brought up afresh after a placement that left the lane and
    the model apart, because every later comparison would follow from it.
    """
    bench = VisitBench(dut, "test_visit_round_sequencer", SEED + 1, 3000000,
                       start_error=16)
    failures = []
    fresh = True
    first = True
    for state in ADAPTING:
        for kind in KINDS:
            for offset in NAMED_OFFSETS:
                context = f"sequencer state {STATE_NAME[state]}, {kind}"
                for _ in range(TRIES):
                    if fresh:
                        if not await sequencer_adapting(bench, first):
                            bench.fail("sequencer bring-up to staged adaptation",
                                       f"within {BRING_UP_LIMIT} cycles",
                                       STATE_NAME[bench.lane.seq.state])
                        first = False
                        bench.closes = []
                    plan = await bench.run_placement(kind, offset, state,
                                                     SEQ_PLACE_LIMIT)
                    placed = bench.placed_offset(plan)
                    log_plan(dut, context, plan, placed)
                    fresh = bool(plan.mismatches) or plan.landed is None
                    # a request with no group visit pending cannot show the
                    # end of a round, so it is tried again
                    if placed == offset and (plan.cancelled or offset >= GROUPS):
                        break
                line = report_line(context, plan, placed, [])
                if line:
                    failures.append(line)
                    dut._log.warning(line)
    failures += background_failures(bench)
    bench.expect(not failures, "every bank request in and around a visit round "
                 "under the sequencer against the closed lane model",
                 "no mismatch", "\n".join(failures))
