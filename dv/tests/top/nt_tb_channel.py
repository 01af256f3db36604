# =============================================================================
# nt_tb_channel.py : lane driven through the channel and ADC models
# =============================================================================

import json
import os
import time
from pathlib import Path

import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly

from nt_adc import Adc
from nt_channel import RATE_BAUD
from nt_fartx import FarTx
from nt_floatrx import FloatRx, best_setting, operating_point, quantize
from nt_ref import MODE_DFE, MODE_MLSE, CoefSet, pack_bits, unpack_bits
from nt_ref_closed import ClosedLane
from nt_ref_seq import STATE_NAME as MODEL_STATE
from nt_tb import (N_SYM, PORT_SYM, RATE_R106, Bench, active_symbols, adc_size,
                   rx_symbols)

# =============================================================================
# Constants
# =============================================================================
PI_STEPS = 64
PI_CODES = 128
SLIP_SEARCH = 2048          # symbols either side of the expected alignment
REALIGN_SEARCH = 128
WORD_ERROR_LIMIT = 40       # symbol errors that mark a word as misaligned
MODES = {"dfe": MODE_DFE, "mlse": MODE_MLSE}


def code_step(new, old):
    """Signed PI step from old to new, modulo 128."""
    return (int(new) - int(old) + PI_STEPS) % PI_CODES - PI_STEPS


def bit_pairs(bits):
    """Symbol values 2 b1 + b0 of a host bit stream."""
    bits = np.asarray(bits, dtype=np.int64)
    return 2 * bits[1::2] + bits[0::2]


def coef_set(mode, quantized, vga, ctle):
    return CoefSet(mode=MODES[mode], main_pos=quantized["main"],
                   ffe=tuple(int(tap) for tap in quantized["ffe"]),
                   h1=int(quantized["h1"]), a=int(quantized["a"]),
                   level=tuple(int(level) for level in quantized["levels"]),
                   vga=vga, ctle=ctle, h2=int(quantized.get("h2", 0)))


def results_file(name):
    return Path(os.environ.get("NT_RESULTS", ".")) / name


def record(name, key, value):
    """Add one measured figure to a JSON file in the test folder."""
    path = results_file(name)
    data = json.loads(path.read_text()) if path.is_file() else {}
    data[key] = value
    path.write_text(json.dumps(data, indent=2, sort_keys=True) + "\n")


# =============================================================================
# Sent stream and receive alignment
# =============================================================================
def best_offset(sent, base, symbols, index, centre, span):
    """Offset with the fewest mismatches near centre, and its count.

    sent holds the far-end symbols from index base on. The offset places
    host symbol index at far-end index + offset.
    """
    low = max(base - index, centre - span)
    high = min(base + len(sent) - len(symbols) - index, centre + span)
    if high < low:
        return None, len(symbols)
    window = np.lib.stride_tricks.sliding_window_view(sent, len(symbols))
    starts = np.arange(low, high + 1) + index - base
    counts = np.count_nonzero(window[starts] != symbols[None, :], axis=1)
    best = int(np.argmin(counts))
    return int(low + best), int(counts[best])


class PrbsReference:
    """Far-end symbols against host receive words, with slip detection."""

    def __init__(self, tx):
        self.tx = tx
        self._sent = np.zeros(0, dtype=np.int64)
        self._chunks = 0
        self.offset = None
        self.slips = []
        self.errors = 0
        self.symbols = 0
        self.error_words = 0

    def sent(self, end):
        """Far-end symbol values (2 b1 + b0) up to index end."""
        while len(self._sent) < end and self._chunks < len(self.tx.sent_bits):
            fresh = [bit_pairs(bits) for bits in self.tx.sent_bits[self._chunks:]]
            self._chunks = len(self.tx.sent_bits)
            self._sent = np.concatenate([self._sent] + fresh)
        return self._sent

    def search(self, symbols, index, centre, span):
        sent = self.sent(index + centre + span + len(symbols))
        return best_offset(sent, 0, symbols, index, centre, span)

    def align(self, symbols, index, centre=0, span=SLIP_SEARCH):
        offset, count = self.search(symbols, index, centre, span)
        if offset is not None and count <= WORD_ERROR_LIMIT:
            self.offset = offset
        return offset, count

    def check(self, symbols, index, cycle):
        """Count errors of one word; realign and log a slip if it is lost."""
        start = index + self.offset
        sent = self.sent(start + len(symbols))
        if start < 0 or start + len(symbols) > len(sent):
            return None
        count = int(np.count_nonzero(sent[start:start + len(symbols)] != symbols))
        if count > WORD_ERROR_LIMIT:
            offset, realigned = self.search(symbols, index, self.offset,
                                            REALIGN_SEARCH)
            if offset is not None and offset != self.offset and realigned <= WORD_ERROR_LIMIT:
                self.slips.append((cycle, self.offset, offset))
                self.offset = offset
                count = realigned
        self.errors += count
        self.symbols += len(symbols)
        self.error_words += int(count > 0)
        return count


