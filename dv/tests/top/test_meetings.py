# =============================================================================
# test_meetings.py : requests that meet on one resource in one cycle
# =============================================================================

import cocotb
import numpy as np

from nt_ref import RESET_SET, SRC_PRBS31, CoefSet
from nt_ref_mon import BankState, bank_cycle
from nt_tb_loops import slice_fields, slice_word
from nt_tb_mon import (ALL_FROZEN, HOST_DELAY, IRQ_DELAY, SNAP_BITS, IrqBench,
                       first_irq, force_for_cycle, force_handle,
                       sc_fallback, sc_rollback, sc_timeout, scenario_run)

SEED = 1281
VGA_BIT = 1 << 27

# every coefficient but the VGA code frozen, h2 included
VGA_ONLY = ALL_FROZEN & ~VGA_BIT
NEW_SET = CoefSet(a=77, vga=10, ctle=5)
RESET_VGA = RESET_SET.vga
RESET_CTLE = RESET_SET.ctle
STUCK_SLICE = 5
STUCK_SHIFT = 40


def open_bench(dut, name, seed, cycles=12000):
    bench = IrqBench(dut, name, seed, cycles)
    bench.deferred = False
    return bench


async def event_cycle(bench, seed, scenario, mask):
    """Cycle at whose end the INT_STATUS bit of mask is set, from o_irq."""
    await scenario_run(bench, seed, scenario, mask)
    rise = first_irq(bench)
    bench.expect(rise is not None, "o_irq of the reference run", "high",
                 "never high")
    return rise - IRQ_DELAY


def commit_transfer(bench):
    return (bench.regs.addr("CMD"), bench.regs.const("CMD_COMMIT_MASK"), 0xF)


def read_transfer(bench, name, *index):
    return (bench.regs.addr(name, *index), None, 0xF)


async def bank_words(bench, bank):
    return CoefSet.from_bank_words(await bench.read_bank(bank))


# =============================================================================
# Restore or fallback with a commit
# =============================================================================
def with_shadow(scenario):
    async def run(bench):
        bench.post_set(NEW_SET)
        await bench.idle_apb()
        return await scenario(bench)
    return run


async def restore_commit(dut, name, seed, scenario, int_name):
    """The commit of a CMD.COMMIT meets a restore or fallback."""
    bench = open_bench(dut, name, seed)
    await bench.start()
    regs = bench.regs
    shadowed = with_shadow(scenario)
    request = await event_cycle(bench, seed, shadowed,
                                regs.const(f"INT_{int_name}_MASK"))

    # commit request in the cycle of the restore: access one cycle before
    timed = {request - 2: commit_transfer(bench),
             request + 1: read_transfer(bench, "STATUS")}
    await scenario_run(bench, seed, shadowed,
                       regs.const("INT_COMMIT_DONE_MASK"), timed)
    commit, status = bench.timed_done[-2:]
    bench.expect(commit.access_cycle == request - 1, "commit access cycle",
                 request - 1, commit.access_cycle)
    pending = regs.get("STATUS", "COMMIT_PEND", status.rdata)
    bench.expect(pending == 1, f"STATUS.COMMIT_PEND read in cycle "
                 f"{request + 1}, the cycle after the {int_name.lower()}",
                 1, pending)

    # held one cycle: CTLE from cycle request + 2, COMMIT_DONE set at the
    # end of request + 1
    ctle = [bench.ctle_log[request + k] for k in range(4)]
    wanted = [RESET_CTLE, RESET_CTLE, NEW_SET.ctle, NEW_SET.ctle]
    bench.expect(ctle == wanted,
                 f"o_ctle_code in cycles {request} to {request + 3}",
                 wanted, ctle)
    rise = first_irq(bench)
    bench.expect(rise == request + 1 + IRQ_DELAY, "o_irq of COMMIT_DONE",
                 f"from cycle {request + 1 + IRQ_DELAY}", rise)

    # a W1C of COMMIT_DONE in the cycle that applies the held commit
    done = regs.const("INT_COMMIT_DONE_MASK")
    timed = {request - 2: commit_transfer(bench),
             request: (regs.addr("INT_STATUS"), done, 0xF),
             request + 2: read_transfer(bench, "INT_STATUS")}
    await scenario_run(bench, seed, shadowed, 0, timed)
    clear, status = bench.timed_done[-2:]
    bench.expect(status.rdata & done, f"COMMIT_DONE after a W1C in cycle "
                 f"{clear.access_cycle}, the cycle of the held commit", "set",
                 f"0x{status.rdata:03x}")

    # the sequencer goes on restoring from the new committed bank
    await bench.set_ctrl(seq_en=0)
    for bank in ("COMMITTED", "LASTGOOD", "LIVE"):
        seen = await bank_words(bench, bank)
        bench.expect(seen == NEW_SET, f"{bank} bank after the held commit",
                     NEW_SET, seen)


