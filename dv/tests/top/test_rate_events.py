# =============================================================================
# test_rate_events.py : interrupt events around the lane reset of a change
# =============================================================================

import cocotb
import numpy as np

from nt_ref import Prbs
from nt_ref_mon import replay
from nt_tb import PORT_SYM, RATE_NAMES, RATE_R106, RATE_R212
from nt_tb_loops import GRAY_BITS, LEVEL_SAMPLE, LoopBench
from nt_tb_mon import ALL_FROZEN, LOCK_ALWAYS, LOCK_NEVER
from test_prbs_checker import controls_of

SEED = 3501
CHK_PAT_PRBS31 = 1
SETTLE = 40                 # cycles from the end of a change to a settled lane
PHASES = 16                 # window of 16 cycles or words, one change per phase

# level index of each Gray value b1 b0
LEVEL_OF_GRAY = {int(value): index for index, value in enumerate(GRAY_BITS)}
SMALL_LEVELS = np.array([-36, -12, 12, 36], dtype=np.int64)


# =============================================================================
# Bench and stimulus
# =============================================================================
class EventBench(LoopBench):
    """Loop bench with the enabled INT_STATUS bits checked after each change."""

    def __init__(self, dut, test, seed, max_cycles):
        super().__init__(dut, test, seed, max_cycles)
        self.enabled_from = None

    async def enable(self, name):
        regs = self.regs
        mask = regs.mask("INT_STATUS", name)
        await self.write(regs.addr("INT_STATUS"), 0xFFFFFFFF)
        transfer = await self.write(regs.addr("INT_ENABLE"), mask)
        self.enabled_from = transfer.access_cycle + 2
        return mask

    async def status_clear(self, name, label):
        regs = self.regs
        status = await self.read(regs.addr("INT_STATUS"))
        seen = regs.get("INT_STATUS", name, status)
        self.expect(seen == 0, f"INT_STATUS.{name} {label}", 0, hex(status))

    def check_irq_low(self, label):
        high = [entry.cycle for entry in self.log
                if entry.cycle >= self.enabled_from and entry.irq]
        self.expect(not high, f"o_irq {label}", "low in every cycle",
                    f"high in cycles {high[:8]}")

    async def status_field(self, reg, name):
        return self.regs.get(reg, name, await self.read(self.regs.addr(reg)))


class PrbsWords:
    """ADC words of PRBS-31 host bits Gray-mapped onto the four levels, one
    stream through every change."""

    def __init__(self, bench, levels=LEVEL_SAMPLE):
        self.bench = bench
        self.levels = levels
        self.prbs = Prbs(31)

    def __call__(self, cycle):
        bits = self.prbs.next_bits(2 * self.bench.active()).astype(np.int64)
        gray = 2 * bits[1::2] + bits[0::2]
        index = np.array([LEVEL_OF_GRAY[int(value)] for value in gray], dtype=np.int64)
        return self.levels[index]


def random_levels(bench, levels):
    return lambda cycle: levels[bench.rng.integers(0, 4, bench.active())]


async def change_rate(bench, rate):
    """Change the rate and commit the loopback set in place of the new
    rate's reset set; returns the change."""
    change = await bench.set_rate(rate)
    await bench.commit_loopback_set()
    return change


# =============================================================================
# PRBS checker
# =============================================================================
def checker_segments(bench):
    """Checker model on the model's host words, restarted at each lane reset,
    where the checker takes its reset values."""
    words = {entry.cycle: (entry.model.rx_bits if entry.model.rx_valid else None)
             for entry in bench.log}
    restarts = [change.restart for change in bench.changes
                if change.new is not None and change.restart <= bench.cycle]
    controls = controls_of(bench)
    segments = []
    first = 0
    for end in restarts + [bench.cycle + 1]:
        segment = {cycle: bits for cycle, bits in words.items() if first <= cycle < end}
        segments.append((first, end, replay(segment, controls)))
        first = end + 1
    return segments


def model_lock_at(segments, setup):
    """Lock that a read with its setup phase in cycle setup returns; a lane
    reset in cycle setup - 1 shows the reset value."""
    for first, end, trace in segments:
        if first <= setup - 1 < end:
            return trace.lock_at(setup)
    return 0


