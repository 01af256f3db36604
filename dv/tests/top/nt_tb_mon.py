# =============================================================================
# nt_tb_mon.py : monitor and register testbench helpers
# =============================================================================

import numpy as np

from nt_ref import (DFE_DEPTH, LAT_DEC, LAT_DFE_ERR, LAT_FFE, LAT_RXFE, N_TAPS,
                    SRC_PRBS31)
from nt_ref_mon import (EyeScanner, MseEstimator, burst_replay, replay,
                        snr_trace, value_at)
from nt_tb import N_SYM, TABLE, merge, uint
from nt_tb_loops import LoopBench

# =============================================================================
# Constants
# =============================================================================
FFE_AT_MON = LAT_RXFE + LAT_FFE                 # ADC word to the eye scanner
ERR_AT_MON = LAT_RXFE + LAT_FFE + LAT_DFE_ERR   # ADC word to the MSE estimator
HOST_DELAY = DFE_DEPTH + LAT_DEC                # ADC word to the host, m = 0
ALL_FROZEN = (1 << N_TAPS) - 1 | 0x1F << N_TAPS    # h2 and the VGA code too
LOCK_ALWAYS = 0xFFFFFFFF        # every lock window good, none bad
LOCK_NEVER = 0x00000000         # any vote or movement makes a bad window
IRQ_DELAY = 2                   # a bit set at the end of s drives o_irq from s + 2


