# =============================================================================
# test_probe.py : features that meet under traffic
# =============================================================================

from collections import defaultdict
from dataclasses import replace

import cocotb
import numpy as np

from nt_adapt_loops import Loops, LoopSet, run
from nt_ref import (MODE_DFE, MODE_MLSE, N_TAPS, RESET_SET, CoefSet, Lane,
                    word_mode)
from nt_ref_cdr import LockDetector, LoopFilter, eye_count, word_vote
from nt_ref_closed import AT_ERROR, transfer_tap
from nt_ref_mon import burst_replay, replay
from nt_regmap import register_table
from nt_tb import N_SYM, TABLE, Bench, merge, uint
from nt_tb_mon import SNAP_BITS, force_for_cycle, force_handle

SEED = 2101

BANK_WORDS = 32
CFG_INDEX = 31
MODE_BIT = 1 << 8
RAIL_CODES = (-128, 127)
PROBE_FIR = (-1, 14, 3, 1)
H2_FIR = (-1, 13, 3, 3)     # a second post-cursor for h2 in MLSE mode
OUTWARD_FIR = (-1, 13, 3, -2)   # negative second post-cursor for T > 0
DFE_WORD = 24
CFG_WORD = 31
A_WORD = 25
LEVEL_WORDS = (26, 27, 28, 29)
H2_INDEX = 30               # h2 among the coefficients of the loop model
ADAPT_WINDOW = 2 ** (4 + 4)


# =============================================================================
# Words dropped by the D-cycle rule alone
# =============================================================================
class SeamLane(Lane):
    """Lane that lists the words the D-cycle rule alone decides.

    A word is listed where the rule of a single seam (valid unless the cycle
    before was a seam cycle) would give a different valid bit.
    """

    def reset(self):
        super().reset()
        self.seam_before = False
        self.differences = []

    def decode(self, cycle, ctrl):
        dfe = self.dfe_line.get(cycle)
        mlse = self.mlse_line.get(cycle)
        output = super().decode(cycle, ctrl)

        if word_mode(dfe) != word_mode(mlse):
            self.seam_before = True
        elif self.last_path is not None:
            chosen = dfe if self.last_path == MODE_DFE else mlse
            if output[0] == self.seam_before:
                self.differences.append((cycle, chosen.index))
            self.seam_before = False
        return output


def valid_indices(bench):
    return [entry.model.rx_index for entry in bench.log if entry.rx_valid]


# =============================================================================
# Mode changes closer than the seam
# =============================================================================
@cocotb.test()
async def test_probe_mode_seams(dut):
    """Mode changes 4 to 24 cycles apart, with set and decoder changes."""
    bench = Bench.deferring(dut, "test_probe_mode_seams", SEED, 4000)
    bench.lane = SeamLane()
    bench.adc_source = lambda cycle: bench.random_adc(-64, 63)
    await bench.start()
    regs = bench.regs
    cfg = regs.bank("SHADOW") + 4 * CFG_INDEX
    h1 = regs.bank("SHADOW", "DFE")
    gaps = (4, 4, 5, 5, 6, 7, 8, 10, 12, 13, 24)

    # DFE, MLSE, DFE, MLSE 4 words apart, so that MLSE words older than
    # decoded DFE words reach the decoder
    switches = []
    await bench.commit(CoefSet.random(bench.rng, mode=MODE_DFE, main_pos=2,
                                      tap_scale=12))
    await bench.run(30)
    for mode in (MODE_MLSE, MODE_DFE, MODE_MLSE, MODE_DFE):
        bench.post(cfg, mode << 8, strobe=0b0010)
        switches.append((await bench.wait(bench.post_commit())).access_cycle
                        + 2)
    await bench.run(30)

    for group in range(12):
        base = CoefSet.random(bench.rng, mode=MODE_DFE,
                              main_pos=int(bench.rng.integers(0, 8)),
                              tap_scale=12)
        await bench.commit(base)
        await bench.run(int(bench.rng.integers(20, 40)))

        mode = MODE_DFE
        for _ in range(int(bench.rng.integers(4, 9))):
            mode ^= 1
            # mode bit alone, or with a new m, h1 or tap in the same commit
            if bench.rng.random() < 0.3:
                bench.post(cfg, (mode << 8) | int(bench.rng.integers(0, 8)),
                           strobe=0b0011)
            else:
                bench.post(cfg, mode << 8, strobe=0b0010)
            if bench.rng.random() < 0.3:
                bench.post(h1, int(bench.rng.integers(-200, 200)) & 0x3FF)
            if bench.rng.random() < 0.2:
                tap = int(bench.rng.integers(0, 24))
                bench.post(regs.bank("SHADOW", "FFE_TAP", tap),
                           int(bench.rng.integers(-40, 40)) & 0x3FF)
            commit = await bench.wait(bench.post_commit())
            switches.append(commit.access_cycle + 2)
            if bench.rng.random() < 0.25:
                await bench.set_ctrl(rx_precode=int(bench.rng.integers(0, 2)),
                                     rx_invert=int(bench.rng.integers(0, 2)))
            spacing = int(bench.rng.choice(gaps))
            await bench.run(max(0, spacing - 4))
        await bench.run(30)

    # every change spacing of interest was met
    spacings = set(np.diff(switches).tolist())
    for wanted in (4, 5, 6, 7):
        bench.expect(wanted in spacings, f"mode changes {wanted} words apart",
                     "present", sorted(spacings))
    indices = valid_indices(bench)
    bench.expect(indices == sorted(set(indices)), "valid words in order and "
                 "never repeated", "increasing", indices[:20])

    # MLSE words dropped because newer DFE words were decoded before them
    dropped = bench.lane.differences
    bench.expect(len(dropped) >= 1, "words dropped by the D-cycle rule alone",
                 "at least one", dropped)
    dut._log.info(f"{len(switches)} mode changes, words dropped by the "
                  f"D-cycle rule alone (cycle, word): {dropped}")
    bench.finish()