@cocotb.test()
async def test_restore_and_commit(dut):
    """Restore and commit in one cycle: restore, then the commit."""
    await restore_commit(dut, "test_restore_and_commit", SEED, sc_rollback,
                         "ROLLBACK")


@cocotb.test()
async def test_fallback_and_commit(dut):
    """Fallback and commit in one cycle: fallback, then the commit."""
    await restore_commit(dut, "test_fallback_and_commit", SEED + 1,
                         sc_fallback, "FALLBACK")


# =============================================================================
# Commit with an adaptation step
# =============================================================================
async def sc_vga_steps(bench):
    """VGA adaptation alone on small words, so the code rises each window."""
    regs = bench.regs
    bench.check_loops = False
    bench.adc_source = lambda cycle: bench.random_adc(-100, 100)
    await bench.write(regs.addr("ADAPT_FREEZE"), VGA_ONLY)
    await bench.write(regs.addr("GUARD"), 0xFFFF | 32 << 16)
    await bench.write(regs.addr("PROF_ADAPT", 0), 0 | 8 << 8 | 8 << 16)
    # a host commit clears the preset flag, so ADAPT_CTRL.VGA_TARGET is in force
    await bench.commit(RESET_SET)
    # mean magnitude of about 50 against a target of 64: the code rises
    await bench.write(regs.addr("ADAPT_CTRL"), 64 << 8)
    bench.post_set(NEW_SET)
    await bench.idle_apb()
    await bench.set_ctrl(adapt_en=1)
    await bench.run(400)
    return None


def first_vga_step(bench):
    for cycle in sorted(bench.vga_log):
        if bench.vga_log[cycle] != RESET_VGA:
            return cycle - 1, bench.vga_log[cycle]
    bench.fail("VGA step in the reference run", "a step", "none")


@cocotb.test()
async def test_commit_and_step(dut):
    """Commit and a VGA step in one cycle: commit applied, step dropped."""
    bench = open_bench(dut, "test_commit_and_step", SEED + 2)
    await bench.start()
    await scenario_run(bench, SEED + 2, sc_vga_steps, 0)
    step, stepped = first_vga_step(bench)
    bench.expect(stepped == RESET_VGA + 1, "VGA after the first step",
                 RESET_VGA + 1, stepped)

    timed = {step - 2: commit_transfer(bench)}
    await scenario_run(bench, SEED + 2, sc_vga_steps, 0, timed)
    vga = [bench.vga_log[step + k] for k in range(12)]
    wanted = [RESET_VGA] + [NEW_SET.vga] * 11
    bench.expect(vga == wanted, f"o_vga_code from the cycle {step} of the "
                 f"step and commit", wanted, vga)