# =============================================================================
# Bench
# =============================================================================
class ChannelBench(Bench):
    """nt_top fed by the far-end transmitter, channel and ADC models.

    The ADC word of every cycle is sampled at the codes that the lane drove
    on o_pi_code, o_vga_code and o_ctle_code. With follow set, the closed
    lane model takes the same ADC words and APB transfers, and every host
    word, PI code, VGA and CTLE code and o_link_up is compared with it.
    """

    def __init__(self, dut, test, seed, max_cycles, mode="dfe", noise=None,
                 ppm=0.0, phase=None, fixed_pi=None, follow=False, dfe_taps=1,
                 channel=None, rate=RATE_R106):
        super().__init__(dut, test, seed, max_cycles)
        self.follow = follow
        self.phy_rate = RATE_R106
        self.forced_step = None
        self.model_words = 0
        if follow:
            self.lane = ClosedLane()
        # the channel class and operating point of the rate the test runs in
        extra = {} if rate == RATE_R106 else {"rate": rate}
        self.channel, self.setting, self.pi_optimum = operating_point(
            mode, noise, dfe_taps=dfe_taps, channel=channel, **extra)
        self.quantized = quantize(self.setting)
        self.mode = mode
        self.tx = FarTx(source="prbs31", seed=seed)
        # 64 interpolator steps per UI in R106, 32 in R212
        steps = PI_STEPS if rate == RATE_R106 else PI_STEPS // 2
        self.phase = self.pi_optimum / steps if phase is None else phase
        self.fixed_pi = fixed_pi
        self.ppm = ppm
        self.channels = {rate: self.channel}
        self.adc = self.make_adc(RATE_R106)
        self.reference = PrbsReference(self.tx)

        self.pi_codes = []
        self.adc_words = []
        self.rx_words = []          # (cycle, host symbol index, symbols)
        self.rx_count = 0
        self.keep_adc = False
        self.keep_rx = True
        self.wall_start = None
        self.sim_cycles = 0
        self.falling = FallingEdge(dut.i_clk)
        self.rx_valid = 0
        self.rx_data = None
        self.vga_code = None
        self.ctle_code = None
        self.link_up = 0

    def committed_set(self):
        return coef_set(self.mode, self.quantized, vga=32, ctle=8)

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    async def step(self, adc=None, tx=None, offer=True):
        self.cycle += 1
        await self.tick()

    async def tick(self, adc=None, tx=None, reset=False, first=False):
        self.time += 1
        if self.time > self.max_cycles:
            self.fail("cycle watchdog", f"at most {self.max_cycles} cycles",
                      self.time)
        if self.wall_start is None:
            self.wall_start = time.monotonic()
        port = self.port

        await self.falling
        if not reset:
            self.advance_rate()
        # the PHY runs at the rate that o_rate shows in this cycle
        self.follow_phy_rate(port("o_rate"))
        pi_code = port("o_pi_code")
        drive_pi = pi_code if self.fixed_pi is None else self.fixed_pi
        word = self.adc.step(drive_pi, port("o_vga_code"), port("o_ctle_code"))
        self.drive("i_rst_n", int(not reset))
        self.drive("i_adc_data", self.adc_port(word))
        self.drive("i_tx_valid", 0)
        self.drive("i_tx_data", 0)
        if reset:
            self.drive_apb_idle()
        else:
            self.drive_apb()
        await ReadOnly()
        self.sim_cycles += 1
        if reset:
            return

        # outputs of this cycle, read once for the model and the watchers
        self.rx_valid = port("o_rx_valid")
        self.rx_data = port("o_rx_data")
        self.check_upper_zero("o_rx_data", self.rx_data, 2)
        if not self.rx_valid:
            self.rx_data = None
        self.check_rate(self.line_rate)
        self.vga_code = port("o_vga_code")
        self.ctle_code = port("o_ctle_code")
        self.link_up = port("o_link_up")

        self.pi_codes.append(pi_code)
        if self.keep_adc:
            self.adc_words.append(word)
        transfer = self.sample_apb()
        if self.follow:
            self.compare_model(word, transfer, pi_code)
        if transfer is not None:
            self.apply_write(transfer)
        if self.rx_valid:
            if self.keep_rx:
                symbols = bit_pairs(unpack_bits(self.rx_data, 2 * self.active()))
                self.rx_words.append((self.cycle, self.rx_count, symbols))
            self.rx_count += self.active()

    def follow_phy_rate(self, rate):
        """ADC model at the rate of o_rate, on the channel of that rate."""
        if rate == self.phy_rate:
            return
        self.adc.set_rate(rate, channel=self.channel_for(rate), syms=active_symbols(rate))
        self.phy_rate = rate

    def channel_for(self, rate):
        """The test's channel at its own rate, the same class at the other."""
        if rate not in self.channels:
            self.channels[rate] = self.channel.at_baud(RATE_BAUD[rate])
        return self.channels[rate]

    def make_adc(self, rate):
        """ADC of a rate, its word the active word of the build."""
        return Adc(self.channel_for(rate), self.tx, ppm=self.ppm, phase=self.phase,
                   pi_code=0, vga_code=32, ctle_code=0, seed=self.seed + 1,
                   **adc_size(rate))

    # -------------------------------------------------------------------------
    # Closed lane model
    # -------------------------------------------------------------------------
    def compare_model(self, word, transfer, pi_code):
        model = self.lane
        phase = self.change_phase()
        if phase == "first":
            held = self.change.held_commits
            model.restart(self.line_rate, held_commit=CoefSet.from_bank_words(
                model.shadow.shadow) if held else None)
        if phase and len(word) < PORT_SYM:
            # the lane reset cycle sees a word of the new rate, zero above it
            word = np.concatenate((word, np.zeros(PORT_SYM - len(word), dtype=np.int64)))
        out = model.step_closed(word, transfer, self.forced_step)
        self.forced_step = None
        # o_rx_valid and o_link_up are low in RESTART
        if phase in ("restart", "first"):
            out.rx_valid = 0
            out.link_up = 0

        valid = self.rx_valid
        if valid != out.rx_valid:
            self.fail_model("o_rx_valid", f"{out.rx_valid} (word {out.rx_index})",
                            valid)
        if valid:
            self.model_words += 1
            data = self.rx_data
            wanted = pack_bits(out.rx_bits)
            if data != wanted:
                seen = rx_symbols(data, self.active())
                expected = rx_symbols(wanted, self.active())
                symbol = int(np.flatnonzero(seen != expected)[0])
                self.fail_model(f"o_rx_data word {out.rx_index} symbol {symbol} "
                                f"(bits b1b0)", f"{int(expected[symbol]):02b}",
                                f"{int(seen[symbol]):02b}")
        for name, wanted, seen in (
                ("o_pi_code", out.pi_code, pi_code),
                ("o_vga_code", out.vga_code, self.vga_code),
                ("o_ctle_code", out.ctle_code, self.ctle_code),
                ("o_link_up", out.link_up, self.link_up)):
            if seen != wanted:
                self.fail_model(name, wanted, seen)

    def fail_model(self, what, expected, seen):
        model = self.lane
        events = [(cycle, state, command) for cycle, state, command, _
                  in model.seq.events[-8:]]
        self.fail(f"{what} against the closed lane model (model state "
                  f"{MODEL_STATE[model.seq.state]}, sequencer changes "
                  f"(cycle, state, command) {events}, bank changes "
                  f"{model.bank_changes[-4:]}{self.design_trace()})",
                  expected, seen)

    def design_trace(self):
        return ""

    def rate(self):
        """Simulated cycles per wall-clock second since the first cycle."""
        elapsed = time.monotonic() - self.wall_start
        return self.sim_cycles / elapsed if elapsed > 0 else 0.0

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------
    async def write_field(self, reg, name, value, word):
        word = self.regs.put(reg, name, value, word)
        await self.write(self.regs.addr(reg), word)
        return word

    async def commit_set(self, coef):
        self.post_set(coef)
        return await self.wait(self.post_commit())

    async def cdr_status(self):
        """(PI code, lock) from CDR_STATUS."""
        word = await self.read(self.regs.addr("CDR_STATUS"))
        return (self.regs.get("CDR_STATUS", "PI_CODE", word),
                self.regs.get("CDR_STATUS", "LOCK", word))

    async def integrator(self):
        word = await self.read(self.regs.addr("CDR_INTEG"))
        return word - (1 << 32) if word >> 31 else word