# =============================================================================
# Bench
# =============================================================================
class MonBench(LoopBench):
    """Loop bench that replays the monitors of the model after a run.

    Register values by cycle come from the completed writes, each acting
    from the cycle after its access phase. Commands act in their access
    phase.
    """

    def __init__(self, dut, test, seed, max_cycles):
        super().__init__(dut, test, seed, max_cycles)
        self.noise = 0.0
        self.noise_rng = np.random.default_rng(seed + 0x3C3C)
        self.irq_log = {}
        self.vga_log = {}
        self.ctle_log = {}
        self.gap_taken = False
        self.timed = {}
        self.timed_done = []
        self.force_misses = []

    # -------------------------------------------------------------------------
    # Repeatable runs and timed transfers
    # -------------------------------------------------------------------------
    async def rerun(self, seed):
        """Reset with every generator back at its seed, so a run repeats."""
        await self.idle_apb()
        self.adc_source = None
        self.tx_source = None
        self.rng = np.random.default_rng(seed)
        self.prot_rng = np.random.default_rng(seed + 0x5A5A)
        self.noise_rng = np.random.default_rng(seed + 0x3C3C)
        self.plants = {}
        self.planted_bits = {}
        self.transfers = []
        self.force_misses = []
        self.timed = {}
        self.irq_log = {}
        self.vga_log = {}
        self.ctle_log = {}
        await self.reset()

    async def step(self, adc=None, tx=None, offer=True):
        planned = self.timed.pop(self.cycle + 1, None)
        if planned is not None:
            if self.current is not None or self.queue:
                self.fail(f"timed transfer for cycle {self.cycle + 1}",
                          "APB idle", self.current or self.queue[0])
            transfer = self.post(*planned)
            self.timed_done.append(transfer)
        await super().step(adc=adc, tx=tx, offer=offer)

    # -------------------------------------------------------------------------
    # Stimulus
    # -------------------------------------------------------------------------
    def noisy_loop_word(self, cycle):
        """Loopback word with Gaussian noise, rounded and clipped."""
        samples = self.loop_word(cycle)
        if self.noise:
            noise = self.noise_rng.normal(0.0, self.noise, N_SYM)
            samples = np.clip(np.round(samples + noise), -128, 127)
        return samples.astype(np.int64)

    async def tick(self, adc=None, tx=None, reset=False, first=False):
        await super().tick(adc=adc, tx=tx, reset=reset, first=first)
        if not reset:
            self.irq_log[self.cycle] = uint(self.dut.o_irq)
            self.vga_log[self.cycle] = uint(self.dut.o_vga_code)
            self.ctle_log[self.cycle] = uint(self.dut.o_ctle_code)

    # -------------------------------------------------------------------------
    # Register values by cycle
    # -------------------------------------------------------------------------
    def writes(self, addr):
        return [t for t in self.transfers
                if t.done and t.write and not t.error and t.addr == addr]

    def register_changes(self, name):
        """(first cycle, value) of a RW register after every write."""
        addr = self.regs.addr(name)
        value = TABLE[addr].reset
        changes = [(0, value)]
        for transfer in self.writes(addr):
            value = merge(value, transfer.data, transfer.strobe,
                          TABLE[addr].mask)
            changes.append((transfer.access_cycle + 1, value))
        return changes

    def field_at(self, name, field):
        changes = self.register_changes(name)
        regs = self.regs

        def lookup(cycle):
            return regs.get(name, field, value_at(changes, cycle))
        return lookup

    def command_cycles(self, name):
        mask = self.regs.const(f"CMD_{name}_MASK")
        return {t.access_cycle for t in self.writes(self.regs.addr("CMD"))
                if t.strobe & 1 and t.data & mask}

    def reads(self, addr_low, addr_high=None):
        addr_high = addr_low if addr_high is None else addr_high
        return [t for t in self.transfers
                if t.done and not t.write and addr_low <= t.addr <= addr_high]

    # -------------------------------------------------------------------------
    # Model replays
    # -------------------------------------------------------------------------
    def last_cycle(self):
        return self.cycle

    def eye_model(self):
        enable = self.field_at("CTRL", "EYE_EN")
        dwell = self.field_at("MON_CTRL", "EYE_DWELL")
        clears = self.command_cycles("CLR_CNT")
        records = self.lane.records
        scanner = EyeScanner()
        for cycle in range(self.last_cycle() + 1):
            record = records.get(cycle - FFE_AT_MON)
            y = record.y if record is not None else None
            scanner.step(cycle, enable(cycle), cycle in clears, dwell(cycle), y)
        return scanner

    def mse_model(self):
        win = self.field_at("MON_CTRL", "MSE_WIN")
        records = self.lane.records
        estimator = MseEstimator()
        for cycle in range(self.last_cycle() + 1):
            record = records.get(cycle - ERR_AT_MON)
            errors = record.errors if record is not None else None
            estimator.step(cycle, record is not None, errors, win(cycle))
        return estimator

    def snr_model(self, estimator):
        def levels_at(cycle):
            return self.banks.live_at(cycle).level
        return snr_trace(estimator.results, levels_at)

    def host_words(self):
        words = {}
        for entry in self.log:
            out = entry.model
            words[entry.cycle] = out.rx_bits if out.rx_valid else None
        return words

    def checker_controls(self):
        enable = self.field_at("CTRL", "CHK_EN")
        pattern = self.field_at("CTRL", "CHK_PAT")
        limit = self.field_at("CHK_CTRL", "LIMIT")
        reseeds = self.command_cycles("CHK_RESEED")
        clears = self.command_cycles("CLR_CNT")

        def controls(cycle):
            return (enable(cycle), cycle in reseeds, pattern(cycle),
                    limit(cycle), cycle in clears, False)
        return controls

    def burst_model(self):
        words = self.host_words()
        checker = replay(words, self.checker_controls())
        return checker, burst_replay(words, checker,
                                     self.command_cycles("CLR_CNT"))

    # -------------------------------------------------------------------------
    # Read checks
    # -------------------------------------------------------------------------
    def check_table_reads(self, what, base, count, table_at, minimum=1):
        """Every read of a table register against the model at its setup."""
        checked = 0
        for transfer in self.reads(base, base + 4 * (count - 1)):
            index = (transfer.addr - base) // 4
            wanted = table_at(transfer.setup_cycle)[index]
            if transfer.rdata != wanted:
                self.fail(f"{what}[{index}] read with setup in cycle "
                          f"{transfer.setup_cycle}", wanted, transfer.rdata)
            checked += 1
        self.expect(checked >= minimum, f"{what} reads compared",
                    f"at least {minimum}", checked)
        return checked

    def post_table(self, base, count):
        return [self.post(base + 4 * index) for index in range(count)]

    async def read_table(self, base, count):
        transfers = self.post_table(base, count)
        for transfer in transfers:
            await self.wait(transfer)
        return [transfer.rdata for transfer in transfers]

    def eye_base(self):
        return self.regs.addr("EYE", 0)

    def burst_base(self):
        return self.regs.addr("BURST", 0)


