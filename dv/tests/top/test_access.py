# =============================================================================
# test_access.py : legal use of the test access nets and counters
# =============================================================================

from dataclasses import replace

import cocotb
from cocotb.handle import Deposit, Force, Release

from nt_ref import LOOPBACK_SET, N_TAPS
from nt_ref_closed import H1, H2, LEVEL, VGA_INDEX, A, Registers, apply_steps
from nt_tb_adapt import freeze_word
from nt_tb_loops import STATE_CODE, LoopBench
from nt_tb_mon import FORCE_NETS
from nt_regmap import CONTROL_RESET
from test_h2_drain import live_set
from test_seq import configure

SEED = 3401
DEPOSIT = 1000
HOLD_CYCLES = 6             # cycles checked after a forced step


# coef_mask_t bits by model index: FFE taps, h1, a, levels, VGA code, h2
def mask_bit(index):
    if index < N_TAPS:
        return index
    order = [H1, A, LEVEL, LEVEL + 1, LEVEL + 2, LEVEL + 3, VGA_INDEX, H2]
    return N_TAPS + order.index(index)


def mask_word(indices):
    return sum(1 << mask_bit(index) for index in indices)


# =============================================================================
# Bench
# =============================================================================
class AccessBench(LoopBench):
    """Loop bench with one-cycle forces and deposits, the live bank and the
    sequencer state of nt_top kept for every cycle."""

    def __init__(self, dut, test, seed, max_cycles):
        super().__init__(dut, test, seed, max_cycles)
        self.forces = {}
        self.deposits = {}
        self.forced = []
        self.live_trace = {}
        self.state_trace = {}
        # forced steps move the live bank away from the bench's mirror
        self.check_rx = False
        self.check_loops = False

    def before_drive(self):
        for handle in self.forced:
            handle.value = Release()
        self.forced = []
        for handle, value in self.forces.pop(self.cycle, ()):
            handle.value = Force(value)
            self.forced.append(handle)
        for handle, value in self.deposits.pop(self.cycle, ()):
            handle.value = Deposit(value)

    def compare(self, out, live):
        super().compare(out, live)
        self.live_trace[self.cycle] = live_set(self.port("live_bank"))
        self.state_trace[self.cycle] = self.port("seq_state")

    def register_model(self):
        """Register fields of the model after every completed write."""
        registers = Registers()
        for transfer in self.transfers:
            if transfer.done and transfer.write and not transfer.error:
                registers.write(transfer.addr, transfer.data, transfer.strobe)
        return registers

    def force_step(self, cycle, up=(), down=()):
        adapt = self.dut.u_adapt
        self.forces[cycle] = [(adapt.step_valid, 1),
                              (adapt.step_up, mask_word(up)),
                              (adapt.step_down, mask_word(down))]

    def check_live(self, first, last, wanted, label):
        for cycle in range(first, last + 1):
            seen = self.live_trace[cycle]
            if seen != wanted:
                fields = [name for name in ("mode", "main_pos", "ffe", "h1", "h2",
                                            "a", "level", "vga", "ctle")
                          if getattr(seen, name) != getattr(wanted, name)]
                self.fail(f"live bank in cycle {cycle}, {label} (fields {fields})",
                          {name: getattr(wanted, name) for name in fields},
                          {name: getattr(seen, name) for name in fields})


async def open_bench(dut, name, seed, max_cycles=1500):
    bench = AccessBench(dut, name, seed, max_cycles)
    await bench.start()
    return bench


async def forced_step_case(bench, committed, up, down, label):
    """Commit a set, force one step four cycles later, and compare the live
    bank before and after it with the model's core step."""
    await bench.commit(committed)
    await bench.idle_apb()
    await bench.run(4)
    cycle = bench.cycle + 1
    bench.force_step(cycle, up, down)
    await bench.run(HOLD_CYCLES + 1)
    config = bench.register_model().config
    wanted, moved = apply_steps(committed, set(up), set(down), config)
    bench.expect(moved, f"model step of {label}", "a coefficient moved", "none")
    bench.check_live(cycle - 3, cycle, committed, f"before the step of {label}")
    bench.check_live(cycle + 1, cycle + HOLD_CYCLES, wanted,
                     f"after the forced step of {label} in cycle {cycle}")
    return cycle


# =============================================================================
# Deposited counter
# =============================================================================
@cocotb.test()
async def test_access_underrun_deposit(dut):
    """TX_UNDERRUN_CNT deposited with 1000 in a run of cycles without a host
    word counts on from 1000, one per cycle without a word."""
    bench = await open_bench(dut, "test_access_underrun_deposit", SEED)
    regs = bench.regs
    await bench.run(10)
    handle = dut
    for name in FORCE_NETS["tx_underrun_cnt"].split("."):
        handle = getattr(handle, name)

    # the gap opens before the deposit and runs on after it
    for _ in range(3):
        await bench.step(offer=False)
    bench.deposits[bench.cycle + 1] = [(handle, DEPOSIT)]
    missing = 5
    for _ in range(missing):
        await bench.step(offer=False)
    await bench.run(4)
    seen = await bench.read(regs.addr("TX_UNDERRUN_CNT"))
    wanted = DEPOSIT + missing
    bench.expect(seen == wanted, f"TX_UNDERRUN_CNT after a deposit of {DEPOSIT} in "
                 f"the first of {missing} cycles without a word", wanted, seen)

    # a second deposit between two cycles without a word, then single gaps
    await bench.step(offer=False)
    bench.deposits[bench.cycle + 1] = [(handle, 2 * DEPOSIT)]
    await bench.step(offer=False)
    for _ in range(3):
        await bench.step()
        await bench.step(offer=False)
    await bench.run(4)
    seen = await bench.read(regs.addr("TX_UNDERRUN_CNT"))
    wanted = 2 * DEPOSIT + 4
    bench.expect(seen == wanted, f"TX_UNDERRUN_CNT after a deposit of {2 * DEPOSIT} "
                 "and 4 more cycles without a word", wanted, seen)
    bench.finish()