# =============================================================================
# APB write and a slice step
# =============================================================================
async def sc_slice_steps(bench):
    """Slice 5 offset by 40 LSB, slice adaptation on, 16-word windows."""
    regs = bench.regs
    bench.check_loops = False

    def words(cycle):
        samples = bench.random_adc(-80, 80)
        samples[STUCK_SLICE::32] += STUCK_SHIFT
        return np.clip(samples, -128, 127)
    bench.adc_source = words
    await bench.write(regs.addr("PROF_ADAPT", 0), 6 | 8 << 8 | 0 << 16)
    transfer = await bench.set_ctrl(slice_adapt_en=1)
    bench.slice_enable = transfer.access_cycle
    await bench.run(60)
    return None


async def slice_read(bench, seed, step, setup, write=None):
    timed = {setup: read_transfer(bench, "SLICE", STUCK_SLICE)}
    if write is not None:
        timed[step - 1] = write
    await scenario_run(bench, seed, sc_slice_steps, 0, timed)
    return slice_fields(bench.timed_done[-1].rdata)


@cocotb.test()
async def test_slice_write_and_step(dut):
    """A SLICE write in the cycle of a slice step: the write wins per field."""
    bench = open_bench(dut, "test_slice_write_and_step", SEED + 3)
    await bench.start()
    regs = bench.regs
    seed = SEED + 3

    # first window: 16 words taken from the cycle after the enable, the last
    # on o_word in e + 16, steps applied at the end of e + 20
    await scenario_run(bench, seed, sc_slice_steps, 0)
    step = bench.slice_enable + 20
    before = await slice_read(bench, seed, step, step)
    after = await slice_read(bench, seed, step, step + 1)
    bench.expect(before == (0, 512) and after[0] == 1,
                 f"SLICE[{STUCK_SLICE}] at the setup cycles {step} and "
                 f"{step + 1} (offset, gain)", "(0, 512) then offset 1",
                 (before, after))

    addr = regs.addr("SLICE", STUCK_SLICE)
    data = slice_word(20, 530)
    cases = ((0xF, (20, 530)), (0xC, (after[0], 530)), (0x3, (20, after[1])))
    wrong = []
    for strobe, wanted in cases:
        seen = await slice_read(bench, seed, step, step + 1,
                                (addr, data, strobe))
        if seen != wanted:
            wrong.append(f"strobes {strobe:04b}: expected {wanted}, seen {seen}")
        await bench.set_ctrl(slice_adapt_en=0)
        last_good = slice_fields(await bench.read(regs.addr("SLICE_LG",
                                                            STUCK_SLICE)))
        written = (20 if strobe & 3 else 0, 530 if strobe & 0xC else 512)
        if last_good != written:
            wrong.append(f"SLICE_LG after strobes {strobe:04b}: expected "
                         f"{written}, seen {last_good}")
    bench.expect(not wrong, f"SLICE[{STUCK_SLICE}] (offset, gain) after a "
                 f"write of (20, 530) in the step cycle {step}, hardware "
                 f"update alone {after}", "the written fields and the "
                 "hardware update of the others", "; ".join(wrong))


# =============================================================================
# CMD.CLR_CNT and a counter increment
# =============================================================================
async def clear_reads(bench, clear, names, setups):
    timed = {clear - 1: (bench.regs.addr("CMD"),
                         bench.regs.const("CMD_CLR_CNT_MASK"), 0xF)}
    for setup, name in zip(setups, names):
        timed[setup] = read_transfer(bench, name)
    return timed


@cocotb.test()
async def test_clear_and_rail_count(dut):
    """CLR_CNT and ADC_SAT_CNT: the increment of the clear cycle is lost."""
    bench = open_bench(dut, "test_clear_and_rail_count", SEED + 4)
    await bench.start()
    clear = 40
    rails = {clear - 3: 1, clear - 2: 2, clear - 1: 4, clear: 8}

    async def scenario(bench):
        def words(cycle):
            samples = bench.random_adc(-100, 100)
            samples[:rails.get(cycle, 0)] = 127
            return samples
        bench.adc_source = words
        await bench.run(clear + 10 - bench.cycle)
    names = ["ADC_SAT_CNT"] * 3
    setups = [clear + 1, clear + 3, clear + 5]
    await scenario_run(bench, SEED + 4, scenario, 0,
                       await clear_reads(bench, clear, names, setups))
    seen = [t.rdata for t in bench.timed_done[1:]]
    # word c - 2 is added in the clear cycle and lost, c - 1 shows in c + 2
    wanted = [0, 4 + 8, 4 + 8]
    bench.expect(seen == wanted, f"ADC_SAT_CNT at setups {setups}, clear in "
                 f"{clear}, rails {rails}", wanted, seen)