# =============================================================================
# Timed transfers and polling
# =============================================================================
async def write_at(bench, access, addr, data, strobe=0xF):
    """Write with its access phase in cycle access."""
    await bench.idle_apb()
    bench.expect(bench.cycle <= access - 2, f"time left for a write in {access}",
                 f"cycle at most {access - 2}", bench.cycle)
    while bench.cycle < access - 2:
        await bench.step()
    transfer = await bench.write(addr, data, strobe)
    bench.expect(transfer.access_cycle == access, "access cycle of a timed write",
                 access, transfer.access_cycle)
    return transfer


async def command_at(bench, access, name):
    return await write_at(bench, access, bench.regs.addr("CMD"),
                          bench.regs.const(f"CMD_{name}_MASK"))


async def run_polling(bench, cycles, addresses, gap_every=7):
    """Run for a number of cycles with reads of addresses back to back.

    One idle cycle after every gap_every reads moves the reads to the
    other cycle parity.
    """
    end = bench.cycle + cycles
    index = 0
    while bench.cycle < end:
        if bench.current is None and not bench.queue:
            if index and index % gap_every == 0 and not bench.gap_taken:
                bench.gap_taken = True
            else:
                bench.gap_taken = False
                bench.post(addresses[index % len(addresses)])
                index += 1
        await bench.step()
    await bench.idle_apb()


async def read_at(bench, setup, addr):
    """Read with its setup phase in cycle setup."""
    await bench.idle_apb()
    bench.expect(bench.cycle <= setup - 1, f"time left for a read in {setup}",
                 f"cycle at most {setup - 1}", bench.cycle)
    while bench.cycle < setup - 1:
        await bench.step()
    transfer = await bench.wait(bench.post(addr))
    bench.expect(transfer.setup_cycle == setup, "setup cycle of a timed read",
                 setup, transfer.setup_cycle)
    return transfer


# =============================================================================
# Interrupt scenarios: each returns the cycle that the specification gives for the
# set, or None where it gives none
# =============================================================================
def small_words(bench):
    bench.adc_source = lambda cycle: bench.random_adc(-100, 100)


async def sc_commit_done(bench):
    small_words(bench)
    await bench.run(10)
    transfer = await bench.write(bench.regs.addr("CMD"),
                                 bench.regs.const("CMD_COMMIT_MASK"))
    return transfer.access_cycle + 1


async def sc_tx_underrun(bench):
    small_words(bench)
    await bench.run(10)
    gap = bench.cycle + 1
    await bench.step(offer=False)
    await bench.run(2)
    return gap + 1


async def sc_adc_sat(bench):
    rail = bench.cycle + 12

    def words(cycle):
        samples = bench.random_adc(-100, 100)
        if cycle == rail:
            samples[37] = 127
        return samples
    bench.adc_source = words
    await bench.run(16)
    return rail + 3


async def sc_chk_lol(bench):
    bench.adc_source = bench.loop_word
    await bench.commit_loopback_set()
    await bench.write(bench.regs.addr("CHK_CTRL"), 0)
    await bench.set_ctrl(tx_src=SRC_PRBS31, chk_pat=1, chk_en=1)
    await bench.run(30)
    planted = bench.cycle + 4
    bench.plants[planted] = [(10, 1)]
    # reads in the cycle after the word and one later, for the record
    word = planted + HOST_DELAY
    if not bench.timed:
        for setup in (word + 1, word + 3):
            bench.timed[setup] = (bench.regs.addr("INT_STATUS"), None, 0xF)
    await bench.run(HOST_DELAY + 6)
    return word