# =============================================================================
# Forced steps
# =============================================================================
@cocotb.test()
async def test_access_step_frozen(dut):
    """ADAPT_FREEZE with tap 5 and LEVELS set, then forced steps of taps 5
    and 6 and the four levels, up and down, and at the clamps."""
    bench = await open_bench(dut, "test_access_step_frozen", SEED + 1)
    regs = bench.regs
    await bench.write(regs.addr("ADAPT_FREEZE"), freeze_word(regs, taps=(5,), levels=True))
    await bench.run(4)
    levels = [LEVEL + q for q in range(4)]
    base = replace(LOOPBACK_SET, ffe=tuple(
        {5: 20, 6: -30, 7: 511, 8: -512}.get(k, v)
        for k, v in enumerate(LOOPBACK_SET.ffe)))
    await forced_step_case(bench, base, up=[5, 6] + levels, down=[],
                           label="taps 5 and 6 and the levels up")
    await forced_step_case(bench, base, up=[], down=[5, 6] + levels,
                           label="taps 5 and 6 and the levels down")
    await forced_step_case(bench, base, up=[7, 5], down=[8, 6],
                           label="taps 7 up and 8 down at their clamps")
    bench.finish()


@cocotb.test()
async def test_access_step_first_pre(dut):
    """CTRL.CDR_EN set with m = 1 and a forced step of taps 0 and 2, up and
    then down: c(m - 1) steps like any tap."""
    bench = await open_bench(dut, "test_access_step_first_pre", SEED + 2)
    bench.adc_source = lambda cycle: bench.random_adc(-120, 120)
    await bench.set_ctrl(cdr_en=1)
    committed = replace(LOOPBACK_SET.with_main(1), ffe=tuple(
        {0: -12, 1: 128, 2: 25}.get(k, 0) for k in range(N_TAPS)))
    await forced_step_case(bench, committed, up=[0, 2], down=[],
                           label="taps 0 and 2 up with the CDR loop enabled")
    await forced_step_case(bench, committed, up=[], down=[0, 2],
                           label="taps 0 and 2 down with the CDR loop enabled")
    bench.finish()


@cocotb.test()
async def test_access_step_outer_level(dut):
    """ADAPT_CTRL.MAIN_EN set and a forced step of L(3), then of L(3) with
    L(0) and the main tap."""
    bench = await open_bench(dut, "test_access_step_outer_level", SEED + 3)
    regs = bench.regs
    await bench.write(regs.addr("ADAPT_CTRL"),
                      regs.put("ADAPT_CTRL", "MAIN_EN", 1, CONTROL_RESET["ADAPT_CTRL"]))
    await forced_step_case(bench, LOOPBACK_SET, up=[LEVEL + 3], down=[],
                           label="L(3) up with MAIN_EN set")
    await forced_step_case(bench, LOOPBACK_SET, up=[0], down=[LEVEL + 3, LEVEL],
                           label="L(3) and L(0) down and c(0) up with MAIN_EN set")
    bench.finish()


@cocotb.test()
async def test_access_step_h2_stage0(dut):
    """A forced step of h2 while the sequencer is in adaptation stage 0, with
    every other coefficient frozen, so that only the step moves the bank."""
    bench = await open_bench(dut, "test_access_step_h2_stage0", SEED + 4, max_cycles=9000)
    regs = bench.regs
    bench.adc_source = bench.loop_word
    bench.tx_source = lambda cycle: bench.random_host()
    await bench.commit_loopback_set()
    freeze = freeze_word(regs, taps=range(N_TAPS), h1=True, a=True, levels=True,
                         vga=True)
    await configure(bench, adapt_win=2, timeouts=(8, 8, 16, 32), freeze=freeze)
    await bench.set_ctrl(seq_en=1)
    stage0 = STATE_CODE["STAGE0"]

    # a few cycles into STAGE0, so that the stage is in force at the unit
    held = 0
    for _ in range(6000):
        await bench.step()
        held = held + 1 if bench.state_trace.get(bench.cycle) == stage0 else 0
        if held == 8:
            break
    bench.expect(held == 8, "sequencer in STAGE0 for 8 cycles", "within 6000 cycles",
                 f"state {bench.state_trace.get(bench.cycle)}")
    expected = LOOPBACK_SET
    for label, up, down in (("up", [H2], []), ("down", [], [H2])):
        bench.check_live(bench.cycle - 3, bench.cycle, expected,
                         f"in STAGE0 before the h2 step {label}")
        cycle = bench.cycle + 1
        bench.force_step(cycle, up, down)
        await bench.run(HOLD_CYCLES + 1)
        states = {bench.state_trace[c] for c in range(cycle - 8, cycle + HOLD_CYCLES + 1)}
        bench.expect(states == {stage0}, f"sequencer state around the h2 step {label}",
                     "STAGE0 throughout", sorted(states))
        config = bench.register_model().config
        expected, moved = apply_steps(expected, set(up), set(down), config)
        bench.expect(moved, f"model step of h2 {label}", "h2 moved", "none")
        bench.check_live(cycle + 1, cycle + HOLD_CYCLES, expected,
                         f"after the forced h2 step {label} in STAGE0 (cycle {cycle})")
    bench.finish()