# =============================================================================
# Closed-loop acquisition
# =============================================================================
# Lock must leave two MSE windows (2^(MSE_WIN+4) cycles at the reset MSE_WIN
# of 6) of the cold-start budget of 20,000 cycles for the MSE to settle.
COLD_START_CYCLES = 20000
MSE_WINDOW_CYCLES = 1 << (6 + 4)
LOCK_BUDGET = COLD_START_CYCLES - 2 * MSE_WINDOW_CYCLES
LOCK_WINDOW = 2                 # CDR_LOCK1.WIN, 64-cycle windows
CDR_NOISE = 0.02                # TX units RMS, float DFE SER far below 1e-9
ALIGN_DELAY = 24                # cycles from lock to the first checked word
SETUP_CYCLES = 200
RESET_CYCLES = 3               # ADC words sampled while in reset


class Acquisition:
    """Outcome of one closed-loop run, filled by acquire()."""

    def __init__(self, ppm, start_error):
        self.ppm = ppm
        self.start_error = start_error
        self.enable_cycle = None
        self.lock_cycle = None
        self.lock_time = None
        self.lost_lock = []
        self.reversals = 0
        self.wraps = 0
        self.wraps_locked = 0
        self.phase_excursion = None
        self.slips = []
        self.errors = None
        self.align_errors = None
        self.words = 0
        self.error_words = 0
        self.integrator = None
        self.final_code = None
        self.rate = None

    def summary(self):
        return {key: value for key, value in vars(self).items()
                if isinstance(value, (int, float, type(None)))}


def unwrapped(codes):
    codes = np.asarray(codes, dtype=np.int64)
    steps = (np.diff(codes) + PI_STEPS) % PI_CODES - PI_STEPS
    return np.concatenate([[0], np.cumsum(steps)]) + codes[0], steps


async def acquire(dut, test, seed, ppm, start_error=16, check_words=1000,
                  require_lock=True, lock_window=LOCK_WINDOW):
    """Close the CDR loop at an offset and check lock, phase and PRBS.

    start_error is the distance in PI steps from code 0 to the nearest
    optimum phase at the start; a positive value puts the optimum below
    code 0, across the wrap to 127.
    """
    result = Acquisition(ppm, start_error)
    max_cycles = SETUP_CYCLES + LOCK_BUDGET + check_words + 3 * ALIGN_DELAY + 200
    bench = ChannelBench(dut, test, seed, max_cycles, noise=CDR_NOISE, ppm=ppm)
    bench.adc.phase = ((bench.pi_optimum + start_error) % PI_STEPS) / PI_STEPS
    bench.keep_rx = False
    await bench.start(RESET_CYCLES)
    regs = bench.regs

    # committed set and short lock windows
    await bench.commit_set(bench.committed_set())
    await bench.write_field("CDR_LOCK1", "WIN", lock_window, 0)
    ctrl = regs.put("CTRL", "TX_SRC", 3, 0)
    ctrl = regs.put("CTRL", "PROFILE", 1, ctrl)
    ctrl = regs.put("CTRL", "CDR_EN", 1, ctrl)
    transfer = await bench.write(regs.addr("CTRL"), ctrl)
    result.enable_cycle = transfer.access_cycle + 1

    # acquisition
    code = lock = 0
    while bench.cycle - result.enable_cycle < LOCK_BUDGET:
        transfer = await bench.wait(bench.post(regs.addr("CDR_STATUS")))
        code = regs.get("CDR_STATUS", "PI_CODE", transfer.rdata)
        lock = regs.get("CDR_STATUS", "LOCK", transfer.rdata)
        if lock:
            result.lock_cycle = transfer.setup_cycle
            result.lock_time = transfer.setup_cycle - result.enable_cycle
            break
    result.integrator = await bench.integrator()
    if result.lock_cycle is None:
        result.final_code = code
        result.rate = bench.rate()
        if require_lock:
            bench.fail(f"STATUS.CDR_LOCK within {LOCK_BUDGET} cycles of CDR_EN "
                       f"at {ppm:+g} ppm", "lock",
                       f"no lock (PI code {code}, integrator {result.integrator})")
        return bench, result

    # tracking with host words checked against the far-end stream
    bench.keep_rx = True
    check_from = bench.cycle + ALIGN_DELAY
    while bench.cycle < check_from + check_words:
        transfer = await bench.wait(bench.post(regs.addr("CDR_STATUS")))
        if not regs.get("CDR_STATUS", "LOCK", transfer.rdata):
            result.lost_lock.append(transfer.setup_cycle)
    result.final_code = bench.pi_codes[-1]
    result.rate = bench.rate()

    reference = bench.reference
    words = [entry for entry in bench.rx_words if entry[0] >= check_from]
    if not words:
        bench.fail("host receive words after lock", "valid words", "none")
    cycle, index, symbols = words[0]
    phase, _ = unwrapped(bench.pi_codes[:cycle + 1])
    centre = int(round(RESET_CYCLES * N_SYM + ppm * 1e-6 * index + phase[-1] / PI_STEPS))
    offset, count = reference.align(symbols, index, centre)
    result.align_errors = count
    if reference.offset is not None:
        for cycle, index, symbols in words:
            reference.check(symbols, index, cycle)
        result.errors = reference.errors
        result.words = reference.symbols // N_SYM
        result.error_words = reference.error_words
        result.slips = reference.slips

    # phase behaviour after lock
    phase, steps = unwrapped(bench.pi_codes)
    codes = np.asarray(bench.pi_codes)
    wrap = (np.abs(np.diff(codes)) == PI_CODES - 1)
    enabled = np.arange(1, len(codes)) > result.enable_cycle
    locked = np.arange(1, len(codes)) > result.lock_cycle
    result.wraps = int(np.count_nonzero(wrap & enabled))
    result.wraps_locked = int(np.count_nonzero(wrap & locked))
    drift = PI_STEPS * ppm * 1e-6 * N_SYM * np.arange(len(codes))
    relative = phase + drift
    after = relative[result.lock_cycle:]
    result.phase_excursion = float(np.max(np.abs(after - relative[result.lock_cycle])))
    if ppm:
        against = 1 if ppm > 0 else -1
        result.reversals = int(np.count_nonzero(steps[locked] == against))
    return bench, result