@cocotb.test()
async def test_clear_and_underrun_count(dut):
    """CLR_CNT and TX_UNDERRUN_CNT: the increment of the clear cycle is lost."""
    bench = open_bench(dut, "test_clear_and_underrun_count", SEED + 5)
    await bench.start()
    clear = 40
    gaps = {clear - 1, clear, clear + 1}

    async def scenario(bench):
        while bench.cycle < clear + 10:
            await bench.step(offer=bench.cycle + 1 not in gaps)
    names = ["TX_UNDERRUN_CNT"] * 4
    setups = [clear + 1, clear + 3, clear + 5, clear + 7]
    await scenario_run(bench, SEED + 5, scenario, 0,
                       await clear_reads(bench, clear, names, setups))
    seen = [t.rdata for t in bench.timed_done[1:]]
    # a gap in u counts at the end of u (Transmitter Unit, o_underrun), so
    # the gap of c - 1 is cleared, that of c lost and that of c + 1 counted
    wanted = [0, 1, 1, 1]
    if seen != wanted:
        # the same gaps without the clear, read around the last gap
        alone = []
        for setup in (clear, clear + 1, clear + 2):
            timed = {setup: read_transfer(bench, "TX_UNDERRUN_CNT")}
            await scenario_run(bench, SEED + 5, scenario, 0, timed)
            alone.append((setup, bench.timed_done[-1].rdata))
        bench.fail(f"TX_UNDERRUN_CNT at setups {setups}, clear in {clear}, "
                   f"gaps {sorted(gaps)}; without the clear it reads "
                   f"{alone} by setup cycle", wanted, seen)


@cocotb.test()
async def test_clear_and_checker_counts(dut):
    """CLR_CNT and the checker counts: words from c - 1 on are counted."""
    bench = open_bench(dut, "test_clear_and_checker_counts", SEED + 6)
    await bench.start()
    clear = 180
    symbols = {clear - 3: 1, clear - 2: 2, clear - 1: 3, clear: 4}

    async def scenario(bench):
        bench.adc_source = bench.loop_word
        await bench.commit_loopback_set()
        await bench.write(bench.regs.addr("CHK_CTRL"), 15)
        await bench.set_ctrl(tx_src=SRC_PRBS31, chk_pat=1, chk_en=1)
        for host, count in symbols.items():
            bench.plants[host - HOST_DELAY] = [(10 + 7 * k, 1)
                                               for k in range(count)]
        await bench.run(clear + 10 - bench.cycle)
    names = ["CHK_ERR_BITS", "CHK_ERR_WORDS", "CHK_ERR_BITS"]
    setups = [clear + 1, clear + 3, clear + 5]
    await scenario_run(bench, SEED + 6, scenario, 0,
                       await clear_reads(bench, clear, names, setups))
    seen = [t.rdata for t in bench.timed_done[1:]]
    bits = {host: bench.planted_bits.get(host - HOST_DELAY, 0)
            for host in symbols}
    kept = bits[clear - 1] + bits[clear]
    wanted = [0, 2, kept]
    bench.expect(seen == wanted, f"checker counts at setups {setups}, clear "
                 f"in {clear}, planted bits by host word {bits}", wanted,
                 seen)