# =============================================================================
# Random APB traffic under traffic
# =============================================================================
class MirrorBench(Bench):
    """Bench that predicts every register read and o_irq in every cycle.

    Values visible in cycle c are those after the end of cycle c - 1. The
    loops, the sequencer, the checker and the eye scanner stay off.
    """

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.lane = SeamLane()
        self.table = register_table(self.regs)
        self.rw = {}
        self.status = 0
        self.under_count = 0
        self.rail_count = 0
        self.sets = defaultdict(int)
        self.rail_adds = defaultdict(int)
        self.visible = {}
        self.access_w1c = 0
        self.access_clear = False
        self.reads_checked = 0
        self.irq_checked = 0
        self.quiet = False
        self.accessed = False
        self.sig_det_close = 3 + 2 ** (4 + 4) - 1
        self.predict = True
        self.link_log = {}
        self.reset_mirror()

    def reset_mirror(self):
        self.rw = {register.addr: register.reset for register in self.table
                   if register.access == "RW"
                   and register.name not in ("CTRL", "TX_FIR", "INT_ENABLE")
                   and not register.name.startswith("SHADOW")}
        self.status = 0
        self.under_count = 0
        self.rail_count = 0
        self.sets.clear()
        self.rail_adds.clear()
        self.visible = {}

    async def reset(self, cycles=3):
        await super().reset(cycles)
        self.reset_mirror()
        self.predict = True

    # -------------------------------------------------------------------------
    # Writes
    # -------------------------------------------------------------------------
    def apply_write(self, transfer):
        super().apply_write(transfer)
        if not transfer.write or transfer.error:
            return
        regs = self.regs
        addr = transfer.addr
        lanes = merge(0, 0xFFFFFFFF, transfer.strobe)
        if addr in self.rw:
            self.rw[addr] = merge(self.rw[addr], transfer.data,
                                  transfer.strobe, TABLE[addr].mask)
        elif addr == regs.addr("INT_STATUS"):
            self.access_w1c = transfer.data & lanes
        elif addr == regs.addr("CMD"):
            command = transfer.data & lanes
            if command & regs.const("CMD_COMMIT_MASK"):
                self.sets[transfer.access_cycle + 1] |= regs.const(
                    "INT_COMMIT_DONE_MASK")
            if command & regs.const("CMD_CLR_CNT_MASK"):
                self.access_clear = True

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    async def tick(self, adc=None, tx=None, reset=False, first=False):
        if reset or not self.predict:
            await super().tick(adc=adc, tx=tx, reset=reset, first=first)
            if not reset:
                self.link_log[self.cycle] = uint(self.dut.o_link_up)
            return
        cycle = self.cycle
        self.visible[cycle] = (self.status, self.int_enable,
                               self.under_count, self.rail_count)
        self.access_w1c = 0
        self.access_clear = False
        self.accessed = False
        await super().tick(adc=adc, tx=tx, reset=reset, first=first)
        regs = self.regs
        entry = self.log[-1]
        self.link_log[cycle] = uint(self.dut.o_link_up)

        # read data and error are zero outside access phases
        if not self.accessed:
            for name in ("o_prdata", "o_pslverr"):
                seen = uint(getattr(self.dut, name))
                self.expect(seen == 0, f"{name} outside an access phase", 0,
                            hex(seen))

        # o_irq follows status and enable of the cycle before
        if cycle >= 2:
            status, enable = self.visible[cycle - 1][:2]
            wanted = int(status & enable != 0)
            self.expect(entry.irq == wanted, f"o_irq (INT_STATUS 0x{status:03x}"
                        f", INT_ENABLE 0x{enable:03x} in cycle {cycle - 1})",
                        wanted, entry.irq)
            self.irq_checked += 1

        # events of this cycle
        if entry.model.underrun:
            self.sets[cycle + 1] |= regs.const("INT_TX_UNDERRUN_MASK")
        record = self.lane.records.get(cycle)
        rails = 0 if record is None else int(np.isin(record.samples,
                                                     RAIL_CODES).sum())
        if rails:
            self.rail_adds[cycle + 2] += rails
            self.sets[cycle + 3] |= regs.const("INT_ADC_SAT_MASK")

        # state at the end of this cycle
        added_rails = self.rail_adds.pop(cycle, 0)
        if self.access_clear:
            self.under_count = 0
            self.rail_count = 0
        else:
            self.under_count += entry.model.underrun
            self.rail_count += added_rails
        self.status = (self.status & ~self.access_w1c) | self.sets.pop(cycle, 0)

    # -------------------------------------------------------------------------
    # Reads
    # -------------------------------------------------------------------------
    def sample_apb(self):
        transfer = super().sample_apb()
        self.accessed = transfer is not None
        if (self.predict and transfer is not None and not transfer.write
                and not transfer.error):
            wanted = self.expected(transfer.addr, transfer.setup_cycle)
            if wanted is not None:
                name = TABLE[transfer.addr].name
                self.expect(transfer.rdata == wanted, f"read of {name} "
                            f"(0x{transfer.addr:03x}) with setup in cycle "
                            f"{transfer.setup_cycle}", f"0x{wanted:08x}",
                            f"0x{transfer.rdata:08x}")
                self.reads_checked += 1
        return transfer

    def expected(self, addr, setup):
        """Register value in the setup cycle, None where not predicted."""
        regs = self.regs
        status, enable, under_count, rail_count = self.visible[setup]
        name = TABLE[addr].name
        bank = name.split("[")[0]
        if addr in self.rw:
            return self.rw[addr]
        if name == "CTRL":
            return self.ctrl_word
        if name == "TX_FIR":
            return self.fir_word
        if name == "INT_ENABLE":
            return enable
        if name == "INT_STATUS":
            return status
        if name == "TX_UNDERRUN_CNT":
            return under_count
        if name == "ADC_SAT_CNT":
            return rail_count
        if name in ("ID", "CMD"):
            return TABLE[addr].reset
        if bank == "SHADOW":
            return self.banks.shadow[(addr - regs.bank("SHADOW")) // 4]
        if bank == "LIVE":
            index = (addr - regs.bank(bank)) // 4
            return self.banks.live_at(setup).bank_words()[index]
        if bank in ("COMMITTED", "LASTGOOD"):
            # a pending MLSE switch keeps the committed mode in both
            index = (addr - regs.bank(bank)) // 4
            return self.banks.committed_at(setup).bank_words()[index]
        if bank == "SLICE_LG":
            return TABLE[addr].reset
        if name == "STATUS":
            # signal detect rises within 4 cycles of the first window end
            if self.sig_det_close <= setup <= self.sig_det_close + 5:
                return None
            return int(setup > self.sig_det_close)
        if name in ("MSE", "SNR"):
            return None
        # loops, sequencer, checker, histograms and eye scanner are idle
        return 0


def rail_word(bench, low=-100, high=100):
    samples = bench.random_adc(low, high)
    if not bench.quiet and bench.rng.random() < 0.04:
        places = bench.rng.integers(0, N_SYM, int(bench.rng.integers(1, 4)))
        samples[places] = bench.rng.choice(RAIL_CODES, len(places))
    return samples


def gappy_host(bench):
    if not bench.quiet and bench.rng.random() < 0.05:
        return None
    return bench.random_host()


def fir_word(rng):
    """TX FIR whose DAC codes never saturate, so loopback gives no rails."""
    main = int(rng.integers(12, 19))
    rest = rng.integers(-1, 2, 3) * rng.integers(0, 2, 3)
    word = (int(rest[0]) & 0x3F) | (main & 0x3F) << 8
    return word | (int(rest[1]) & 0x3F) << 16 | (int(rest[2]) & 0x3F) << 24


def ctrl_word(regs, rng):
    """Datapath fields at random, loops, sequencer and monitors off."""
    word = 0
    for field, top in (("LOOPBACK", 1), ("RX_PRECODE", 1), ("RX_INVERT", 1),
                       ("TX_PRECODE", 1), ("TX_SRC", 3), ("CHK_PAT", 1),
                       ("PROFILE", 1), ("CDR_TRACK", 1)):
        word = regs.put("CTRL", field, int(rng.integers(0, top + 1)), word)
    return word


QUIET_RW = ("SLICE_CTRL", "CDR_LOCK0", "CDR_LOCK1", "ADAPT_FREEZE",
            "ADAPT_CTRL", "GUARD", "SEQ_CTRL", "MON_CTRL", "CHK_CTRL",
            "CDR_EYE")


async def apb_operation(bench, kind):
    regs = bench.regs
    rng = bench.rng
    cmd = regs.addr("CMD")
    if kind == "read":
        addr = int(rng.choice(sorted(TABLE)))
        await bench.read(addr)
    elif kind == "shadow":
        index = int(rng.integers(0, BANK_WORDS))
        addr = regs.bank("SHADOW") + 4 * index
        await bench.write(addr, int(rng.integers(0, 1 << 32)),
                          int(rng.integers(0, 16)))
        await bench.read(addr)
    elif kind == "commit":
        strobe = 0xF if rng.random() < 0.8 else int(rng.integers(0, 16))
        await bench.write(cmd, regs.const("CMD_COMMIT_MASK"), strobe)
    elif kind == "ctrl":
        await bench.write(regs.addr("CTRL"), ctrl_word(regs, rng))
    elif kind == "fir":
        await bench.write(regs.addr("TX_FIR"), fir_word(rng))
    elif kind == "enable":
        await bench.write(regs.addr("INT_ENABLE"), int(rng.integers(0, 1 << 11)),
                          int(rng.integers(0, 16)))
    elif kind == "w1c":
        await bench.write(regs.addr("INT_STATUS"),
                          int(rng.integers(0, 1 << 11)), int(rng.integers(0, 16)))
    elif kind == "clear":
        # no rail or host gap meets the clear, so each event is counted once
        bench.quiet = True
        await bench.run(4)
        extra = int(rng.choice([0, regs.const("CMD_CHK_RESEED_MASK"),
                                regs.const("CMD_COMMIT_MASK")]))
        strobe = 0xF if rng.random() < 0.8 else int(rng.integers(0, 16))
        await bench.write(cmd, regs.const("CMD_CLR_CNT_MASK") | extra, strobe)
        await bench.run(2)
        bench.quiet = False
    elif kind == "restart":
        # CTRL.SEQ_EN is clear, so the restart leaves the sequencer in IDLE
        await bench.write(cmd, regs.const("CMD_SEQ_RESTART_MASK"))
        for _ in range(3):
            await bench.read(regs.addr("SEQ_STATUS"))
    elif kind == "quiet_rw":
        name = str(rng.choice(QUIET_RW))
        await bench.write(regs.addr(name), int(rng.integers(0, 1 << 32)),
                          int(rng.integers(0, 16)))
        await bench.read(regs.addr(name))
    elif kind == "profile":
        name = str(rng.choice(("PROF_CDR", "PROF_ADAPT", "PROF_TIMEOUT",
                               "PROF_SNAP")))
        addr = regs.addr(name, int(rng.integers(0, 2)))
        await bench.write(addr, int(rng.integers(0, 1 << 32)))
        await bench.read(addr)
    elif kind == "burst":
        # datapath writes back to back, one every two cycles
        for _ in range(int(rng.integers(3, 7))):
            if rng.random() < 0.5:
                bench.post(regs.addr("CTRL"), ctrl_word(regs, rng))
            else:
                bench.post(regs.addr("TX_FIR"), fir_word(rng))
        await bench.idle_apb()
    elif kind == "bad":
        addr = int(rng.integers(0, 1 << 12))
        if rng.random() < 0.5:
            await bench.read(addr)
        else:
            # RO or unmapped, so it must change nothing
            await bench.write(addr | 3 if addr in TABLE and TABLE[addr].access
                              != "RO" else addr, int(rng.integers(0, 1 << 32)))


OPERATIONS = {"read": 30, "shadow": 14, "commit": 6, "ctrl": 6, "fir": 4,
              "enable": 4, "w1c": 6, "clear": 2, "restart": 1, "quiet_rw": 5,
              "profile": 3, "burst": 2, "bad": 4}


@cocotb.test()
async def test_probe_apb_traffic(dut):
    """Random register traffic under data, every read and o_irq predicted."""
    bench = MirrorBench.deferring(dut, "test_probe_apb_traffic", SEED + 1,
                                  16000)
    bench.adc_source = lambda cycle: rail_word(bench)
    bench.tx_source = lambda cycle: gappy_host(bench)
    await bench.start()
    kinds = list(OPERATIONS)
    weights = np.array([OPERATIONS[kind] for kind in kinds], dtype=float)
    weights /= weights.sum()

    # first commit of a random set, then mixed traffic
    await bench.commit(CoefSet.random(bench.rng, tap_scale=16))
    await bench.write(bench.regs.addr("TX_FIR"), fir_word(bench.rng))
    for _ in range(3000):
        await apb_operation(bench, str(bench.rng.choice(kinds, p=weights)))
        if bench.rng.random() < 0.3:
            await bench.run(int(bench.rng.integers(1, 4)))
    await bench.run(20)

    # the whole map once more, back to back
    for addr in sorted(TABLE):
        bench.post(addr)
    await bench.idle_apb()
    bench.expect(bench.reads_checked > 1500, "reads checked", "> 1500",
                 bench.reads_checked)
    status = bench.visible[bench.cycle][0]
    bench.expect(len(bench.commits) > 100, "commits", "> 100",
                 len(bench.commits))
    dut._log.info(f"{bench.reads_checked} reads and {bench.irq_checked} "
                  f"o_irq cycles checked, {len(bench.commits)} commits, "
                  f"INT_STATUS 0x{status:03x} at the end")
    bench.finish()


# =============================================================================
# Sequencer running in near-end loopback
# =============================================================================
FAST = 1
START_LEVELS = (-480, -160, 160, 480)
STATE = {"IDLE": 0, "RESET": 1, "SIGDET": 2, "VGA": 3, "CDR": 4,
         "STAGE0": 5, "STAGE1": 6, "TRACK": 7, "LOS": 8}
STATE_NAME = {code: name for name, code in STATE.items()}
ADAPTING = {STATE["STAGE0"], STATE["STAGE1"], STATE["TRACK"]}
DRAIN = 16


async def start_sequencer(bench, lock_win=0):
    """Fast profile with short windows, every monitor on, all interrupts."""
    regs = bench.regs
    adapt = regs.put("PROF_ADAPT", "DEAD_ZONE", 8)
    await bench.write(regs.addr("PROF_ADAPT", FAST), adapt)
    await bench.write(regs.addr("PROF_TIMEOUT", FAST),
                      8 | 8 << 8 | 16 << 16 | 32 << 24)
    await bench.write(regs.addr("PROF_SNAP", FAST), 4 | 1 << 8)
    await bench.write(regs.addr("SIGDET"), 0 | 16 << 8 | 8 << 16)
    await bench.write(regs.addr("CDR_LOCK1"), lock_win)
    await bench.write(regs.addr("MON_CTRL"), 2)
    await bench.write(regs.addr("GUARD"), regs.put("GUARD", "MSE_LIMIT", 1024,
                                                   0x00200000))
    freeze = regs.put("ADAPT_FREEZE", "VGA", 1)
    await bench.write(regs.addr("ADAPT_FREEZE"),
                      regs.put("ADAPT_FREEZE", "H2", 1, freeze))
    await bench.write(regs.addr("INT_ENABLE"), 0x7FF)
    await bench.set_ctrl(loopback=1, tx_src=2, chk_pat=1, chk_en=1,
                         profile=FAST, eye_en=1)
    await bench.commit(replace(CoefSet(), level=START_LEVELS))
    await bench.set_ctrl(seq_en=1)


async def wait_state(bench, codes, limit, what):
    start = bench.cycle
    seen = []
    while bench.cycle - start < limit:
        state = bench.regs.get("SEQ_STATUS", "STATE", await bench.read(
            bench.regs.addr("SEQ_STATUS")))
        if not seen or seen[-1][1] != STATE_NAME.get(state, state):
            seen.append((bench.cycle, STATE_NAME.get(state, state)))
        if state in codes:
            return state
    bench.fail(f"{what}: sequencer state within {limit} cycles (states as "
               f"(cycle, state): {seen})",
               [STATE_NAME[code] for code in codes], seen[-1:])


def loop_bench(dut, name, seed, max_cycles):
    bench = MirrorBench.deferring(dut, name, seed, max_cycles)
    bench.tx_source = lambda cycle: bench.random_host()
    return bench


def loops_running(bench):
    """The lane model no longer follows the live set or the loop outputs."""
    bench.predict = False
    bench.check_rx = False
    bench.check_loops = False


# =============================================================================
# Reset while every loop runs
# =============================================================================
@cocotb.test()
async def test_probe_reset_loops(dut):
    """Reset in each sequencer stage, then a commit and the whole map."""
    bench = loop_bench(dut, "test_probe_reset_loops", SEED + 2, 40000)
    regs = bench.regs
    await bench.start()
    targets = (("CDR",), ("STAGE0", "STAGE1"), ("TRACK",), ("LOS",),
               ("CDR", "STAGE0"))
    for number, target in enumerate(targets):
        loops_running(bench)
        bench.adc_source = None
        await start_sequencer(bench)

        # dirty state the reset must clear
        await bench.write(regs.addr("SLICE", 3), 0x01F0_0017)
        await bench.write(regs.addr("PROF_CDR", 0), 0x0123_4567)
        bench.post_set(CoefSet.random(bench.rng, mode=MODE_MLSE))
        await bench.idle_apb()
        if target == ("LOS",):
            # a zero TX FIR takes the signal away from the loopback
            await wait_state(bench, ADAPTING, 12000, f"round {number}")
            await bench.write(regs.addr("TX_FIR"), 0)
        await wait_state(bench, {STATE[name] for name in target}, 12000,
                         f"round {number}")
        await bench.run(int(bench.rng.integers(0, 60)))
        before = await bench.read(regs.addr("INT_STATUS"))
        await bench.run(2)
        bench.expect(bench.log[-1].irq == 1, f"round {number}: o_irq before "
                     f"the reset (INT_STATUS 0x{before:03x})", 1,
                     bench.log[-1].irq)

        # reset under traffic, commit and reads in the first cycles after it
        bench.adc_source = lambda cycle: rail_word(bench)
        await bench.reset(int(bench.rng.integers(1, 6)))
        bench.check_rx = True
        bench.check_loops = True
        new = CoefSet.random(bench.rng, mode=int(number % 2),
                             tap_scale=16)
        if number % 2:
            first = bench.post_commit()
            bench.post_set(new)
            last = bench.post_commit()
        else:
            first = bench.post(regs.bank("SHADOW", "DFE"), new.h1 & 0x3FF)
            bench.post_set(new)
            last = bench.post_commit()
        probes = [bench.post(regs.addr(name)) for name in
                  ("INT_STATUS", "STATUS", "SEQ_STATUS", "CDR_STATUS",
                   "CDR_INTEG", "CHK_STATUS")]
        await bench.idle_apb()
        bench.expect(first.access_cycle == 1, f"round {number}: access of "
                     "the first transfer after reset", 1, first.access_cycle)
        bench.expect(all(probe.rdata is not None for probe in probes),
                     f"round {number}: status reads", "done", probes)
        for addr in sorted(TABLE):
            bench.post(addr)
        await bench.idle_apb()
        live = bench.banks.live_at(bench.cycle)
        bench.expect(live == CoefSet.from_bank_words(new.bank_words()),
                     f"round {number}: live set after the commit "
                     f"in cycle {last.access_cycle}", new, live)
        await bench.run(40)
        dut._log.info(f"round {number}: reset in {target}, "
                      f"{bench.reads_checked} reads checked so far")
    bench.finish()


# =============================================================================
# Sequencer restart meeting host bank writes and commits
# =============================================================================
AFTER_DRAIN = {STATE["SIGDET"], STATE["VGA"], STATE["CDR"]}


def fixed_fields(index, word):
    """Bank word without the VGA code, which may move before STAGE0."""
    return word & 0xF00 if index == 30 else word


async def restart_reads(bench, restart, committed, label):
    """SEQ_STATUS through the drain, then LIVE words bracketed by state."""
    regs = bench.regs
    polls = [bench.post(regs.addr("SEQ_STATUS")) for _ in range(10)]
    await bench.idle_apb()
    for poll in polls:
        state = regs.get("SEQ_STATUS", "STATE", poll.rdata)
        offset = poll.setup_cycle - restart
        if offset <= DRAIN:
            wanted = {STATE["RESET"]}
        elif offset == DRAIN + 1:
            wanted = {STATE["SIGDET"]}
        else:
            wanted = AFTER_DRAIN
        bench.expect(state in wanted, f"{label}: SEQ_STATUS.STATE with setup "
                     f"{offset} cycles after the restart access",
                     sorted(STATE_NAME[code] for code in wanted),
                     STATE_NAME.get(state, state))
    links = [bench.link_log[cycle] for cycle in
             range(restart + 1, restart + DRAIN + 1)]
    bench.expect(not any(links), f"{label}: o_link_up in the drain", "low",
                 links)

    # LIVE words, each read between two states that adapt no coefficient
    words = committed.bank_words()
    order = [26, 27, 28, 29, 31, 30, 24, 25] + list(range(24))
    reads = [bench.post(regs.addr("SEQ_STATUS"))]
    for index in order:
        reads.append(bench.post(regs.bank("LIVE") + 4 * index))
        reads.append(bench.post(regs.addr("SEQ_STATUS")))
    await bench.idle_apb()
    moved = []
    checked = 0
    for number, index in enumerate(order):
        polls = (reads[2 * number], reads[2 * number + 2])
        states = {regs.get("SEQ_STATUS", "STATE", poll.rdata)
                  for poll in polls}
        if states & ADAPTING:
            break
        checked += 1
        word = reads[2 * number + 1].rdata
        if fixed_fields(index, word) != fixed_fields(index, words[index]):
            moved.append((index, hex(words[index]), hex(word)))
    bench.expect(not moved, f"{label}: LIVE words (index, committed, read) "
                 "before adaptation resumes", "none moved", moved)
    bench.expect(checked >= 8, f"{label}: LIVE words read before STAGE0",
                 "at least the levels, CFG, ANALOG, H1 and A", checked)
    return checked


@cocotb.test()
async def test_probe_restart_commit(dut):
    """CMD.SEQ_RESTART with a commit in one write and inside the drain."""
    bench = loop_bench(dut, "test_probe_restart_commit", SEED + 3, 40000)
    regs = bench.regs
    cmd = regs.addr("CMD")
    commit = regs.const("CMD_COMMIT_MASK")
    restart = regs.const("CMD_SEQ_RESTART_MASK")
    await bench.start()
    loops_running(bench)
    # 128-cycle lock windows keep the lane in CDR for long enough to read
    # most of LIVE after each restart
    await start_sequencer(bench, lock_win=3)

    for number, target in enumerate(("STAGE0", "STAGE1", "TRACK", "TRACK")):
        await wait_state(bench, {STATE[target]}, 12000, f"case {number}")
        await bench.write(regs.addr("INT_STATUS"), 0x7FF)

        # the host rewrites the shadow bank while the lane adapts, with a
        # set that has no ISI term, so that the timing loop still locks
        rng = bench.rng
        taps = [int(rng.integers(124, 133))] + [0] * 22 + [
            int(rng.integers(-1, 2))]
        level = tuple(int(value) + int(rng.integers(-8, 9))
                      for value in START_LEVELS)
        new = replace(CoefSet(), ffe=tuple(taps), a=int(rng.integers(0, 64)),
                      level=level, ctle=number)
        watched = [regs.bank("COMMITTED", "LEVEL", 0),
                   regs.bank("COMMITTED", "ANALOG")]
        committed = [await bench.read(addr) for addr in watched]
        bench.post_set(new)
        await bench.idle_apb()
        seen = [await bench.read(addr) for addr in watched]
        bench.expect(seen == committed, f"case {number}: COMMITTED LEVEL[0] "
                     "and ANALOG after SHADOW writes", committed, seen)

        if number % 2 == 0:
            # commit and restart in one CMD write
            at = (await bench.write(cmd, commit | restart)).access_cycle
            label = f"case {number}: COMMIT and SEQ_RESTART at {at} in {target}"
        else:
            # restart, then the commit inside the drain
            at = (await bench.write(cmd, restart)).access_cycle
            await bench.run(2)
            late = await bench.write(cmd, commit)
            label = (f"case {number}: SEQ_RESTART at {at} in {target}, COMMIT "
                     f"at {late.access_cycle}")
        checked = await restart_reads(bench, at, new, label)

        # banks, events and pending commit
        for bank in ("COMMITTED", "LASTGOOD"):
            reads = [bench.post(regs.bank(bank) + 4 * index)
                     for index in range(BANK_WORDS)]
            await bench.idle_apb()
            words = [read.rdata for read in reads]
            bench.expect(words == new.bank_words(), f"{label}: {bank} bank",
                         [hex(word) for word in new.bank_words()],
                         [hex(word) for word in words])
        events = await bench.read(regs.addr("INT_STATUS"))
        status = await bench.read(regs.addr("STATUS"))
        for name, wanted in (("COMMIT_DONE", 1), ("ROLLBACK", 0),
                             ("FALLBACK", 0)):
            bench.expect(regs.get("INT_STATUS", name, events) == wanted,
                         f"{label}: INT_STATUS.{name} (0x{events:03x})",
                         wanted, regs.get("INT_STATUS", name, events))
        bench.expect(regs.get("STATUS", "COMMIT_PEND", status) == 0,
                     f"{label}: STATUS.COMMIT_PEND", 0, status)
        dut._log.info(f"{label}: {checked} LIVE words read before STAGE0")
    bench.finish()


# =============================================================================
# PRBS checker and burst histogram across seams and source changes
# =============================================================================
class CheckerBench(Bench):
    """Bench that keeps every transfer for the checker replay."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.lane = SeamLane()
        self.transfers = []

    def post(self, addr, data=None, strobe=0xF, prot=None):
        transfer = super().post(addr, data, strobe, prot)
        self.transfers.append(transfer)
        return transfer


def checker_controls(bench):
    """(enable, reseed, pattern, limit, clear, lol_clear) by cycle."""
    regs = bench.regs
    ctrl_changes = [(0, 0)]
    limit_changes = [(0, 4)]
    reseeds, clears, lol_clears = set(), set(), set()
    for transfer in bench.transfers:
        if not transfer.done or not transfer.write or transfer.error:
            continue
        cycle = transfer.access_cycle
        data = transfer.data & merge(0, 0xFFFFFFFF, transfer.strobe)
        if transfer.addr == regs.addr("CTRL"):
            ctrl_changes.append((cycle + 1, transfer.data))
        elif transfer.addr == regs.addr("CHK_CTRL"):
            limit_changes.append((cycle + 1,
                                  regs.get("CHK_CTRL", "LIMIT", transfer.data)))
        elif transfer.addr == regs.addr("CMD"):
            if data & regs.const("CMD_CHK_RESEED_MASK"):
                reseeds.add(cycle)
            if data & regs.const("CMD_CLR_CNT_MASK"):
                clears.add(cycle)
        elif transfer.addr == regs.addr("INT_STATUS"):
            if data & regs.const("INT_CHK_LOL_MASK"):
                lol_clears.add(cycle)

    def latest(changes, cycle):
        return [word for start, word in changes if start <= cycle][-1]

    def controls(cycle):
        ctrl = latest(ctrl_changes, cycle)
        return (regs.get("CTRL", "CHK_EN", ctrl), cycle in reseeds,
                regs.get("CTRL", "CHK_PAT", ctrl), latest(limit_changes, cycle),
                cycle in clears, cycle in lol_clears)
    return controls, clears


MLSE_LOOPBACK = replace(CoefSet(), mode=MODE_MLSE)


@cocotb.test()
async def test_probe_checker_seams(dut):
    """Checker, bursts and counters across mode seams and source changes."""
    bench = CheckerBench.deferring(dut, "test_probe_checker_seams",
                                   SEED + 4, 6000)
    regs = bench.regs
    await bench.start()
    await bench.commit_loopback_set()
    await bench.write(regs.addr("CHK_CTRL"), 4)
    await bench.set_ctrl(loopback=1, tx_src=2, chk_pat=1, chk_en=1)
    rng = bench.rng

    polled = ["STATUS", "CHK_STATUS", "CHK_ERR_BITS", "CHK_ERR_WORDS",
              "INT_STATUS"]
    for step in range(120):
        choice = rng.random()
        if choice < 0.25:
            # detector mode change, alone or two a few words apart
            for _ in range(int(rng.integers(1, 3))):
                coef = (MLSE_LOOPBACK if bench.banks.committed.mode == MODE_DFE
                        else CoefSet())
                bench.post_set(coef)
                await bench.wait(bench.post_commit())
        elif choice < 0.35:
            await bench.set_ctrl(tx_src=int(rng.choice([1, 2, 2, 2])),
                                 chk_pat=int(rng.choice([0, 1, 1, 1])))
        elif choice < 0.43:
            precode = int(rng.integers(0, 2))
            await bench.set_ctrl(tx_precode=precode, rx_precode=precode)
        elif choice < 0.50:
            await bench.write(regs.addr("CMD"), int(rng.choice(
                [regs.const("CMD_CLR_CNT_MASK"),
                 regs.const("CMD_CHK_RESEED_MASK"),
                 regs.const("CMD_CLR_CNT_MASK")
                 | regs.const("CMD_CHK_RESEED_MASK")])))
        elif choice < 0.55:
            await bench.write(regs.addr("INT_STATUS"),
                              regs.const("INT_CHK_LOL_MASK"))
        elif choice < 0.58:
            await bench.write(regs.addr("CHK_CTRL"), int(rng.integers(0, 16)))
        elif choice < 0.60:
            await bench.set_ctrl(chk_en=int(rng.integers(0, 2)) | int(step < 100))

        # back-to-back polls, BURST bins among them
        for _ in range(int(rng.integers(4, 16))):
            if rng.random() < 0.3:
                bench.post(regs.addr("BURST", int(rng.integers(0, 16))))
            else:
                bench.post(regs.addr(str(rng.choice(polled))))
        await bench.idle_apb()
    await bench.set_ctrl(chk_en=1)
    await bench.run(60)
    for _ in range(3):
        for name in polled:
            bench.post(regs.addr(name))
    for index in range(16):
        bench.post(regs.addr("BURST", index))
    await bench.idle_apb()

    # replay of the checker and the histogram over the model's host words
    words = {entry.cycle: (entry.model.rx_bits if entry.model.rx_valid
                           else None) for entry in bench.log}
    controls, clears = checker_controls(bench)
    trace = replay(words, controls)
    bursts = burst_replay(words, trace, clears)
    checked = 0
    lock_words = 0
    for transfer in bench.transfers:
        if transfer.write or not transfer.done:
            continue
        setup = transfer.setup_cycle
        addr = transfer.addr
        if addr == regs.addr("STATUS"):
            what, seen = "STATUS.CHK_LOCK", regs.get("STATUS", "CHK_LOCK",
                                                     transfer.rdata)
            wanted = trace.lock_at(setup)
            lock_words += wanted
        elif addr == regs.addr("CHK_STATUS"):
            what, seen = "CHK_STATUS", transfer.rdata
            wanted = trace.lock_at(setup)
        elif addr == regs.addr("CHK_ERR_BITS"):
            what, seen = "CHK_ERR_BITS", transfer.rdata
            wanted = trace.counts_at(setup)[0]
        elif addr == regs.addr("CHK_ERR_WORDS"):
            what, seen = "CHK_ERR_WORDS", transfer.rdata
            wanted = trace.counts_at(setup)[1]
        elif addr == regs.addr("INT_STATUS"):
            what, seen = "INT_STATUS.CHK_LOL", regs.get(
                "INT_STATUS", "CHK_LOL", transfer.rdata)
            wanted = trace.lol_at(setup)
        elif regs.addr("BURST", 0) <= addr <= regs.addr("BURST", 15):
            index = (addr - regs.addr("BURST", 0)) // 4
            what, seen = f"BURST[{index}]", transfer.rdata
            wanted = bursts.counts_at(setup)[index]
        else:
            continue
        bench.expect(seen == wanted, f"{what} read with setup in cycle "
                     f"{setup}", wanted, seen)
        checked += 1

    # the run must have locked, lost lock and counted bursts
    bench.expect(lock_words > 20 and len(trace.lol) >= 3, "checker locks "
                 "and losses of lock in the model", "> 20 locked reads, >= 3 "
                 "losses", (lock_words, len(trace.lol)))
    dut._log.info(f"{checked} checker reads, {len(trace.lol)} losses of lock, "
                  f"{len(bursts.recorded)} words ending bursts")
    bench.finish()


# =============================================================================
# Sequencer disabled in tracking and enabled again
# =============================================================================
@cocotb.test()
async def test_probe_seq_disable(dut):
    """CTRL.SEQ_EN cleared in TRACK: IDLE, loops off, no loss-of-lock event."""
    bench = loop_bench(dut, "test_probe_seq_disable", SEED + 5, 30000)
    regs = bench.regs
    await bench.start()
    loops_running(bench)
    await start_sequencer(bench, lock_win=3)
    events = ("LOS", "LOL", "DIVERGE", "ROLLBACK", "FALLBACK", "TIMEOUT",
              "LINK_UP")

    for number in range(3):
        label = f"disable {number}"
        await wait_state(bench, {STATE["TRACK"]}, 12000, label)
        await bench.run(int(bench.rng.integers(50, 400)))
        status = await bench.read(regs.addr("STATUS"))
        bench.expect(regs.get("STATUS", "CDR_LOCK", status) == 1,
                     f"{label}: CDR lock in TRACK", 1, hex(status))
        live = [bench.post(regs.bank("LIVE") + 4 * index)
                for index in range(BANK_WORDS)]
        await bench.idle_apb()

        # clear the events and SEQ_EN, then poll state and events
        await bench.write(regs.addr("INT_STATUS"), 0x7FF)
        off = (await bench.set_ctrl(seq_en=0)).access_cycle
        if number % 2:
            # the first poll in the other cycle parity
            await bench.step()
        polls = [bench.post(regs.addr(name)) for name in
                 ("SEQ_STATUS", "STATUS", "INT_STATUS") * 12]
        await bench.idle_apb()
        for poll in polls:
            offset = poll.setup_cycle - off
            if poll.addr == regs.addr("SEQ_STATUS"):
                # the sequencer sees SEQ_EN low from t + 1 and is IDLE from
                # t + 2
                state = regs.get("SEQ_STATUS", "STATE", poll.rdata)
                wanted = "TRACK" if offset < 2 else "IDLE"
                bench.expect(STATE_NAME.get(state) == wanted, f"{label}: "
                             f"SEQ_STATUS.STATE with setup {offset} cycles "
                             "after the CTRL write access", wanted,
                             STATE_NAME.get(state))
            elif poll.addr == regs.addr("INT_STATUS"):
                bench.expect(poll.rdata == 0, f"{label}: INT_STATUS {offset} "
                             "cycles after the CTRL write", 0, hex(poll.rdata))
        links = [bench.link_log[cycle] for cycle in
                 range(off + 1, bench.cycle + 1)]
        bench.expect(links[0] == 1 and not any(links[1:]), f"{label}: "
                     "o_link_up from the cycle after the CTRL write access",
                     "high, then low from the second", links[:8])

        # loops off: lock cleared, code, integrator, LIVE and slices still
        await bench.run(64)
        code = uint(dut.o_pi_code)
        first = {name: await bench.read(regs.addr(name))
                 for name in ("CDR_STATUS", "CDR_INTEG")}
        slices = [await bench.read(regs.addr("SLICE", index))
                  for index in range(0, 32, 5)]
        await bench.run(200)
        bench.expect(uint(dut.o_pi_code) == code, f"{label}: o_pi_code with "
                     "the loop off", code, uint(dut.o_pi_code))
        for name, value in first.items():
            seen = await bench.read(regs.addr(name))
            bench.expect(seen == value, f"{label}: {name} with the loops off",
                         hex(value), hex(seen))
        bench.expect(regs.get("CDR_STATUS", "LOCK", first["CDR_STATUS"]) == 0,
                     f"{label}: CDR_STATUS lock with the loop off", 0,
                     hex(first["CDR_STATUS"]))
        seen = [await bench.read(regs.addr("SLICE", index))
                for index in range(0, 32, 5)]
        bench.expect(seen == slices, f"{label}: SLICE with the slice loop off",
                     slices, seen)
        later = [bench.post(regs.bank("LIVE") + 4 * index)
                 for index in range(BANK_WORDS)]
        await bench.idle_apb()
        # the live set changed only by adaptation before the disable landed
        moved = [(index, hex(before.rdata), hex(after.rdata))
                 for index, (before, after) in enumerate(zip(live, later))
                 if before.rdata != after.rdata]
        late = [bench.post(regs.bank("LIVE") + 4 * index)
                for index in range(BANK_WORDS)]
        await bench.idle_apb()
        still = [(index, hex(a.rdata), hex(b.rdata))
                 for index, (a, b) in enumerate(zip(later, late))
                 if a.rdata != b.rdata]
        bench.expect(not still, f"{label}: LIVE with adaptation off (index, "
                     "first, second)", "unchanged", still)
        word = await bench.read(regs.addr("INT_STATUS"))
        bench.expect(all(regs.get("INT_STATUS", name, word) == 0
                         for name in events), f"{label}: INT_STATUS with the "
                     f"loops off ({', '.join(events)} must stay clear)", 0,
                     hex(word))

        # enable again: through RESET and back up
        # SEQ_EN acts from t + 1, where IDLE moves to RESET, so RESET holds
        # from t + 2 for the 16 drain cycles
        on = (await bench.set_ctrl(seq_en=1)).access_cycle
        if number % 2 == 0:
            await bench.step()
        polls = [bench.post(regs.addr("SEQ_STATUS")) for _ in range(12)]
        await bench.idle_apb()
        trace = [(poll.setup_cycle - on, STATE_NAME.get(regs.get(
            "SEQ_STATUS", "STATE", poll.rdata))) for poll in polls]
        for offset, name in trace:
            if offset < 2:
                wanted = {"IDLE"}
            elif offset <= DRAIN + 1:
                wanted = {"RESET"}
            elif offset == DRAIN + 2:
                wanted = {"SIGDET"}
            else:
                wanted = {"SIGDET", "VGA", "CDR"}
            bench.expect(name in wanted, f"{label}: state with setup {offset} "
                         "cycles after SEQ_EN set again (offset, state: "
                         f"{trace})", sorted(wanted), name)
        dut._log.info(f"{label}: LIVE words that moved between the read in "
                      f"TRACK and the first read after the disable: {moved}")
    bench.finish()


# =============================================================================
# Held commits, SHADOW writes and mode changes 3 words apart
# =============================================================================
@cocotb.test()
async def test_probe_held_commit_seams(dut):
    """Commits held by forced restores or fallbacks, with mode changes."""
    bench = CheckerBench.deferring(dut, "test_probe_held_commit_seams",
                                   SEED + 6, 3000)
    bench.force_misses = []
    bench.adc_source = lambda cycle: bench.random_adc(-64, 63)
    regs = bench.regs
    cfg = regs.bank("SHADOW") + 4 * CFG_INDEX
    analog = regs.bank("SHADOW", "ANALOG")
    snap = force_handle(bench, "snap")
    await bench.start()

    held = []
    for number in range(10):
        base = CoefSet.random(bench.rng, mode=MODE_DFE,
                              main_pos=int(bench.rng.integers(0, 8)),
                              tap_scale=12)
        await bench.commit(base)
        await bench.run(int(bench.rng.integers(20, 30)))
        await bench.idle_apb()

        # MLSE commit held by a restore or fallback in the cycle after its
        # access, a SHADOW write in the cycle that applies it, then two
        # more mode changes
        kind = "restore" if number % 2 == 0 else "fallback"
        vga = int(bench.rng.integers(0, 64))
        start = bench.cycle
        bench.post(cfg, MODE_MLSE << 8, strobe=0b0010)
        bench.post(analog, vga | int(bench.rng.integers(0, 16)) << 8)
        first = bench.post_commit()
        access = start + 6
        cocotb.start_soon(force_for_cycle(bench, snap, SNAP_BITS[kind],
                                          access + 1))
        bench.post(cfg, MODE_DFE << 8, strobe=0b0010)
        second = bench.post_commit()
        bench.post(cfg, MODE_MLSE << 8, strobe=0b0010)
        third = bench.post_commit()
        await bench.wait(first)
        bench.expect(first.access_cycle == access, f"{kind} {number}: commit "
                     "access cycle", access, first.access_cycle)

        # the held commit changes the banks one cycle later
        start_cycle, coef = bench.banks.changes[-1]
        bench.banks.changes[-1] = (start_cycle + 1, coef)
        bench.banks.commits[-1] = (start_cycle + 1, bench.banks.committed)
        held.append((kind, access, coef.mode))
        await bench.wait(third)
        bench.expect(second.access_cycle == access + 4 and
                     third.access_cycle == access + 8, f"{kind} {number}: "
                     "later commit access cycles", (access + 4, access + 8),
                     (second.access_cycle, third.access_cycle))
        await bench.run(int(bench.rng.integers(25, 40)))

    bench.expect(not bench.force_misses, "forced snapshot commands seen on "
                 "the net (cycle, forced, seen)", "every one",
                 bench.force_misses)
    bench.expect(all(mode == MODE_MLSE for _, _, mode in held),
                 "held commits carry the shadow bank of their access phase",
                 "MLSE", held)
    dropped = bench.lane.differences
    bench.expect(len(dropped) >= 1, "words dropped by the D-cycle rule alone",
                 "at least one", dropped)
    dut._log.info(f"held commits {held}, words dropped by the D-cycle rule "
                  f"alone (cycle, word): {dropped}")
    bench.finish()


# =============================================================================
# Manual timing loop under commits and control changes
# =============================================================================
ERROR_DEPTH = AT_ERROR  # ADC word of cycle w enters nt_cdr in cycle w + 14
CODE_DELAY = 3          # vote word of cycle t is in the PI code of t + 3
LOCK_DELAY = 3          # flags change 3 cycles after the last counted cycle
LOCK_MARGIN = 3         # reads this close to a flag change are not compared


class CdrBench(CheckerBench):
    """Bench with an open-loop CDR model fed by the lane model's words.

    The gains and the acquire or track choice of the vote word entering in
    cycle t are those in force in t + 1, and the enable that of t + 2, so a
    word is applied to the loop at the end of cycle t + 1.
    """

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.profiles = {0: 0x020A866E, 1: 0x040C888F}
        self.loop = LoopFilter()
        self.carry = (0, 0)
        self.pending = None
        self.codes = {}
        self.updates = 0
        self.code_checks = 0
        self.lock = None
        self.eye_threshold = 0
        self.lock_changes = [(0, False)]
        self.lol = []

    def apply_write(self, transfer):
        super().apply_write(transfer)
        regs = self.regs
        for profile in (0, 1):
            if (transfer.write and not transfer.error
                    and transfer.addr == regs.addr("PROF_CDR", profile)):
                self.profiles[profile] = merge(
                    self.profiles[profile], transfer.data, transfer.strobe,
                    TABLE[transfer.addr].mask)

    def judge(self, enter, vote, before):
        """Lock detector step of the counted cycle enter + 2."""
        record = self.lane.records[enter - ERROR_DEPTH]
        eye = eye_count(record.errors, self.eye_threshold)
        if self.lock.update(vote, before, self.loop.integ, eye):
            self.lol.append(enter + 2 + LOCK_DELAY)
        self.mark(enter)

    def mark(self, enter):
        if self.lock.locked != self.lock_changes[-1][1]:
            self.lock_changes.append((enter + 2 + LOCK_DELAY,
                                      self.lock.locked))

    def lock_at(self, setup, margin=LOCK_MARGIN):
        """Lock flag at a read, None within margin cycles of a change."""
        if any(abs(cycle - setup) <= margin for cycle, _ in self.lock_changes):
            return None
        return [locked for cycle, locked in self.lock_changes
                if cycle <= setup][-1]

    def gains(self):
        regs = self.regs
        word = self.profiles[regs.get("CTRL", "PROFILE", self.ctrl_word)]
        gear = "TRK" if regs.get("CTRL", "CDR_TRACK", self.ctrl_word) else "ACQ"
        return (regs.get("PROF_CDR", f"KP_{gear}", word),
                regs.get("PROF_CDR", f"KI_{gear}", word))

    async def tick(self, adc=None, tx=None, reset=False, first=False):
        await super().tick(adc=adc, tx=tx, reset=reset, first=first)
        if reset:
            return
        cycle = self.cycle
        regs = self.regs

        # word that entered in cycle - 1, enable as of this cycle's writes
        if self.pending is not None:
            enter, vote, gains = self.pending
            if regs.get("CTRL", "CDR_EN", self.ctrl_word):
                before = self.loop.integ
                self.loop.update(vote, *gains)
                self.updates += 1
                if self.lock is not None:
                    self.judge(enter, vote, before)
            elif self.lock is not None:
                self.lock.disable()
                self.mark(enter)
            self.codes[enter + CODE_DELAY] = self.loop.code
            self.pending = None

        # word entering now, with the gains in force next cycle
        record = self.lane.records.get(cycle - ERROR_DEPTH)
        if record is not None:
            vote, self.carry = word_vote(record.errors, record.dfe, self.carry)
            self.pending = (cycle, vote, self.gains())

        known = [start for start in self.codes if start <= cycle]
        wanted = self.codes[max(known)] if known else 0
        seen = uint(self.dut.o_pi_code)
        self.expect(seen == wanted, f"o_pi_code ({self.updates} loop updates)",
                    wanted, seen)
        self.code_checks += 1


def cdr_profile(regs, rng):
    """Random gains with the slip step off, so F stays zero."""
    word = 0
    for field, top in (("KP_ACQ", 20), ("KI_ACQ", 16), ("KP_TRK", 20),
                       ("KI_TRK", 16), ("FD_THR", 7)):
        word = regs.put("PROF_CDR", field, int(rng.integers(0, top + 1)), word)
    return regs.put("PROF_CDR", "FD_STEP", 0, word)


@cocotb.test()
async def test_probe_cdr_manual(dut):
    """Manual CDR against the model while sets, gears and gains change."""
    bench = CdrBench.deferring(dut, "test_probe_cdr_manual", SEED + 7, 5000)
    bench.check_loops = False
    bench.adc_source = lambda cycle: bench.random_adc(-64, 63)
    regs = bench.regs
    rng = bench.rng
    await bench.start()
    for profile in (0, 1):
        await bench.write(regs.addr("PROF_CDR", profile),
                          cdr_profile(regs, rng))
    await bench.set_ctrl(cdr_en=1)

    frozen = []
    for step in range(160):
        choice = rng.random()
        if choice < 0.2:
            mode = int(rng.integers(0, 2))
            await bench.commit(CoefSet.random(bench.rng, mode=mode,
                                              tap_scale=12))
        elif choice < 0.4:
            await bench.set_ctrl(cdr_track=int(rng.integers(0, 2)),
                                 profile=int(rng.integers(0, 2)))
        elif choice < 0.5:
            await bench.write(regs.addr("PROF_CDR", int(rng.integers(0, 2))),
                              cdr_profile(regs, rng))
        elif choice < 0.6:
            await bench.set_ctrl(loopback=int(rng.integers(0, 2)),
                                 tx_src=int(rng.integers(0, 3)))
        elif choice < 0.7:
            # loop off: code and integrator hold and read back
            await bench.set_ctrl(cdr_en=0)
            await bench.run(6)
            integ = await bench.read(regs.addr("CDR_INTEG"))
            status = await bench.read(regs.addr("CDR_STATUS"))
            wanted = bench.loop.integ & 0xFFFFFFFF
            bench.expect(integ == wanted, "CDR_INTEG with the loop off",
                         hex(wanted), hex(integ))
            code = regs.get("CDR_STATUS", "PI_CODE", status)
            bench.expect(code == bench.loop.code, "CDR_STATUS.PI_CODE with "
                         "the loop off", bench.loop.code, code)
            frozen.append((bench.cycle, bench.loop.integ, code))
            await bench.run(int(rng.integers(0, 4)))
            await bench.set_ctrl(cdr_en=1)
        await bench.run(int(rng.integers(0, 12)))
    await bench.run(20)

    codes = set(bench.codes.values())
    bench.expect(len(codes) > 32 and len(frozen) > 5, "PI codes seen and "
                 "frozen reads", "> 32 codes, > 5 reads",
                 (len(codes), len(frozen)))
    dut._log.info(f"{bench.code_checks} cycles of o_pi_code checked, "
                  f"{bench.updates} loop updates, {len(codes)} codes, "
                  f"integrator at the frozen reads {frozen[:6]}")
    bench.finish()


def lol_at(bench, setup, clears, margin=LOCK_MARGIN):
    """INT_STATUS.LOL at a read, None near an event or its clear."""
    cleared = [cycle for cycle in clears if cycle < setup]
    since = max(cleared) if cleared else -1
    near = [event for event in bench.lol
            if abs(event - setup) <= margin or abs(event - since) <= margin]
    if near:
        return None
    return int(any(since < event < setup for event in bench.lol))


@cocotb.test()
async def test_probe_cdr_lock(dut):
    """Manual CDR lock and loss of lock as commits open and close the eye."""
    bench = CdrBench.deferring(dut, "test_probe_cdr_lock", SEED + 8, 8000)
    bench.check_loops = False
    regs = bench.regs
    rng = bench.rng
    noise_rng = np.random.default_rng(SEED + 8 + 0x0DD)
    sigma = {"value": 0.0}

    def adc(cycle):
        # random words, or the DAC word with noise near the eye threshold
        if not sigma["value"]:
            return bench.random_adc(-64, 63)
        dac = bench.lane.dac_schedule.get(bench.lane.cycle)
        samples = 2.0 * (np.zeros(N_SYM) if dac is None else dac)
        samples += noise_rng.normal(0.0, sigma["value"], N_SYM)
        return np.clip(np.rint(samples), -128, 127).astype(np.int64)
    bench.adc_source = adc

    # detector thresholds at random around their reset values
    bal_lock = int(rng.integers(4, 24))
    bal_unlock = bal_lock + int(rng.integers(4, 24))
    mov_lock = int(rng.integers(8, 32))
    mov_unlock = mov_lock + int(rng.integers(16, 128))
    threshold = int(rng.integers(20, 60))
    eye_lock = int(rng.integers(16, 48))
    eye_unlock = eye_lock + int(rng.integers(8, 48))
    win = int(rng.integers(0, 2))
    bench.lock = LockDetector(win=win, bal_lock=bal_lock,
                              bal_unlock=bal_unlock, mov_lock=mov_lock,
                              mov_unlock=mov_unlock, eye_on=True,
                              eye_lock=eye_lock, eye_unlock=eye_unlock)
    bench.eye_threshold = threshold
    await bench.start()
    await bench.write(regs.addr("CDR_LOCK0"), bal_lock | bal_unlock << 8
                      | mov_lock << 16 | mov_unlock << 24)
    await bench.write(regs.addr("CDR_LOCK1"), win)
    await bench.write(regs.addr("CDR_EYE"), threshold | eye_lock << 8
                      | eye_unlock << 16)
    profile = regs.put("PROF_CDR", "KP_TRK", 6, regs.put("PROF_CDR",
                                                         "KI_TRK", 1))
    await bench.write(regs.addr("PROF_CDR", 0), profile)
    await bench.commit_loopback_set()
    await bench.set_ctrl(loopback=1, tx_src=2, cdr_en=1, cdr_track=1)

    # open eye, closed eye, random words and the loop off, in random order
    half = replace(CoefSet(), level=(-252, -84, 84, 252))
    clears = []
    phases = []
    order = ["open", "closed", "open", "random", "open", "noisy", "open",
             "off", "open", "closed", "noisy", "off", "open", "random",
             "noisy", "closed", "open"]
    for phase in order:
        phases.append(phase)
        if phase == "open":
            await bench.set_ctrl(loopback=1)
            await bench.commit(CoefSet())
        elif phase == "closed":
            await bench.set_ctrl(loopback=1)
            await bench.commit(half)
        elif phase == "random":
            sigma["value"] = 0.0
            await bench.set_ctrl(loopback=0)
        elif phase == "noisy":
            # errors of about the eye threshold, 4 FFE LSB per ADC LSB
            sigma["value"] = threshold / 4.0 * float(rng.uniform(0.5, 1.2))
            await bench.commit(CoefSet())
            await bench.set_ctrl(loopback=0)
        else:
            await bench.set_ctrl(cdr_en=0)
        end = bench.cycle + int(rng.integers(150, 300))
        while bench.cycle < end:
            for name in ("STATUS", "CDR_STATUS", "INT_STATUS"):
                bench.post(regs.addr(name))
            if rng.random() < 0.1:
                clears.append(bench.post(regs.addr("INT_STATUS"),
                                         regs.const("INT_LOL_MASK")))
            await bench.idle_apb()
            await bench.run(int(rng.integers(0, 3)))
        if phase == "off":
            await bench.set_ctrl(cdr_en=1)

    # every read against the lock model
    clear_cycles = [transfer.access_cycle for transfer in clears]
    checked = 0
    for transfer in bench.transfers:
        if transfer.write or not transfer.done:
            continue
        setup = transfer.setup_cycle
        if transfer.addr == regs.addr("STATUS"):
            what, seen = "STATUS.CDR_LOCK", regs.get("STATUS", "CDR_LOCK",
                                                     transfer.rdata)
            wanted = bench.lock_at(setup)
        elif transfer.addr == regs.addr("CDR_STATUS"):
            what, seen = "CDR_STATUS.LOCK", regs.get("CDR_STATUS", "LOCK",
                                                     transfer.rdata)
            wanted = bench.lock_at(setup)
        elif transfer.addr == regs.addr("INT_STATUS"):
            what, seen = "INT_STATUS.LOL", regs.get("INT_STATUS", "LOL",
                                                    transfer.rdata)
            wanted = lol_at(bench, setup, clear_cycles)
        else:
            continue
        if wanted is None:
            continue
        bench.expect(seen == int(wanted), f"{what} read with setup in cycle "
                     f"{setup} (lock changes "
                     f"{[c for c in bench.lock_changes if abs(c[0] - setup) < 80]},"
                     f" loss-of-lock events {bench.lol[-4:]})", int(wanted),
                     seen)
        checked += 1

    locks = sum(1 for _, locked in bench.lock_changes if locked)
    bench.expect(locks >= 3 and len(bench.lol) >= 2, "locks and losses of "
                 "lock in the model", ">= 3 and >= 2", (locks, len(bench.lol)))
    dut._log.info(f"phases {phases}, {checked} lock reads compared, {locks} "
                  f"locks, {len(bench.lol)} losses of lock")
    bench.finish()


# =============================================================================
# Manual adaptation against the cycle-level loop model
# =============================================================================
# DEAD_ZONE and TRK_DZ of PROF_ADAPT0 at reset. Manual adaptation runs with
# o_link_up low, so the loops keep the plain tracking gear and the DFE span
# rule adds only its transfer part.
TRACK_ZONE = 8 >> 1


def register_table_reset(regs, name):
    return next(register.reset for register in register_table(regs)
                if register.name == name)


def loop_set(coef):
    return LoopSet(np.array(coef.ffe, dtype=np.int64), coef.h1, coef.a,
                   np.array(coef.level, dtype=np.int64), coef.h2)


def bank_of(live):
    """LIVE words 0 to 29 of a model set."""
    words = [int(tap) & 0x3FF for tap in live.taps]
    words += [(live.h1 & 0x3FF) | (live.h2 & 0x3FF) << 16, live.a & 0xFF]
    return words + [int(level) & 0x3FF for level in live.level]


def model_changes(samples, start, window, zone, frozen, field, end,
                  commit=None):
    """Cycles from which a read sees each new value of one LIVE word.

    The loop model steps one word at a time, and the set after word n is
    the one a read with setup in cycle n sees.
    """
    loops = Loops(start, False, RESET_SET.main_pos, window, zone,
                  frozen=frozen, commit=commit)
    changes = []
    last = None
    for count, word in enumerate(samples[:end], 1):
        loops.step(word)
        value = bank_of(loops.live)[field]
        if last is not None and value != last:
            changes.append((count - 1, value))
        last = value
    return changes


class SwitchBench(Bench):
    """Bench whose live set turns to MLSE mode where the loop model ends a
    pending MLSE switch, so that o_rx_valid keeps the seam of that switch.

    The mode of a cycle follows from the words before it, so the model
    catches up on the recorded words before each cycle is compared.
    """

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.loops = None
        self.switched = None

    async def tick(self, adc=None, tx=None, reset=False, first=False):
        if self.loops is not None and not reset:
            self.follow_switch()
        await super().tick(adc=adc, tx=tx, reset=reset, first=first)

    def follow_switch(self):
        loops = self.loops
        while loops.cycle < self.cycle:
            loops.step(self.lane.records[loops.cycle].samples)
        coef = self.banks.live_at(self.cycle)
        if loops.begin().mode_mlse and coef.mode == MODE_DFE:
            self.banks.changes.append(
                (self.cycle, replace(coef, mode=MODE_MLSE, h2=0)))
            self.switched = (self.cycle, loops.live.h2)


async def adapt_exact(dut, name, seed, freeze, frozen, field, poll_end,
                      committed=None, fir=PROBE_FIR, zone=TRACK_ZONE,
                      max_cycles=5000):
    """Manual adaptation from the reset set, LIVE against the loop model.

    freeze names the ADAPT_FREEZE fields set besides VGA (an integer for
    FFE tap k), and frozen the same coefficients in the model. h2 adapts
    unless freeze names it. LIVE word field is polled every third cycle up
    to cycle poll_end. committed, if given, is a set committed before
    adaptation starts, so the loops start from it in its mode. fir is the
    TX FIR of the looped-back channel, and zone the dead zone of the
    tracking gear, set through DEAD_ZONE with the reset TRK_DZ.
    """
    bench = SwitchBench.deferring(dut, name, seed, max_cycles)
    bench.check_loops = False
    bench.check_rx = False
    regs = bench.regs
    noise = np.random.default_rng(seed + 0x0DD)

    def channel(cycle):
        dac = bench.lane.dac_schedule.get(bench.lane.cycle)
        samples = 2.0 * (np.zeros(N_SYM) if dac is None else dac)
        samples += noise.normal(0.0, 2.0, N_SYM)
        return np.clip(np.rint(samples), -128, 127).astype(np.int64)
    bench.adc_source = channel
    await bench.start()

    # window and freeze first, adaptation on before the first word's terms
    # arrive (cycle 17)
    freeze_word = regs.put("ADAPT_FREEZE", "VGA", 1)
    for bit in freeze:
        if isinstance(bit, int):
            freeze_word |= 1 << bit
        else:
            freeze_word = regs.put("ADAPT_FREEZE", bit, 1, freeze_word)
    await bench.write(regs.addr("ADAPT_FREEZE"), freeze_word)
    adapt = regs.put("PROF_ADAPT", "WIN", 4,
                     register_table_reset(regs, "PROF_ADAPT0"))
    adapt = regs.put("PROF_ADAPT", "DEAD_ZONE", zone * 2, adapt)
    await bench.write(regs.addr("PROF_ADAPT", 0), adapt)
    window = ADAPT_WINDOW
    start = loop_set(RESET_SET)
    commit = None
    if committed is not None:
        await bench.set_fir(*fir)
        first_live = await bench.commit(committed)
        commit = (first_live, loop_set(committed),
                  committed.mode == MODE_MLSE)
        bench.loops = Loops(start, False, RESET_SET.main_pos, window, zone,
                            frozen=frozen, commit=commit)
    await bench.set_ctrl(tx_src=2, adapt_en=1)
    await bench.set_fir(*fir)

    # the polled word every third cycle
    polls = []
    while bench.cycle < poll_end:
        polls.append(bench.post(regs.bank("LIVE") + 4 * field))
        await bench.idle_apb()
        await bench.step()

    # then the whole LIVE bank every 200 cycles
    blocks = []
    for _ in range(10):
        await bench.run(200)
        reads = [bench.post(regs.bank("LIVE") + 4 * index)
                 for index in range(30)]
        await bench.idle_apb()
        blocks.append(reads)

    # words as presented, through the model from the reset set
    samples = np.array([bench.lane.records[cycle].samples
                        for cycle in range(bench.cycle + 1)])
    wanted_steps = model_changes(samples, start, window, zone, frozen,
                                 field, polls[-1].setup_cycle + 1, commit)
    seen_steps = [(poll.setup_cycle, poll.rdata) for previous, poll in
                  zip(polls, polls[1:]) if poll.rdata != previous.rdata]
    timeline = [(0, bank_of(start)[field])] + wanted_steps
    late = [(poll.setup_cycle, hex([value for cycle, value in timeline
                                    if cycle <= poll.setup_cycle][-1]),
             hex(poll.rdata)) for poll in polls
            if poll.rdata != [value for cycle, value in timeline
                              if cycle <= poll.setup_cycle][-1]]

    compared = 0
    wrong = []
    for reads in blocks:
        first, last = reads[0].setup_cycle, reads[-1].setup_cycle
        before = bank_of(run(samples[:first + 1], start, False,
                             RESET_SET.main_pos, window, zone,
                             frozen=frozen, commit=commit)[0])
        final = run(samples[:last + 1], start, False, RESET_SET.main_pos,
                    window, zone, frozen=frozen, commit=commit)[0]
        after = bank_of(final)
        for index, read in enumerate(reads):
            if before[index] != after[index]:
                continue
            compared += 1
            if read.rdata != before[index]:
                wrong.append((index, read.setup_cycle, hex(before[index]),
                              hex(read.rdata)))
    closes = []
    run(samples, start, False, RESET_SET.main_pos, window, zone,
        frozen=frozen, closes=closes, commit=commit)
    bench.model_final = final
    bench.model_run = (samples, start, commit)
    dut._log.info(f"LIVE word {field} steps (first cycle read new, value): "
                  f"model {wanted_steps}, first poll seeing it {seen_steps}; "
                  f"{compared} LIVE reads compared; model windows close in "
                  f"{closes}")
    bench.expect(not late and not wrong, f"LIVE word {field} polls against "
                 f"the model (setup, model, read) {late[:6]} and LIVE words "
                 "(index, setup, model, read)", "none", wrong[:6])
    origin = start if committed is None else loop_set(committed)
    moved = sum(a != b for a, b in zip(bank_of(origin), after))
    bench.expect(moved > 4 and compared > 250 and len(wanted_steps) >= 3,
                 f"fields moved, reads compared, steps of word {field}",
                 "> 4, > 250, >= 3", (moved, compared, len(wanted_steps)))
    return closes, bench


@cocotb.test()
async def test_probe_adapt_exact(dut):
    """Manual adaptation with L(3), which steps in every window."""
    _, bench = await adapt_exact(dut, "test_probe_adapt_exact", SEED + 9,
                                 (), (), LEVEL_WORDS[3], 1000)
    bench.finish()


@cocotb.test()
async def test_probe_adapt_frozen_levels(dut):
    """Levels and h2 frozen, so windows restart from group 6 or earlier."""
    closes, bench = await adapt_exact(dut, "test_probe_adapt_frozen_levels",
                                      SEED + 10, ("LEVELS", "H2"),
                                      LEVEL_WORDS + (H2_INDEX,), A_WORD, 1400)
    short = [gap for gap in np.diff(closes) if gap < ADAPT_WINDOW + 26]
    bench.expect(len(short) >= 3, "windows closed before the period of a "
                 "restart by group 7", ">= 3", np.diff(closes).tolist())
    bench.finish()


async def adapt_h2(dut, name, seed, committed):
    """DFE word polled, h1 and h2 against the loop model, h2 moved."""
    _, bench = await adapt_exact(dut, name, seed, (), (), DFE_WORD, 1400,
                                 committed)
    start = RESET_SET if committed is None else committed
    final = bench.model_final
    bench.expect(final.h2 != start.h2, f"h2 steps in the model run of {name}",
                 f"other than {start.h2}", final.h2)
    return bench


@cocotb.test()
async def test_probe_adapt_h2(dut):
    """DFE mode: h2 is a tap in force and steps on every symbol's term."""
    bench = await adapt_h2(dut, "test_probe_adapt_h2", SEED + 11, None)
    bench.finish()


def mlse_probe_set(h2):
    """MLSE set for the H2_FIR channel, c(m) = 160 at m = 1."""
    taps = [0] * N_TAPS
    taps[1] = 160
    return CoefSet(mode=MODE_MLSE, main_pos=1, ffe=tuple(taps),
                   level=(-390, -130, 130, 390), h2=h2)


@cocotb.test()
async def test_probe_adapt_h2_mlse(dut):
    """MLSE mode: h1 and h2 step on every eighth symbol with their error.

    c(m+2) is frozen, so the second post-cursor of the channel stays for h2.
    """
    committed = mlse_probe_set(0)
    _, bench = await adapt_exact(dut, "test_probe_adapt_h2_mlse", SEED + 12,
                                 (3,), (3,), DFE_WORD, 1400, committed,
                                 H2_FIR)
    final = bench.model_final
    bench.expect(final.h2 != 0 and final.mode_mlse, "h2 steps in MLSE mode "
                 "in the model run", "h2 not 0, MLSE mode",
                 (final.h2, final.mode_mlse))
    bench.finish()


@cocotb.test()
async def test_probe_adapt_h2_drain(dut):
    """A set committed in MLSE mode with h2 = 4 drains h2 in DFE mode.

    Each visit of h2 steps it one LSB toward zero, against its own terms,
    which would raise it on this channel, except on a window on which T =
    c(4) is due and h2 did not wait at its visit before, and the step that
    reaches zero puts the live set in MLSE mode. The loop model gives the
    cycle of the switch.
    """
    committed = mlse_probe_set(4)
    _, bench = await adapt_exact(dut, "test_probe_adapt_h2_drain", SEED + 13,
                                 (3,), (3,), DFE_WORD, 1400, committed,
                                 H2_FIR)
    final = bench.model_final
    regs = bench.regs
    mode = regs.get("BANK_CFG", "MODE", await bench.read(
        regs.bank("LIVE") + 4 * CFG_WORD))
    committed_mode = regs.get("BANK_CFG", "MODE", await bench.read(
        regs.bank("COMMITTED") + 4 * CFG_WORD))
    # h2 is free, so it adapts again once the set is in MLSE mode
    switched = bench.switched
    dut._log.info(f"model switch to MLSE mode (cycle, h2) {switched}, "
                  f"windows on which h2 waited for T {bench.loops.drain_waits}, "
                  f"final h2 {final.h2}")
    bench.expect(switched is not None and switched[1] == 0
                 and final.mode_mlse, "h2 at the switch to MLSE mode in the "
                 "model run, and the final mode", "h2 0, MLSE mode",
                 (switched, final.mode_mlse))
    bench.expect((mode, committed_mode) == (MODE_MLSE, MODE_MLSE),
                 "LIVE and COMMITTED CFG.MODE after the drain", "MLSE, MLSE",
                 (mode, committed_mode))
    bench.finish()



class TransferLoops(Loops):
    """Loops that record T and its sum on every window the transfer acts."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.transfers = []

    def decide(self, sums, length, zone, link_up):
        tap = transfer_tap(self.main_pos)
        if self.span_active() and self.allowed()[H2_INDEX]:
            self.transfers.append((int(self.live.taps[tap]), int(sums[tap]),
                                   zone * length))
        return super().decide(sums, length, zone, link_up)


@cocotb.test()
async def test_probe_adapt_transfer_outward(dut):
    """T = c(4) = +2 on a channel whose second post-cursor is negative.

    The peak of the pulse falls on c(m + 1), h2 starts at zero and is free,
    so T is pulled outward until h2 takes part of the post-cursor, and the
    loop model's own record shows windows with T > 0 both in the hold band
    and beyond four times the bound.
    """
    taps = [0] * N_TAPS
    taps[1], taps[2], taps[4] = 12, 160, 2
    committed = CoefSet(mode=MODE_DFE, main_pos=1, ffe=tuple(taps), h1=30,
                        level=(-390, -130, 130, 390), h2=0)
    zone = 8
    _, bench = await adapt_exact(dut, "test_probe_adapt_transfer_outward",
                                 SEED + 14, (), (), 4, 4300, committed,
                                 OUTWARD_FIR, zone, 7000)

    # windows with T > 0 against the bounds, from the model
    samples, start, commit = bench.model_run
    loops = TransferLoops(start, False, RESET_SET.main_pos, ADAPT_WINDOW,
                          zone, frozen=(), commit=commit)
    for word in samples:
        loops.step(word)
    held = [(tap, total) for tap, total, bound in loops.transfers
            if tap > 0 and -4 * bound <= -total < -2 * bound]
    outward = [(tap, total) for tap, total, bound in loops.transfers
               if tap > 0 and -total < -4 * bound]
    dut._log.info(f"T and its sum on each transfer window {loops.transfers}, "
                  f"held {held}, outward {outward}")
    bench.expect(len(held) >= 1 and len(outward) >= 1, "model windows with "
                 "T > 0 in the hold band and beyond four times the bound",
                 ">= 1, >= 1", (len(held), len(outward)))
    bench.finish()