def check_locked_run(bench, result, wrap_expected):
    """Failure cases of a run that locked."""
    ppm = result.ppm
    bench.expect(result.phase_excursion < PI_STEPS / 2,
                 f"sampling phase excursion after STATUS.CDR_LOCK at cycle "
                 f"{result.lock_cycle}, {ppm:+g} ppm (PI steps, integrator "
                 f"{result.integrator} at lock)",
                 f"below {PI_STEPS // 2}", f"{result.phase_excursion:.1f}")
    bench.expect(result.errors is not None,
                 f"first host word after lock aligned to the far-end PRBS-31 "
                 f"at {ppm:+g} ppm", f"at most {WORD_ERROR_LIMIT} symbol errors",
                 result.align_errors)
    bench.expect(not result.lost_lock, f"STATUS.CDR_LOCK held after lock at {ppm:+g} ppm",
                 "no loss", f"lost at cycles {result.lost_lock[:4]}")
    bench.expect(result.reversals == 0,
                 f"PI steps against the drift after lock at {ppm:+g} ppm", 0,
                 result.reversals)
    bench.expect(not result.slips, f"cycle slips after lock at {ppm:+g} ppm", "none",
                 f"(cycle, old, new offset) {result.slips[:4]}")
    bench.expect(result.errors == 0,
                 f"PRBS-31 symbol errors in {result.words} words after lock at "
                 f"{ppm:+g} ppm", 0,
                 f"{result.errors} in {result.error_words} words")
    if wrap_expected:
        bench.expect(result.wraps_locked > 0,
                     f"PI code wraps between 127 and 0 after lock at {ppm:+g} ppm",
                     "at least one", result.wraps_locked)


# =============================================================================
# Cold start and closed-loop tracking
# =============================================================================
COLD_START_RUN = 41 * MSE_WINDOW_CYCLES     # more than twice the budget
FINAL_WINDOWS = 8                   # MSE windows that give the final value
SETTLE_DB = 0.5
CHECK_DELAY = 64                    # cycles from link-up to the checked span
POLL_REGS = ("STATUS", "MSE", "STATUS", "INT_STATUS", "STATUS", "SEQ_STATUS",
             "STATUS", "CHK_ERR_BITS")
ADC_HISTORY = 64                    # ADC words kept before a counted span


def host_bring_up_ctrl(regs, word=0):
    """CTRL word of a host bring-up: fast-acquire profile, sequencer on.

    The PRBS-31 checker enable only observes the lane.
    """
    word = regs.put("CTRL", "PROFILE", 1, word)
    word = regs.put("CTRL", "SEQ_EN", 1, word)
    word = regs.put("CTRL", "CHK_PAT", 1, word)
    return regs.put("CTRL", "CHK_EN", 1, word)


class StreamCheck:
    """Host symbols against the far-end PRBS-31, checked word by word.

    Only a short stretch of the sent stream is held, so a run of any
    length keeps a fixed footprint.
    """

    def __init__(self, tx):
        self.tx = tx
        self._chunks = 0
        self._base = 0
        self._sent = np.zeros(0, dtype=np.int64)
        self.offset = None
        self.align_count = None
        self.first = None           # (cycle, far-end index) of the first word
        self.last = None
        self.slips = []
        self.errors = 0
        self.symbols = 0
        self.error_words = []       # (cycle, errors)

    def _load(self, end):
        while self._base + len(self._sent) < end and self._chunks < len(self.tx.sent_bits):
            fresh = [bit_pairs(bits) for bits in self.tx.sent_bits[self._chunks:]]
            self._chunks = len(self.tx.sent_bits)
            self._sent = np.concatenate([self._sent] + fresh)

    def _trim(self, keep_from):
        drop = keep_from - self._base
        if drop > 16 * SLIP_SEARCH:
            self._sent = self._sent[drop:]
            self._base = keep_from

    def _search(self, symbols, index, centre, span):
        self._load(index + centre + span + len(symbols))
        return best_offset(self._sent, self._base, symbols, index, centre, span)

    def add(self, cycle, index, symbols, centre):
        """One host word; the first word aligns the stream near centre."""
        if self.offset is None:
            offset, count = self._search(symbols, index, centre, SLIP_SEARCH)
            self.align_count = count
            if offset is None or count > WORD_ERROR_LIMIT:
                return None
            self.offset = offset
            self.first = (cycle, index + offset)
        start = index + self.offset
        self._load(start + len(symbols))
        part = self._sent[start - self._base:start - self._base + len(symbols)]
        count = int(np.count_nonzero(part != symbols))
        if count > WORD_ERROR_LIMIT:
            offset, realigned = self._search(symbols, index, self.offset, REALIGN_SEARCH)
            if offset is not None and offset != self.offset and realigned <= WORD_ERROR_LIMIT:
                self.slips.append((cycle, self.offset, offset))
                self.offset = offset
                count = realigned
        self.errors += count
        self.symbols += len(symbols)
        if count:
            self.error_words.append((cycle, count))
        self.last = (cycle, index + self.offset + len(symbols))
        self._trim(index + self.offset - SLIP_SEARCH)
        return count