async def sequencer_count(dut, name, seed, scenario, int_name, field):
    """CLR_CNT in the decision cycle of a sequencer count loses it."""
    bench = open_bench(dut, name, seed)
    await bench.start()
    regs = bench.regs
    # the event pulse comes in the cycle after the decision
    pulse = await event_cycle(bench, seed, scenario,
                              regs.const(f"INT_{int_name}_MASK"))
    decision = pulse - 1

    timed = {decision + 1: read_transfer(bench, "SEQ_STATUS")}
    await scenario_run(bench, seed, scenario, 0, timed)
    counted = regs.get("SEQ_STATUS", field, bench.timed_done[-1].rdata)
    bench.expect(counted == 1, f"SEQ_STATUS.{field} read in the cycle after "
                 f"the decision {decision}", 1, counted)

    timed = {decision - 1: (regs.addr("CMD"),
                            regs.const("CMD_CLR_CNT_MASK"), 0xF),
             decision + 1: read_transfer(bench, "SEQ_STATUS")}
    await scenario_run(bench, seed, scenario, 0, timed)
    counted = regs.get("SEQ_STATUS", field, bench.timed_done[-1].rdata)
    bench.expect(counted == 0, f"SEQ_STATUS.{field} after CLR_CNT in the "
                 f"decision cycle {decision}", 0, counted)


@cocotb.test()
async def test_clear_and_timeout_count(dut):
    """CLR_CNT in the cycle of a timeout decision."""
    await sequencer_count(dut, "test_clear_and_timeout_count", SEED + 7,
                          sc_timeout, "TIMEOUT", "TIMEOUTS")


@cocotb.test()
async def test_clear_and_rollback_count(dut):
    """CLR_CNT in the cycle of a rollback decision."""
    await sequencer_count(dut, "test_clear_and_rollback_count", SEED + 8,
                          sc_rollback, "ROLLBACK", "ROLLBACKS")


@cocotb.test()
async def test_clear_and_fallback_count(dut):
    """CLR_CNT in the cycle of a fallback decision."""
    await sequencer_count(dut, "test_clear_and_fallback_count", SEED + 9,
                          sc_fallback, "FALLBACK", "FALLBACKS")


# =============================================================================
# Forced snapshot commands
# =============================================================================
# The sequencer issues one snapshot command per cycle, and its restores come
# at cycles that the adaptation does not follow, so these meetings force the
# snapshot command net of nt_top in one cycle.
async def forced_run(bench, seed, forces, timed=None, cycles=150):
    """VGA steps with forced snapshot commands at chosen cycles."""
    handle = force_handle(bench, "snap")

    async def scenario(bench):
        # forced restores and held commits move the live set away from the
        # lane model, which follows host commits only
        bench.check_rx = False
        for cycle, names in forces.items():
            value = sum(SNAP_BITS[name] for name in names)
            cocotb.start_soon(force_for_cycle(bench, handle, value, cycle))
        await sc_vga_steps(bench)
    await scenario_run(bench, seed, scenario, 0, timed)


def vga_steps(bench, first, count):
    steps = []
    for cycle in sorted(bench.vga_log):
        if cycle > first and bench.vga_log[cycle] != bench.vga_log[cycle - 1]:
            steps.append(cycle - 1)
    return steps[:count]


async def forced_meeting(dut, name, seed, plan):
    """plan(steps) gives (forces, commit access cycle or None, checks)."""
    bench = open_bench(dut, name, seed)
    await bench.start()
    force_handle(bench, "snap")
    await scenario_run(bench, seed, sc_vga_steps, 0)
    steps = vga_steps(bench, 0, 6)
    forces, access, check = plan(steps)
    timed = {access - 1: commit_transfer(bench)} if access else None
    await forced_run(bench, seed, forces, timed)
    bench.expect(len(forces) > 0 and not bench.force_misses,
                 "forced snapshot commands seen on the net (cycle, forced, "
                 "seen)", "every one", bench.force_misses)
    await bench.set_ctrl(adapt_en=0)
    banks = {bank: await bank_words(bench, bank)
             for bank in ("LIVE", "COMMITTED", "LASTGOOD")}
    check(bench, steps, banks)