async def sc_los(bench):
    regs = bench.regs
    await bench.write(regs.addr("SIGDET"), 0 | 16 << 8 | 8 << 16)
    small_words(bench)
    await bench.run(80)
    bench.adc_source = None
    await bench.run(60)
    return None


async def sc_lol(bench):
    regs = bench.regs
    bench.check_loops = False
    small_words(bench)
    # the eye test off, so that the lock follows the loop thresholds alone
    await bench.write(regs.addr("CDR_EYE"), 0)
    await bench.write(regs.addr("CDR_LOCK1"), 0)
    await bench.write(regs.addr("CDR_LOCK0"), LOCK_ALWAYS)
    await bench.set_ctrl(cdr_en=1)
    await bench.run(100)
    await bench.write(regs.addr("CDR_LOCK0"), LOCK_NEVER)
    await bench.run(80)
    return None


async def sc_diverge(bench):
    regs = bench.regs
    small_words(bench)
    await bench.write(regs.addr("ADAPT_FREEZE"), ALL_FROZEN)
    await bench.write(regs.addr("MON_CTRL"), 0 | 4 << 8)
    # windows under the limit first, so that a guard armed by them can fire
    await bench.write(regs.addr("GUARD"), 0xFFFF | 32 << 16)
    await bench.set_ctrl(adapt_en=1)
    await bench.run(80)
    await bench.write(regs.addr("GUARD"), 0 | 32 << 16)
    await bench.run(40)
    return None


async def sequencer_setup(bench, timeouts, max_rollback=4, source=None):
    regs = bench.regs
    # slice adaptation and restores move the corrected samples
    bench.check_loops = False
    bench.check_rx = False
    if source is None:
        small_words(bench)
    await bench.write(regs.addr("SIGDET"), 0 | 16 << 8 | 8 << 16)
    await bench.write(regs.addr("PROF_TIMEOUT", 0), timeouts)
    await bench.write(regs.addr("SEQ_CTRL"), max_rollback)
    await bench.write(regs.addr("ADAPT_FREEZE"), ALL_FROZEN)


async def sc_timeout(bench):
    await sequencer_setup(bench, 0x08080801)
    bench.adc_source = None
    await bench.set_ctrl(seq_en=1)
    await bench.run(300)
    return None


async def sc_rollback(bench):
    await sequencer_setup(bench, 0x08000008)
    await bench.set_ctrl(seq_en=1)
    await bench.run(150)
    return None


async def sc_fallback(bench):
    await sequencer_setup(bench, 0x08000008, max_rollback=0)
    await bench.set_ctrl(seq_en=1)
    await bench.run(150)
    return None


async def track_setup(bench):
    """Sequencer with every coefficient frozen and a lock that always holds."""
    regs = bench.regs
    bench.adc_source = bench.loop_word
    await sequencer_setup(bench, 0x10080808, source=bench.loop_word)
    await bench.write(regs.addr("CDR_EYE"), 0)
    await bench.write(regs.addr("CDR_LOCK1"), 0)
    await bench.write(regs.addr("CDR_LOCK0"), LOCK_ALWAYS)
    await bench.write(regs.addr("GUARD"), 0xFFFF | 32 << 16)
    await bench.write(regs.addr("MON_CTRL"), 0 | 4 << 8)
    await bench.write(regs.addr("PROF_ADAPT", 0), 0 | 8 << 8)
    await bench.write(regs.addr("SLICE_CTRL"), 3)
    await bench.set_ctrl(tx_src=SRC_PRBS31, seq_en=1)


async def sc_link_up(bench):
    await track_setup(bench)
    start = bench.cycle
    while bench.cycle - start < 3000:
        await bench.step()
        if bench.link_log.get(bench.cycle):
            break
    first = bench.cycle
    await bench.run(4)
    return first