class LaneWatch(ChannelBench):
    """Channel bench that polls the status registers round robin.

    Every cycle it checks the PI step, and records o_link_up, the driven
    VGA and CTLE codes and the sampling phase against the far-end symbols.
    Host words after check_from are checked against the far-end stream as
    they arrive.
    """

    def __init__(self, dut, test, seed, max_cycles, mode="dfe", noise=None,
                 ppm=0.0, phase=None, follow=False, dfe_taps=1, channel=None):
        super().__init__(dut, test, seed, max_cycles, mode=mode, noise=noise,
                         ppm=ppm, phase=phase, follow=follow, dfe_taps=dfe_taps,
                         channel=channel)
        self.rotation = list(POLL_REGS)
        self.turn = 0
        self.pending = []
        self.polls = {name: [] for name in set(POLL_REGS)}
        self.link = []
        self.relative = []          # sampling phase in PI steps, per cycle
        self.codes = []             # (VGA, CTLE) driven, per cycle
        self.adc_count = 0
        self.adc_first = None       # ADC word index of adc_words[0]
        self.check_from = None
        self.stream = StreamCheck(self.tx)
        self.step_faults = []

    async def tick(self, adc=None, tx=None, reset=False, first=False):
        if self.keep_adc and self.adc_first is None and not reset:
            self.adc_first = self.adc_count
        await super().tick(adc, tx, reset, first)
        index = self.adc_count
        self.adc_count += 1
        self.relative.append(PI_STEPS * (self.adc.instants[0] - N_SYM * index))
        if reset:
            return
        self.link.append(self.link_up)
        self.codes.append((self.vga_code, self.ctle_code))
        codes = self.pi_codes
        if len(codes) > 1 and abs(code_step(codes[-1], codes[-2])) > 1:
            self.step_faults.append((self.cycle, codes[-2], codes[-1]))
            self.fail("o_pi_code step from one cycle to the next", "-1, 0 or +1",
                      f"{codes[-2]} to {codes[-1]}")
        if self.rx_words:
            if self.check_from is not None:
                for cycle, index, symbols in self.rx_words:
                    if cycle >= self.check_from:
                        self.stream.add(cycle, index, symbols,
                                        self.expected_offset(index))
            self.rx_words.clear()

    def design_trace(self):
        changes = []
        for cycle, word in self.polls["STATUS"]:
            state = self.regs.get("STATUS", "SEQ_STATE", word)
            if not changes or changes[-1][1] != state:
                changes.append((cycle, state))
        return f", polled STATUS.SEQ_STATE changes {changes[-8:]}"

    def expected_offset(self, index):
        """Far-end index minus host index from the sampling phase."""
        sample = index + RESET_CYCLES * N_SYM
        word = min(sample // N_SYM, len(self.relative) - 1)
        return int(round(RESET_CYCLES * N_SYM + self.relative[word] / PI_STEPS))

    # -------------------------------------------------------------------------
    # Polling
    # -------------------------------------------------------------------------
    async def cycle_once(self):
        if self.current is None and not self.queue and self.rotation:
            name = self.rotation[self.turn % len(self.rotation)]
            self.turn += 1
            self.pending.append((name, self.post(self.regs.addr(name))))
        await self.step()
        while self.pending and self.pending[0][1].done:
            name, transfer = self.pending.pop(0)
            self.polls[name].append((transfer.setup_cycle, transfer.rdata))

    async def run_until(self, cycle, stop=None):
        while self.cycle < cycle:
            await self.cycle_once()
            if stop is not None and stop():
                return True
        return False

    async def read_now(self, addr):
        transfer = self.post(addr)
        while not transfer.done:
            await self.cycle_once()
        return transfer.rdata

    async def live_set(self):
        base = self.regs.bank("LIVE")
        transfers = [self.post(base + 4 * index) for index in range(32)]
        while not transfers[-1].done:
            await self.cycle_once()
        return CoefSet.from_bank_words([transfer.rdata for transfer in transfers])

    def field_series(self, reg, name):
        return [(cycle, self.regs.get(reg, name, word)) for cycle, word in self.polls[reg]]

    def first_of_final_run(self, reg, name, value=1):
        """Setup cycle of the first poll of the last run of equal reads."""
        series = self.field_series(reg, name)
        if not series or series[-1][1] != value:
            return None
        start = series[-1][0]
        for cycle, seen in reversed(series):
            if seen != value:
                break
            start = cycle
        return start

    def link_rises(self):
        link = np.asarray(self.link)
        return [int(c) for c in np.flatnonzero((link[1:] == 1) & (link[:-1] == 0)) + 1] \
            + ([0] if len(link) and link[0] else [])

    # -------------------------------------------------------------------------
    # MSE windows
    # -------------------------------------------------------------------------
    def mse_windows(self, window=MSE_WINDOW_CYCLES):
        """(report cycle, MSE) of every closed window seen in the polls.

        The first window is reported at the first nonzero read, and the
        others follow at the window period, each taken from the last read
        before the middle of its period.
        """
        reads = self.polls["MSE"]
        first = next((cycle for cycle, value in reads if value), None)
        if first is None:
            return []
        out = []
        number = 0
        position = 0
        while True:
            report = first + number * window
            middle = report + window // 2
            if middle > reads[-1][0]:
                break
            while position + 1 < len(reads) and reads[position + 1][0] <= middle:
                position += 1
            out.append((report, reads[position][1]))
            number += 1
        return out


def settling(windows, final_windows=FINAL_WINDOWS, band_db=SETTLE_DB):
    """Final MSE and the first cycle from which every window is in band.

    The final value is the mean of the last final_windows windows. The
    settle cycle is the report cycle of the first window of the longest
    in-band tail, so from it on the MSE register reads only in-band values.
    """
    values = np.array([value for _, value in windows], dtype=float)
    if len(values) < 2 * final_windows:
        return None, None, []
    final = float(np.mean(values[-final_windows:]))
    with np.errstate(divide="ignore"):
        offset_db = 10 * np.log10(np.maximum(values, 1e-9) / final)
    inside = np.abs(offset_db) <= band_db
    settle = None
    for number in range(len(values) - 1, -1, -1):
        if not inside[number]:
            break
        settle = windows[number][0]
    return final, settle, [round(float(value), 2) for value in offset_db]


# =============================================================================
# Double-precision receiver on the lane's own samples
# =============================================================================
def model_errors(bench, mode, first, last, dfe_taps=1):
    """Symbol errors of the double-precision receiver on the kept ADC words.

    first and last bound the far-end symbols that the host words covered.
    In DFE mode the receiver is solved with dfe_taps DFE taps.
    The receiver is solved at the lane's CTLE code, its most common VGA
    code and its mean sampling phase, and every word is scaled back to that
    VGA code, so the receiver sees the lane's samples at one gain.
    """
    delay = bench.adc.delay
    words = np.asarray(bench.adc_words, dtype=float)
    first_word = bench.adc_first
    indices = np.arange(first_word, first_word + len(words))
    driven = [bench.codes[max(0, index - RESET_CYCLES - delay)] for index in indices]
    vga = np.array([code[0] for code in driven])
    ctle_codes = sorted({code[1] for code in driven})
    values, counts = np.unique(vga, return_counts=True)
    reference_vga = int(values[np.argmax(counts)])
    gain = np.array([bench.channel.vga_gain(reference_vga) / bench.channel.vga_gain(int(v))
                     for v in vga])
    samples = (words * gain[:, None]).reshape(-1)

    relative = np.asarray(bench.relative)[indices] / PI_STEPS
    whole = int(np.floor(np.median(relative)))
    phase = float(np.mean(relative - whole))
    setting = best_setting(bench.channel, ctle_codes[-1], reference_vga,
                           phases=[phase % 1.0],
                           dfe_taps=dfe_taps if mode == "dfe" else 1)
    receiver = FloatRx(setting)
    decisions = (receiver.detect_dfe(samples) if mode == "dfe"
                 else receiver.detect_mlse(samples))

    # decision n estimates the far-end symbol of ADC sample n plus a shift
    line = bench.tx.symbol_log().astype(np.int64)
    base = first_word * N_SYM
    probe = first - base
    best = None
    for shift in range(whole - 4, whole + 5):
        start = probe - shift
        if start < 0 or start + 4 * N_SYM > len(decisions):
            continue
        count = int(np.count_nonzero(decisions[start:start + 4 * N_SYM]
                                     != line[first:first + 4 * N_SYM]))
        if best is None or count < best[1]:
            best = (shift, count)
    if best is None or best[1] > WORD_ERROR_LIMIT:
        return None, {"phase": phase, "vga": reference_vga, "align": best}
    start = probe - best[0]
    span = decisions[start:start + last - first]
    errors = int(np.count_nonzero(span != line[first:last]))
    info = {"phase_ui": round(phase + whole, 4), "vga": reference_vga,
            "vga_codes": [int(v) for v in values], "ctle": ctle_codes,
            "main": int(setting["main"]), "snr_db": round(float(setting["snr_db"]), 2),
            "dfe_taps": int(setting["dfe_taps"]), "symbols": len(span)}
    return errors, info


def record_with_model(bench, result, mode, results, name, dfe_taps=1):
    """Model errors and SER ratio over the checked span, then the record."""
    stream = bench.stream
    if result.errors is not None and stream.first is not None:
        errors, info = model_errors(bench, mode, stream.first[1], stream.last[1],
                                    dfe_taps)
        result.model_errors = errors
        result.model = str(info)
        if errors:
            result.ratio = round(result.errors / errors, 3)
    summary = result.summary()
    record(results, name, summary)
    bench.dut._log.info(f"{name}: {summary}")


# =============================================================================
# Cold-start run
# =============================================================================
class ColdStart:
    """Figures of one cold start, filled by cold_start_run()."""

    def __init__(self, ppm, noise, phase):
        self.ppm = ppm
        self.noise = noise
        self.start_phase = phase
        self.lock_first = None
        self.lock_cycle = None
        self.link_cycle = None
        self.link_rises = 0
        self.link_fall = None
        self.check_from = None
        self.settle_cycle = None
        self.final_mse = None
        self.windows = 0
        self.diverged = False
        self.rollbacks = None
        self.fallbacks = None
        self.timeouts = None
        self.chk_lock_cycle = None
        self.chk_lol = False
        self.chk_err_bits = None
        self.errors = None
        self.symbols = 0
        self.error_words = 0
        self.slips = 0
        self.model_errors = None
        self.ratio = None
        self.wraps_up = 0
        self.wraps_down = 0
        self.reversals = 0
        self.cycles = 0
        self.rate = None
        self.wall_seconds = None

    def summary(self):
        return {key: value for key, value in vars(self).items()
                if isinstance(value, (int, float, bool, str, type(None)))}


def new_watch(dut, test, seed, ppm, noise=None, mode="dfe", max_cycles=None,
              phase=None, follow=False, dfe_taps=1, channel=None):
    """LaneWatch at an offset, with a start phase drawn from the seed.

    dfe_taps selects the operating point's noise as in operating_point(),
    and a given channel brings its own noise.
    """
    rng = np.random.default_rng(seed + 0x3C)
    start = float(rng.uniform(0.0, 1.0)) if phase is None else phase
    bench = LaneWatch(dut, test, seed, max_cycles or COLD_START_RUN + 4000,
                      mode=mode, noise=noise, ppm=ppm, phase=start,
                      follow=follow, dfe_taps=dfe_taps, channel=channel)
    return bench, ColdStart(ppm, bench.channel.noise_rms, start)


async def bring_up(bench, main_en=False, free_h2=False):
    """Reset, then the host bring-up write of the long-reach class.

    main_en adds ADAPT_CTRL.MAIN_EN before it, so that every coefficient
    that may adapt does. free_h2 clears ADAPT_FREEZE.H2 before it and keeps
    the other bits, so that h2 adapts from the start whatever the reset
    value of the bit.
    """
    regs = bench.regs
    await bench.start(RESET_CYCLES)
    if main_en:
        word = await bench.read(regs.addr("ADAPT_CTRL"))
        await bench.write(regs.addr("ADAPT_CTRL"), regs.put("ADAPT_CTRL", "MAIN_EN", 1, word))
    if free_h2:
        word = await bench.read(regs.addr("ADAPT_FREEZE"))
        await bench.write(regs.addr("ADAPT_FREEZE"), regs.put("ADAPT_FREEZE", "H2", 0, word))
    await bench.write(regs.addr("CTRL"), host_bring_up_ctrl(regs))


async def watch_until(bench, result, end, keep_adc=False, stop=None,
                      check_delay=CHECK_DELAY):
    """Run to cycle end or until stop() holds.

    The checked span starts check_delay cycles after link-up, or at
    result.check_from where the test sets it.
    """
    regs = bench.regs
    while bench.cycle < end:
        await bench.cycle_once()
        if result.link_cycle is None and bench.link and bench.link[-1]:
            result.link_cycle = bench.cycle
            if check_delay is not None and result.check_from is None:
                result.check_from = bench.cycle + check_delay
        if (result.check_from is not None and bench.check_from is None
                and bench.cycle >= result.check_from - ADC_HISTORY):
            bench.keep_adc = keep_adc
            if bench.cycle >= result.check_from:
                bench.check_from = bench.cycle
                result.check_from = bench.cycle
                # checker events of the acquisition are cleared once
                bench.post(regs.addr("INT_STATUS"), regs.mask("INT_STATUS", "CHK_LOL"))
                result.chk_err_bits = await bench.read_now(regs.addr("CHK_ERR_BITS"))
        if stop is not None and stop():
            return True
    return False


def finish_figures(bench, result):
    """Lock, settling, link, guard, checker and phase figures of a run."""
    regs = bench.regs
    result.cycles = bench.cycle
    result.rate = round(bench.rate(), 1)
    if bench.follow:
        result.model_words = bench.model_words
        bench.expect(bench.model_words > 0, "host words compared with the closed "
                     "lane model", "at least one", 0)
    result.wall_seconds = round(time.monotonic() - bench.wall_start, 1)
    locks = bench.field_series("STATUS", "CDR_LOCK")
    result.lock_first = next((cycle for cycle, value in locks if value), None)
    result.lock_cycle = bench.first_of_final_run("STATUS", "CDR_LOCK")
    rises = bench.link_rises()
    result.link_rises = len(rises)
    link = np.asarray(bench.link)
    falls = np.flatnonzero((link[1:] == 0) & (link[:-1] == 1)) + 1
    result.link_fall = int(falls[0]) if len(falls) else None

    windows = bench.mse_windows()
    result.windows = len(windows)
    result.final_mse, result.settle_cycle, offsets = settling(windows)
    result.mse_offsets_db = offsets
    result.mse_windows = str(windows[:48])

    states = []
    for cycle, state in bench.field_series("STATUS", "SEQ_STATE"):
        if not states or states[-1][1] != state:
            states.append((cycle, state))
    result.states = str(states[:40])
    vga = []
    for cycle, (code, _) in enumerate(bench.codes):
        if not vga or vga[-1][1] != code:
            vga.append((cycle, code))
    result.vga_codes = str(vga[:60])

    diverged = [cycle for cycle, value in bench.field_series("STATUS", "DIVERGED") if value]
    diverge_events = [cycle for cycle, value in bench.field_series("INT_STATUS", "DIVERGE")
                      if value]
    result.diverged = bool(diverged or diverge_events)
    result.diverge_cycles = str(sorted(set(diverged[:1] + diverge_events[:1])))
    seq = bench.polls["SEQ_STATUS"]
    if seq:
        last = seq[-1][1]
        result.rollbacks = regs.get("SEQ_STATUS", "ROLLBACKS", last)
        result.fallbacks = regs.get("SEQ_STATUS", "FALLBACKS", last)
        result.timeouts = regs.get("SEQ_STATUS", "TIMEOUTS", last)

    if result.check_from is not None:
        after = result.check_from + 8
        lol = [cycle for cycle, value in bench.field_series("INT_STATUS", "CHK_LOL")
               if value and cycle > after]
        result.chk_lol = bool(lol)
        result.chk_lock_cycle = bench.first_of_final_run("STATUS", "CHK_LOCK")
        bits = [value for cycle, value in bench.polls["CHK_ERR_BITS"] if cycle > after]
        if bits and result.chk_err_bits is not None:
            result.chk_err_bits = bits[-1] - result.chk_err_bits
    stream = bench.stream
    if stream.offset is not None:
        result.errors = stream.errors
        result.symbols = stream.symbols
        result.error_words = len(stream.error_words)
        result.slips = len(stream.slips)

    codes = np.asarray(bench.pi_codes)
    steps = (np.diff(codes) + PI_STEPS) % PI_CODES - PI_STEPS
    wrap_up = (codes[:-1] == PI_CODES - 1) & (codes[1:] == 0)
    wrap_down = (codes[:-1] == 0) & (codes[1:] == PI_CODES - 1)
    since = np.arange(1, len(codes)) > (result.check_from or len(codes))
    result.wraps_up = int(np.count_nonzero(wrap_up & since))
    result.wraps_down = int(np.count_nonzero(wrap_down & since))
    if result.ppm:
        against = 1 if result.ppm > 0 else -1
        result.reversals = int(np.count_nonzero((steps == against) & since))
    return windows


def cold_start_failures(result, budget=COLD_START_CYCLES, settle_budget=None,
                        link_budget=None):
    """Failure lines of the cold-start criteria.

    The MSE settles within settle_budget, by default the lock budget, and
    link-up has a bound only where link_budget is given.
    """
    failures = []
    settle_budget = budget if settle_budget is None else settle_budget
    if result.lock_cycle is None or result.lock_cycle > budget:
        failures.append(f"STATUS.CDR_LOCK set from a cycle within {budget} cycles of "
                        f"reset and held to the end: lock of the final run from "
                        f"{result.lock_cycle}, first lock {result.lock_first}")
    if result.settle_cycle is None or result.settle_cycle > settle_budget:
        failures.append(f"MSE windows within {SETTLE_DB} dB of the final "
                        f"{result.final_mse} from a cycle within {settle_budget}: "
                        f"settled from {result.settle_cycle} (window offsets in dB "
                        f"{getattr(result, 'mse_offsets_db', [])[:24]})")
    if result.link_cycle is None or result.link_rises != 1 or result.link_fall is not None:
        failures.append(f"o_link_up rises once and stays high: link-up at "
                        f"{result.link_cycle}, {result.link_rises} rises, first fall "
                        f"at {result.link_fall}")
    elif link_budget is not None and result.link_cycle > link_budget:
        failures.append(f"o_link_up high from a cycle within {link_budget} cycles "
                        f"of reset: link-up at {result.link_cycle}")
    if result.diverged:
        failures.append(f"divergence guard quiet (STATUS.DIVERGED, INT_STATUS.DIVERGE): "
                        f"set at {result.diverge_cycles}")
    return failures


def checker_failures(result, literal):
    """Failure lines of the PRBS checks over the checked span."""
    failures = []
    if result.check_from is None:
        return failures
    if result.chk_lock_cycle is None or result.chk_lock_cycle > result.check_from + 64:
        failures.append(f"STATUS.CHK_LOCK held from cycle {result.check_from + 64}: "
                        f"held from {result.chk_lock_cycle}")
    if result.chk_lol:
        failures.append("INT_STATUS.CHK_LOL clear after link-up: set")
    if result.errors is None:
        failures.append("host words after link-up aligned to the far-end PRBS-31: "
                        "no alignment")
    if result.slips:
        failures.append(f"no cycle slip: {result.slips} slips")
    if literal and (result.errors or result.chk_err_bits):
        failures.append(f"no PRBS error after link-up: {result.errors} symbol errors in "
                        f"{result.error_words} of {result.symbols // N_SYM} words, "
                        f"CHK_ERR_BITS rose by {result.chk_err_bits}")
    return failures


# =============================================================================
# Sequencer on the channel
# =============================================================================
# FFE tap 0 of the bank_t layout of the package, from the LSB: above the
# CTLE (4), VGA (6), four levels (40), a (8), h2 (10) and h1 (10)
BANK_FFE = 4 + 6 + 4 * 10 + 8 + 10 + 10
BANK_TAP_BITS = 10
CLEAN_WORDS = 256           # error-free words that mark a recovered lane
LOST_WORDS = 8              # bad words in a row before a wide search
ALIGN_SPAN = 4096           # symbols either side of a wide search
ALIGN_CENTRE = -2560        # receive latency of 16 cycles, in symbols
SEARCH_EVERY = 16           # words between wide searches while unaligned
POLL_EVERY = 32             # cycles between background SEQ_STATUS polls


class RecoveryStream:
    """Host words against the far-end stream, checked as they arrive.

    The far-end symbols are kept only as far back as a search can reach, so
    long runs stay small. check() returns the symbol errors of a word, or
    None for a word that could not be aligned.
    """

    def __init__(self, tx, centre):
        self.tx = tx
        self.base = 0
        self.sent = np.zeros(0, dtype=np.int64)
        self.offset = None
        self.centre = centre
        self.bad_run = 0
        self.since_search = SEARCH_EVERY
        self.slips = []

    def pull(self):
        if self.tx.sent_bits:
            fresh = [bit_pairs(bits) for bits in self.tx.sent_bits]
            self.tx.sent_bits.clear()
            self.tx.sent_symbols.clear()
            self.sent = np.concatenate([self.sent] + fresh)

    def trim(self, keep_from):
        drop = keep_from - self.base
        if drop > 2 * ALIGN_SPAN:
            self.sent = self.sent[drop:]
            self.base += drop

    def count(self, symbols, start):
        local = start - self.base
        if local < 0 or local + len(symbols) > len(self.sent):
            return None
        return int(np.count_nonzero(self.sent[local:local + len(symbols)] != symbols))

    def search(self, symbols, index, centre, span):
        return best_offset(self.sent, self.base, symbols, index, centre, span)

    def check(self, cycle, index, symbols):
        self.pull()
        count = None
        if self.offset is not None:
            count = self.count(symbols, index + self.offset)
            if count is not None and count > WORD_ERROR_LIMIT:
                offset, realigned = self.search(symbols, index, self.offset,
                                                REALIGN_SEARCH)
                if offset is not None and realigned <= WORD_ERROR_LIMIT:
                    self.slips.append((cycle, self.offset, offset))
                    self.offset = offset
                    count = realigned
            self.bad_run = self.bad_run + 1 if (count is None
                                                or count > WORD_ERROR_LIMIT) else 0
            if self.bad_run >= LOST_WORDS:
                self.centre = self.offset
                self.offset = None
                count = None
        else:
            self.since_search += 1
            if self.since_search >= SEARCH_EVERY:
                self.since_search = 0
                offset, found = self.search(symbols, index, self.centre,
                                            ALIGN_SPAN)
                if offset is not None and found <= WORD_ERROR_LIMIT:
                    self.offset = offset
                    self.bad_run = 0
                    count = found
        reach = (self.offset if self.offset is not None else self.centre)
        self.trim(index + reach - 2 * ALIGN_SPAN)
        return count


class SequencerBench(ChannelBench):
    """Channel bench with the sequencer, faults at the ADC and on the banks.

    Every cycle it checks the host word against the far-end stream, samples
    o_link_up and applies the fault actions scheduled for that cycle. A
    background poll of SEQ_STATUS runs whenever the APB is idle. Its records
    count in bench time, which runs on through resets.
    """

    def __init__(self, dut, test, seed, max_cycles, ppm=0.0, start_error=16,
                 noise=CDR_NOISE, follow=False, mode="dfe"):
        super().__init__(dut, test, seed, max_cycles, mode=mode, noise=noise,
                         ppm=ppm, follow=follow)
        self.adc.phase = ((self.pi_optimum + start_error) % PI_STEPS) / PI_STEPS
        self.keep_rx = True
        self.stream = RecoveryStream(self.tx, ALIGN_CENTRE)
        self.stream_bad = 0
        self.good_run = 0
        self.good_start = None
        self.link_now = 0
        self.link_rises = []
        self.forces = {}
        self.live_handle = None
        self.polling = True
        self.polls = []
        self.samples = []
        self.search_now = None
        self.adc_step = self.adc.step
        self.adc.step = self.step_with_faults

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    def step_with_faults(self, *codes):
        # runs after the falling edge, where the design may be written
        for action in list(self.forces.values()):
            action(self)
        return self.adc_step(*codes)

    async def tick(self, adc=None, tx=None, reset=False, first=False):
        await super().tick(adc=adc, tx=tx, reset=reset, first=first)
        if reset:
            return
        link = self.link_up
        if link and not self.link_now:
            self.link_rises.append(self.time)
        self.link_now = link
        count = None
        while self.rx_words:
            _, _, symbols = self.rx_words.pop(0)
            # index by time, so a reset or a seam does not move the alignment
            count = self.stream.check(self.time, self.time * N_SYM, symbols)
        if count != 0:
            self.stream_bad += 1
        if link and count == 0:
            if self.good_run == 0:
                self.good_start = self.time
            self.good_run += 1
        else:
            self.good_run = 0
        self.collect_polls()
        if (self.polling and self.current is None and not self.queue
                and self.cycle % POLL_EVERY == 0):
            self.polls.append(self.post(self.regs.addr("SEQ_STATUS")))

    def design_trace(self):
        return f", polled SEQ_STATUS changes {self.state_trace()[-8:]}"

    def collect_polls(self):
        regs = self.regs
        while self.polls and self.polls[0].done:
            word = self.polls.pop(0).rdata
            self.search_now = regs.get("SEQ_STATUS", "SEARCH", word)
            self.samples.append((self.time,
                                 regs.get("SEQ_STATUS", "STATE", word),
                                 regs.get("SEQ_STATUS", "ROLLBACKS", word),
                                 regs.get("SEQ_STATUS", "FALLBACKS", word),
                                 regs.get("SEQ_STATUS", "TIMEOUTS", word)))

    # -------------------------------------------------------------------------
    # Register shorthands
    # -------------------------------------------------------------------------
    async def seq_status(self):
        regs = self.regs
        word = await self.read(regs.addr("SEQ_STATUS"))
        return {name: regs.get("SEQ_STATUS", name, word)
                for name in ("STATE", "ROLLBACKS", "FALLBACKS", "TIMEOUTS")}

    def state_at(self, when):
        """Last polled state at or before a time."""
        state = None
        for sample in self.samples:
            if sample[0] > when:
                break
            state = sample[1]
        return state

    def state_trace(self, since=0):
        trace = []
        last = None
        for sample in self.samples:
            if sample[0] >= since and sample[1] != last:
                trace.append((sample[0], sample[1]))
                last = sample[1]
        return trace[-40:]

    async def wait_for(self, condition, limit):
        """Run until condition(self) holds; returns the time or None."""
        end = self.time + limit
        while self.time < end:
            await self.step()
            if condition(self):
                return self.time
        return None

    async def wait_state(self, codes, limit):
        """Run until a poll shows one of codes; returns the poll cycle."""
        seen = len(self.samples)

        def reached(bench):
            nonlocal seen
            found = any(sample[1] in codes for sample in bench.samples[seen:])
            seen = len(bench.samples)
            return found

        return await self.wait_for(reached, limit)

    # -------------------------------------------------------------------------
    # Live bank, read by the forced tap divergence
    # -------------------------------------------------------------------------
    def find_live(self, path):
        handle = self.dut
        for name in path.split("."):
            handle = getattr(handle, name)
        self.live_handle = handle


async def sequencer_start(bench, mse_limit, max_rollback=4, extra=None,
                          reset=True, lock_window=LOCK_WINDOW):
    """Cold start: committed reference set, fast profile, sequencer on.

    Every other field keeps its reset value unless extra writes it, and
    CDR_LOCK1.WIN keeps it with lock_window None.
    """
    regs = bench.regs
    if reset:
        await bench.start(RESET_CYCLES)
    await bench.commit_set(bench.committed_set())
    if lock_window is not None:
        await bench.write_field("CDR_LOCK1", "WIN", lock_window, 0)
    guard = regs.put("GUARD", "MSE_LIMIT", mse_limit)
    guard = regs.put("GUARD", "MIN_SPACING", 32, guard)
    await bench.write(regs.addr("GUARD"), guard)
    await bench.write(regs.addr("SEQ_CTRL"), max_rollback)
    for addr, word in (extra or []):
        await bench.write(addr, word)
    await bench.write(regs.addr("INT_STATUS"), 0xFFFFFFFF)
    ctrl = regs.put("CTRL", "TX_SRC", 3, 0)
    ctrl = regs.put("CTRL", "CHK_PAT", 1, ctrl)
    ctrl = regs.put("CTRL", "CHK_EN", 1, ctrl)
    ctrl = regs.put("CTRL", "PROFILE", 1, ctrl)
    ctrl = regs.put("CTRL", "SEQ_EN", 1, ctrl)
    transfer = await bench.write(regs.addr("CTRL"), ctrl)
    return transfer.access_cycle + 1