async def chk_lol_run(dut, name, seed, start_rate, plan):
    """plan lists (CHK_CTRL.LIMIT, new rate) of each change, in order."""
    bench = EventBench(dut, name, seed, 600 + 240 * len(plan))
    bench.adc_source = PrbsWords(bench)
    await bench.start()
    regs = bench.regs
    if start_rate != RATE_R106:
        await bench.set_rate(start_rate)
    await bench.commit_loopback_set()
    await bench.enable("CHK_LOL")
    await bench.set_ctrl(chk_en=1, chk_pat=CHK_PAT_PRBS31)
    reads = []
    for limit, rate in plan:
        await bench.write(regs.addr("CHK_CTRL"), limit)
        await bench.run(SETTLE)
        label = f"before the change to {RATE_NAMES[rate]} with LIMIT {limit}"
        lock = await bench.status_field("STATUS", "CHK_LOCK")
        bench.expect(lock == 1, f"STATUS.CHK_LOCK {label}", 1, lock)
        change = await bench.set_rate(rate)

        # the lane reset clears the lock, and no word of the old rate is
        # presented in the lane reset cycle
        reads.append((bench.post(regs.addr("STATUS")), limit, change))
        await bench.commit_loopback_set()
        await bench.run(SETTLE)
        await bench.status_clear("CHK_LOL", f"after the change to {RATE_NAMES[rate]} "
                                 f"(lane reset in cycle {change.restart}, LIMIT {limit})")
        bench.check_irq_low(f"with INT_ENABLE.CHK_LOL through the change to "
                            f"{RATE_NAMES[rate]} (lane reset in cycle {change.restart}, "
                            f"LIMIT {limit})")

    traces = checker_segments(bench)
    lol = [cycle for _, _, trace in traces for cycle in trace.lol]
    bench.expect(not lol, "loss-of-lock words of the checker model", "none", lol[:6])
    for transfer, limit, change in reads:
        wanted = model_lock_at(traces, transfer.setup_cycle)
        seen = regs.get("STATUS", "CHK_LOCK", transfer.rdata)
        bench.expect(seen == wanted, f"STATUS.CHK_LOCK read with setup in cycle "
                     f"{transfer.setup_cycle}, lane reset in {change.restart} "
                     f"(LIMIT {limit})", wanted, seen)
    seen = await bench.status_field("STATUS", "CHK_LOCK")
    bench.expect(seen == 1, "STATUS.CHK_LOCK at the end", 1, seen)
    bench.finish()


@cocotb.test()
async def test_rate_events_chk_lol_up(dut):
    """Checker locked with LIMIT 0, change R106 to R212: no CHK_LOL."""
    await chk_lol_run(dut, "test_rate_events_chk_lol_up", SEED, RATE_R106,
                      [(0, RATE_R212)])


@cocotb.test()
async def test_rate_events_chk_lol_down(dut):
    """Checker locked with LIMIT 0, change R212 to R106: no CHK_LOL."""
    await chk_lol_run(dut, "test_rate_events_chk_lol_down", SEED + 1, RATE_R212,
                      [(0, RATE_R106)])


@cocotb.test()
async def test_rate_events_chk_lol_limits(dut):
    """LIMIT 1 to 15, a change each way for each: no CHK_LOL, and the lane
    reset clears the lock."""
    plan = [(limit, rate) for limit in range(1, 16) for rate in (RATE_R212, RATE_R106)]
    await chk_lol_run(dut, "test_rate_events_chk_lol_limits", SEED + 2, RATE_R106, plan)


# =============================================================================
# Signal detect, CDR lock, rails and the divergence guard
# =============================================================================
async def event_seen(bench, name, what):
    """The enabled bit is set and o_irq high after an event of its own, so
    the sweep before it could see one."""
    regs = bench.regs
    status = await bench.read(regs.addr("INT_STATUS"))
    seen = regs.get("INT_STATUS", name, status)
    bench.expect(seen == 1, f"INT_STATUS.{name} after {what}", 1, hex(status))
    await bench.run(2)
    irq = bench.port("o_irq")
    bench.expect(irq == 1, f"o_irq after {what}", 1, irq)


async def phase_sweep(bench, name, wait, label, check_before=None):
    """Changes to R212 and back with the change moved one cycle along the
    unit's window each time; the bit stays clear and o_irq low."""
    for phase in range(PHASES):
        for rate in (RATE_R212, RATE_R106):
            await bench.run(wait + phase)
            if check_before is not None:
                await check_before(f"before the change to {RATE_NAMES[rate]}, phase {phase}")
            change = await change_rate(bench, rate)
            await bench.run(4)
            await bench.status_clear(name, f"after the change to {RATE_NAMES[rate]} "
                                     f"(lane reset in cycle {change.restart}, {label})")
    bench.check_irq_low(f"with INT_ENABLE.{name} through every change ({label})")
    await bench.run(wait)


@cocotb.test()
async def test_rate_events_los(dut):
    """Signal detect set on words of mean magnitude 24 against ON 20 and OFF
    16, 16-cycle windows, changes both ways at every window phase: no LOS,
    because the flag falls only by the lane reset."""
    bench = EventBench(dut, "test_rate_events_los", SEED + 3, 8000)
    bench.adc_source = random_levels(bench, SMALL_LEVELS)
    await bench.start()
    regs = bench.regs
    await bench.write(regs.addr("SIGDET"), 0 | 20 << 8 | 16 << 16)
    await bench.commit_loopback_set()
    await bench.run(SETTLE)
    await bench.enable("LOS")

    async def detected(label):
        seen = await bench.status_field("STATUS", "SIG_DET")
        bench.expect(seen == 1, f"STATUS.SIG_DET {label}", 1, seen)
    await phase_sweep(bench, "LOS", SETTLE, "SIGDET.WIN 0", detected)
    bench.adc_source = None
    await bench.run(SETTLE)
    await event_seen(bench, "LOS", "a loss of signal")
    bench.finish()