async def quiesce(bench):
    await bench.set_ctrl(seq_en=0, cdr_en=0, adapt_en=0, chk_en=0,
                         slice_adapt_en=0)
    bench.adc_source = lambda cycle: bench.random_adc(-100, 100)
    bench.tx_source = None
    await bench.run(4)


SOURCES = {
    "COMMIT_DONE": sc_commit_done,
    "LOS": sc_los,
    "LOL": sc_lol,
    "DIVERGE": sc_diverge,
    "ROLLBACK": sc_rollback,
    "FALLBACK": sc_fallback,
    "TIMEOUT": sc_timeout,
    "TX_UNDERRUN": sc_tx_underrun,
    "CHK_LOL": sc_chk_lol,
    "LINK_UP": sc_link_up,
    "ADC_SAT": sc_adc_sat,
}


# =============================================================================
# Repeatable runs
# =============================================================================
class IrqBench(MonBench):
    def __init__(self, *args):
        super().__init__(*args)
        self.deferred = True
        self.link_log = {}

    async def tick(self, adc=None, tx=None, reset=False, first=False):
        await super().tick(adc=adc, tx=tx, reset=reset, first=first)
        if not reset:
            self.link_log[self.cycle] = uint(self.dut.o_link_up)


async def scenario_run(bench, seed, name, enable, timed=None):
    """One run from reset: INT_ENABLE first, then the scenario."""
    await bench.rerun(seed)
    bench.timed = dict(timed or {})
    bench.timed_done = []
    bench.check_loops = True
    bench.check_rx = True
    bench.tx_source = None
    await bench.write(bench.regs.addr("INT_ENABLE"), enable)
    scenario = SOURCES[name] if isinstance(name, str) else name
    spec = await scenario(bench)
    await bench.run(8)
    return spec


def first_irq(bench, since=0):
    for cycle in sorted(bench.irq_log):
        if cycle >= since and bench.irq_log[cycle]:
            return cycle
    return None


async def int_status(bench):
    return await bench.read(bench.regs.addr("INT_STATUS"))




# =============================================================================
# Forced requests
# =============================================================================
# Paths below nt_top of the nets and counters that a test may force or
# deposit, as the Lane Interface Specification gives them (section Test
# access).
FORCE_NETS = {
    "snap": "snap",                         # snap_cmd_t
    "chk_err_bits": "u_mon.u_chk.err_bits_r",
    "chk_err_words": "u_mon.u_chk.err_words_r",
    "burst": "u_mon.u_burst.count_r",       # 16 x 32 bits, BURST[l] at 32 l
    "adc_sat_cnt": "u_rxfe.sat_cnt_r",
    "tx_underrun_cnt": "u_tx.underrun_cnt_r",
    "preset_load": "preset_load",           # logic
}
SNAP_BITS = {"capture": 8, "promote": 4, "restore": 2, "fallback": 1}


def force_handle(bench, role):
    path = FORCE_NETS[role]
    handle = bench.dut
    for name in path.split("."):
        handle = getattr(handle, name, None)
        if handle is None:
            bench.fail(f"nt_top test access net of {role}", path,
                       "absent from the build")
    return handle


async def force_for_cycle(bench, handle, value, cycle):
    """Force a net in one cycle, driven with the inputs at its falling edge.

    A force that the net does not show in that cycle is kept in
    bench.force_misses, because a build without the net marked forceable
    takes the force silently.
    """
    from cocotb.handle import Force, Release
    from cocotb.triggers import FallingEdge, ReadOnly
    while True:
        await FallingEdge(bench.dut.i_clk)
        if bench.cycle == cycle:
            handle.value = Force(value)
            await ReadOnly()
            seen = uint(handle)
            if seen != value:
                bench.force_misses.append((cycle, value, seen))
            await FallingEdge(bench.dut.i_clk)
            handle.value = Release()
            return
        if bench.cycle > cycle:
            bench.fail("forced request", f"cycle {cycle}", bench.cycle)