def vga_at(bench, cycle):
    return bench.vga_log[cycle]


@cocotb.test()
async def test_restore_and_step(dut):
    """Forced restore in a VGA step cycle: restored VGA, step dropped."""
    def plan(steps):
        def check(bench, steps, banks):
            seen = vga_at(bench, steps[1] + 1)
            bench.expect(seen == RESET_VGA, "VGA after the restore",
                         RESET_VGA, seen)
        return {steps[1]: ("restore",)}, None, check
    await forced_meeting(dut, "test_restore_and_step", SEED + 10, plan)


@cocotb.test()
async def test_fallback_and_step(dut):
    """Forced fallback in a VGA step cycle: committed VGA, step dropped."""
    def plan(steps):
        def check(bench, steps, banks):
            seen = vga_at(bench, steps[1] + 1)
            bench.expect(seen == RESET_VGA, "VGA after the fallback",
                         RESET_VGA, seen)
        return {steps[1]: ("fallback",)}, None, check
    await forced_meeting(dut, "test_fallback_and_step", SEED + 11, plan)


@cocotb.test()
async def test_restore_commit_and_step(dut):
    """Restore, commit and step: restore, commit next cycle, step dropped."""
    def plan(steps):
        def check(bench, steps, banks):
            seen = [vga_at(bench, steps[1] + k) for k in (1, 2)]
            bench.expect(seen == [RESET_VGA, NEW_SET.vga], "VGA after the "
                         "restore and the held commit",
                         [RESET_VGA, NEW_SET.vga], seen)
        return {steps[1]: ("restore",)}, steps[1] - 1, check
    await forced_meeting(dut, "test_restore_commit_and_step", SEED + 12, plan)


def snapshot_plan(events):
    """Forced snapshot commands at VGA steps, banks checked by the model.

    events holds (step index, commands, commit) with the commit request in
    the same cycle when commit is true.
    """
    def plan(steps):
        forces = {steps[index] + 2: names for index, names, _ in events}
        commits = [steps[index] + 2 for index, _, commit in events if commit]

        def check(bench, steps, banks):
            state = BankState(RESET_SET, RESET_SET, RESET_SET, RESET_SET)
            last = max(forces) + 1
            for cycle in range(last + 1):
                live = CoefSet(vga=bench.vga_log[cycle + 1])
                names = forces.get(cycle, ())
                state, _ = bank_cycle(
                    state, commit=NEW_SET if cycle in commits else None,
                    capture="capture" in names, promote="promote" in names,
                    restore="restore" in names, fallback="fallback" in names,
                    step=live if live != state.live else None,
                    freeze_taps=(1 << 24) - 1,
                    freeze={"H1": 1, "A": 1, "LEVELS": 1, "H2": 1})
            bench.expect(banks["LASTGOOD"].vga == state.lastgood.vga,
                         "LASTGOOD VGA against the bank model",
                         state.lastgood.vga, banks["LASTGOOD"].vga)
            bench.expect(banks["COMMITTED"] == state.committed,
                         "COMMITTED against the bank model", state.committed,
                         banks["COMMITTED"])
        # the commit of an access in cycle t is requested in t + 1
        return forces, (commits[0] - 1 if commits else None), check
    return plan


@cocotb.test()
async def test_capture_and_promote(dut):
    """Capture, then capture and promote in one cycle, then promote."""
    plan = snapshot_plan([(0, ("capture",), False),
                          (2, ("capture", "promote"), False),
                          (4, ("promote",), False)])
    await forced_meeting(dut, "test_capture_and_promote", SEED + 13, plan)


@cocotb.test()
async def test_commit_and_capture(dut):
    """Commit and capture in one cycle: the capture is never promoted."""
    plan = snapshot_plan([(1, ("capture",), True), (3, ("promote",), False)])
    await forced_meeting(dut, "test_commit_and_capture", SEED + 14, plan)