@cocotb.test()
async def test_rate_events_lol(dut):
    """CDR locked with every window good and 16-word lock windows, changes
    both ways at every window phase: no LOL, because the lock falls only by
    the lane reset."""
    bench = EventBench(dut, "test_rate_events_lol", SEED + 4, 12000)
    bench.adc_source = lambda cycle: bench.random_adc(-100, 100)
    bench.check_loops = False
    await bench.start()
    regs = bench.regs
    await bench.write(regs.addr("CDR_EYE"), 0)
    await bench.write(regs.addr("CDR_LOCK1"), 0)
    await bench.write(regs.addr("CDR_LOCK0"), LOCK_ALWAYS)
    await bench.commit_loopback_set()
    await bench.set_ctrl(cdr_en=1)
    await bench.run(2 * SETTLE)
    await bench.enable("LOL")

    async def locked(label):
        seen = await bench.status_field("STATUS", "CDR_LOCK")
        bench.expect(seen == 1, f"STATUS.CDR_LOCK {label}", 1, seen)
    await phase_sweep(bench, "LOL", 2 * SETTLE, "CDR_LOCK1.WIN 0", locked)
    await bench.write(regs.addr("CDR_LOCK0"), LOCK_NEVER)
    await bench.run(2 * SETTLE)
    await event_seen(bench, "LOL", "a loss of lock")
    bench.finish()


@cocotb.test()
async def test_rate_events_adc_sat(dut):
    """R106 words with rails in their inactive half only, changes both ways:
    no ADC_SAT and ADC_SAT_CNT stays 0."""
    bench = EventBench(dut, "test_rate_events_adc_sat", SEED + 5, 4000)
    bench.adc_source = lambda cycle: bench.random_adc(-100, 100)
    half = PORT_SYM // 2
    rails = int.from_bytes(bytes([0x7F, 0x80] * (half // 2)), "little") << (8 * half)
    bench.idle.adc = [rails] * len(bench.idle.adc)
    await bench.start()
    regs = bench.regs
    await bench.commit_loopback_set()
    await bench.run(SETTLE)
    await bench.enable("ADC_SAT")

    async def no_rails(label):
        seen = await bench.read(regs.addr("ADC_SAT_CNT"))
        bench.expect(seen == 0, f"ADC_SAT_CNT {label}", 0, seen)
    await phase_sweep(bench, "ADC_SAT", SETTLE // 2, "inactive half at the rails",
                      no_rails)
    bench.adc_source = lambda cycle: np.full(bench.active(), 127)
    await bench.step()
    bench.adc_source = lambda cycle: bench.random_adc(-100, 100)
    await bench.run(8)
    await event_seen(bench, "ADC_SAT", "an active rail sample")
    bench.finish()


@cocotb.test()
async def test_rate_events_diverge(dut):
    """Every coefficient frozen, adaptation on and the guard armed, the MSE
    limit between the window MSE and twice it, 16-cycle MSE windows, changes
    both ways at every window phase: no DIVERGE."""
    bench = EventBench(dut, "test_rate_events_diverge", SEED + 6, 14000)
    bench.adc_source = lambda cycle: bench.random_adc(-100, 100)
    await bench.start()
    regs = bench.regs
    await bench.write(regs.addr("ADAPT_FREEZE"), ALL_FROZEN)
    await bench.write(regs.addr("MON_CTRL"), 0 | 4 << 8)
    await bench.write(regs.addr("GUARD"), 0xFFFF | 32 << 16)
    await bench.commit_loopback_set()
    await bench.set_ctrl(adapt_en=1)
    await bench.run(2 * SETTLE)
    mse = await bench.read(regs.addr("MSE"))
    limit = mse + mse // 2
    bench.expect(0 < mse and limit < 2 * mse and limit <= 0xFFFF, "window MSE of the "
                 "random words", "a limit between the MSE and twice it", mse)
    await bench.write(regs.addr("GUARD"), limit | 32 << 16)
    await bench.run(2 * SETTLE)
    await bench.status_clear("DIVERGE", f"with GUARD.MSE_LIMIT {limit} for an MSE of "
                             f"{mse} before any change")
    await bench.enable("DIVERGE")
    await phase_sweep(bench, "DIVERGE", 2 * SETTLE, f"MSE {mse}, limit {limit}")
    await bench.write(regs.addr("GUARD"), 0 | 32 << 16)
    await bench.run(2 * SETTLE)
    await event_seen(bench, "DIVERGE", "a window MSE above GUARD.MSE_LIMIT 0")
    bench.finish()