@cocotb.test()
async def test_commit_and_promote(dut):
    """Commit and promote in one cycle: the commit wins."""
    plan = snapshot_plan([(0, ("capture",), False), (2, ("promote",), True)])
    await forced_meeting(dut, "test_commit_and_promote", SEED + 15, plan)


@cocotb.test()
async def test_fallback_and_snapshots(dut):
    """Fallback with a capture, then with a promote: fallback alone acts."""
    plan = snapshot_plan([(0, ("capture",), False),
                          (1, ("fallback", "capture"), False),
                          (3, ("fallback", "promote"), False)])
    await forced_meeting(dut, "test_fallback_and_snapshots", SEED + 16, plan)


# =============================================================================
# Register writes against a held commit and a restore or fallback
# =============================================================================
@cocotb.test()
async def test_shadow_write_and_held_commit(dut):
    """A SHADOW write in the cycle that applies a held commit stays in SHADOW."""
    bench = open_bench(dut, "test_shadow_write_and_held_commit", SEED + 17)
    await bench.start()
    regs = bench.regs
    seed = SEED + 17
    shadowed = with_shadow(sc_rollback)
    request = await event_cycle(bench, seed, shadowed,
                                regs.const("INT_ROLLBACK_MASK"))

    h1_addr = regs.bank("SHADOW", "DFE")
    timed = {request - 2: commit_transfer(bench),
             request: (h1_addr, 55, 0xF)}
    await scenario_run(bench, seed, shadowed, 0, timed)
    commit, write = bench.timed_done[-2:]
    bench.expect((commit.access_cycle, write.access_cycle)
                 == (request - 1, request + 1), "commit and SHADOW write "
                 "access cycles", (request - 1, request + 1),
                 (commit.access_cycle, write.access_cycle))
    ctle = [bench.ctle_log[request + k] for k in (1, 2)]
    bench.expect(ctle == [RESET_CTLE, NEW_SET.ctle], "o_ctle_code around "
                 "the held commit", [RESET_CTLE, NEW_SET.ctle], ctle)
    await bench.set_ctrl(seq_en=0)
    committed = await bank_words(bench, "COMMITTED")
    shadow = await bench.read(h1_addr)
    bench.expect(committed == NEW_SET and shadow == 55, "COMMITTED and "
                 "SHADOW.H1 after the write", (NEW_SET, 55), (committed, shadow))


async def slice_write_meeting(dut, name, seed, scenario, int_name):
    bench = open_bench(dut, name, seed)
    await bench.start()
    regs = bench.regs
    request = await event_cycle(bench, seed, scenario,
                                regs.const(f"INT_{int_name}_MASK"))
    data = slice_word(20, 530)
    timed = {request - 1: (regs.addr("SLICE", 3), data, 0xF)}
    await scenario_run(bench, seed, scenario, 0, timed)
    write = bench.timed_done[-1]
    bench.expect(write.access_cycle == request, "SLICE write access cycle",
                 request, write.access_cycle)
    await bench.set_ctrl(seq_en=0)
    live = slice_fields(await bench.read(regs.addr("SLICE", 3)))
    last_good = slice_fields(await bench.read(regs.addr("SLICE_LG", 3)))
    other = slice_fields(await bench.read(regs.addr("SLICE", 4)))
    bench.expect((live, last_good, other) == ((20, 530), (20, 530), (0, 512)),
                 f"SLICE[3], SLICE_LG[3] and SLICE[4] after a write in the "
                 f"{int_name.lower()} cycle {request}",
                 ((20, 530), (20, 530), (0, 512)), (live, last_good, other))


@cocotb.test()
async def test_slice_write_and_restore(dut):
    """A SLICE write in the cycle of a restore loads every copy of its slice."""
    await slice_write_meeting(dut, "test_slice_write_and_restore", SEED + 18,
                              sc_rollback, "ROLLBACK")


@cocotb.test()
async def test_slice_write_and_fallback(dut):
    """A SLICE write in the cycle of a fallback wins over the host copy."""
    await slice_write_meeting(dut, "test_slice_write_and_fallback", SEED + 19,
                              sc_fallback, "FALLBACK")


# =============================================================================
# Several command bits in one write
# =============================================================================
@cocotb.test()
async def test_command_bits_together(dut):
    """COMMIT, CLR_CNT and CHK_RESEED in one CMD write each act alone."""
    bench = open_bench(dut, "test_command_bits_together", SEED + 20, 2000)
    await bench.start()
    regs = bench.regs
    bench.adc_source = bench.loop_word
    await bench.commit_loopback_set()
    await bench.write(regs.addr("CHK_CTRL"), 15)
    await bench.set_ctrl(tx_src=SRC_PRBS31, chk_pat=1, chk_en=1)
    await bench.run(30)
    bench.plants[bench.cycle + 2] = [(10, 1), (20, 1)]
    await bench.run(HOST_DELAY + 6)
    bench.post_set(NEW_SET)
    await bench.idle_apb()
    before = await bench.read(regs.addr("CHK_ERR_BITS"))
    bench.expect(before == 2, "CHK_ERR_BITS before the command", 2, before)

    mask = (regs.const("CMD_COMMIT_MASK") | regs.const("CMD_CLR_CNT_MASK")
            | regs.const("CMD_CHK_RESEED_MASK"))
    command = await bench.write(regs.addr("CMD"), mask)
    status = bench.post(regs.addr("STATUS"))
    await bench.wait(status)
    counts = await bench.read(regs.addr("CHK_ERR_BITS"))
    await bench.run(4)
    access = command.access_cycle
    ctle = [bench.ctle_log[access + k] for k in (1, 2)]
    lock = regs.get("STATUS", "CHK_LOCK", status.rdata)
    bench.expect((ctle, counts, lock) == ([0, NEW_SET.ctle], 0, 0),
                 "o_ctle_code in a + 1 and a + 2, CHK_ERR_BITS and "
                 "STATUS.CHK_LOCK after the write",
                 ([0, NEW_SET.ctle], 0, 0), (ctle, counts, lock))
    await bench.run(HOST_DELAY + 10)
    lock = regs.get("STATUS", "CHK_LOCK", await bench.read(regs.addr("STATUS")))
    bench.expect(lock == 1, "checker lock again after the reseed", 1, lock)


# =============================================================================
# Sequencer restart against a snapshot command
# =============================================================================
@cocotb.test()
async def test_restart_and_restore(dut):
    """CMD.SEQ_RESTART in the cycle of a restore: the restore is applied."""
    bench = open_bench(dut, "test_restart_and_restore", SEED + 21)
    await bench.start()
    regs = bench.regs
    seed = SEED + 21
    mask = regs.const("INT_ROLLBACK_MASK")
    request = await event_cycle(bench, seed, sc_rollback, mask)

    timed = {request - 1: (regs.addr("CMD"),
                           regs.const("CMD_SEQ_RESTART_MASK"), 0xF),
             request + 1: read_transfer(bench, "SEQ_STATUS")}
    await scenario_run(bench, seed, sc_rollback, mask, timed)
    restart, status = bench.timed_done[-2:]
    bench.expect(restart.access_cycle == request, "restart access cycle",
                 request, restart.access_cycle)
    rise = first_irq(bench)
    state = regs.get("SEQ_STATUS", "STATE", status.rdata)
    bench.expect((rise, state) == (request + IRQ_DELAY, 1),
                 f"o_irq rise of ROLLBACK and SEQ_STATUS.STATE in cycle "
                 f"{request + 1} after a restart in the restore cycle "
                 f"{request}", (request + IRQ_DELAY, 1), (rise, state))
