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
from nt_fartx import FarTx
from nt_floatrx import operating_point, quantize
from nt_ref import MODE_DFE, MODE_MLSE, N_SYM, CoefSet, unpack_bits
from nt_tb import Bench, pack_samples, uint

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
                   vga=vga, ctle=ctle)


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
        """Offset with the fewest mismatches near centre, and its count."""
        sent = self.sent(index + centre + span + len(symbols))
        low = max(-index, centre - span)
        high = min(len(sent) - len(symbols) - index, centre + span)
        if high < low:
            return None, len(symbols)
        starts = np.arange(low, high + 1) + index
        window = np.lib.stride_tricks.sliding_window_view(sent, len(symbols))
        counts = np.count_nonzero(window[starts] != symbols[None, :], axis=1)
        best = int(np.argmin(counts))
        return int(low + best), int(counts[best])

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
    on o_pi_code, o_vga_code and o_ctle_code. The lane model scoreboard of
    the shared bench is not run, because the loops are closed.
    """

    def __init__(self, dut, test, seed, max_cycles, mode="dfe", noise=None,
                 ppm=0.0, phase=None, fixed_pi=None):
        super().__init__(dut, test, seed, max_cycles)
        self.channel, self.setting, self.pi_optimum = operating_point(mode, noise)
        self.quantized = quantize(self.setting)
        self.mode = mode
        self.tx = FarTx(source="prbs31", seed=seed)
        self.phase = self.pi_optimum / PI_STEPS if phase is None else phase
        self.fixed_pi = fixed_pi
        self.adc = Adc(self.channel, self.tx, ppm=ppm, phase=self.phase,
                       pi_code=0, vga_code=32, ctle_code=0, seed=seed + 1)
        self.reference = PrbsReference(self.tx)

        self.pi_codes = []
        self.adc_words = []
        self.rx_words = []          # (cycle, host symbol index, symbols)
        self.rx_count = 0
        self.keep_adc = False
        self.keep_rx = True
        self.wall_start = None
        self.sim_cycles = 0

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
        dut = self.dut

        await FallingEdge(dut.i_clk)
        pi_code = uint(dut.o_pi_code)
        drive_pi = pi_code if self.fixed_pi is None else self.fixed_pi
        word = self.adc.step(drive_pi, uint(dut.o_vga_code), uint(dut.o_ctle_code))
        dut.i_rst_n.value = int(not reset)
        dut.i_adc_data.value = pack_samples(word)
        dut.i_tx_valid.value = 0
        dut.i_tx_data.value = 0
        if reset:
            self.drive_apb_idle()
        else:
            self.drive_apb()
        await ReadOnly()
        self.sim_cycles += 1
        if reset:
            return

        self.pi_codes.append(pi_code)
        if self.keep_adc:
            self.adc_words.append(word)
        transfer = self.sample_apb()
        if transfer is not None:
            self.apply_write(transfer)
        if uint(dut.o_rx_valid):
            if self.keep_rx:
                symbols = bit_pairs(unpack_bits(uint(dut.o_rx_data)))
                self.rx_words.append((self.cycle, self.rx_count, symbols))
            self.rx_count += N_SYM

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
# Sequencer on the channel
# =============================================================================
# FFE tap 0 of the bank_t layout of the package, from the LSB
BANK_FFE = 68
BANK_TAP_BITS = 10
CLEAN_WORDS = 256           # error-free words that mark a recovered lane
LOST_WORDS = 8              # bad words in a row before a wide search
ALIGN_SPAN = 4096           # symbols either side of a wide search
ALIGN_CENTRE = -2560        # receive latency of 16 cycles, in symbols
SEARCH_EVERY = 16           # words between wide searches while unaligned
POLL_EVERY = 32             # cycles between background SEQ_STATUS polls


class StreamCheck:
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
        low = max(self.base - index, centre - span)
        high = min(self.base + len(self.sent) - len(symbols) - index, centre + span)
        if high < low:
            return None, len(symbols)
        window = np.lib.stride_tricks.sliding_window_view(self.sent, len(symbols))
        starts = np.arange(low, high + 1) + index - self.base
        counts = np.count_nonzero(window[starts] != symbols[None, :], axis=1)
        best = int(np.argmin(counts))
        return int(low + best), int(counts[best])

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
                 noise=CDR_NOISE):
        super().__init__(dut, test, seed, max_cycles, noise=noise, ppm=ppm)
        self.adc.phase = ((self.pi_optimum + start_error) % PI_STEPS) / PI_STEPS
        self.keep_rx = True
        self.stream = StreamCheck(self.tx, ALIGN_CENTRE)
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
        link = uint(self.dut.o_link_up)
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

    def collect_polls(self):
        regs = self.regs
        while self.polls and self.polls[0].done:
            word = self.polls.pop(0).rdata
            self.samples.append((self.time,
                                 regs.get("SEQ_STATUS", "STATE", word),
                                 regs.get("SEQ_STATUS", "ROLLBACKS", word),
                                 regs.get("SEQ_STATUS", "FALLBACKS", word),
                                 regs.get("SEQ_STATUS", "TIMEOUTS", word)))

    # -------------------------------------------------------------------------
    # Register shorthands
    # -------------------------------------------------------------------------
    async def read_bank(self, bank):
        base = self.regs.bank(bank)
        transfers = [self.post(base + 4 * index) for index in range(32)]
        for transfer in transfers:
            await self.wait(transfer)
        return [transfer.rdata for transfer in transfers]

    async def seq_status(self):
        regs = self.regs
        word = await self.read(regs.addr("SEQ_STATUS"))
        return {name: regs.get("SEQ_STATUS", name, word)
                for name in ("STATE", "ROLLBACKS", "FALLBACKS", "TIMEOUTS")}

    async def command(self, name):
        return await self.write(self.regs.addr("CMD"),
                                self.regs.const(f"CMD_{name}_MASK"))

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
    # Live bank upset from outside
    # -------------------------------------------------------------------------
    def find_live(self, path):
        handle = self.dut
        for name in path.split("."):
            handle = getattr(handle, name)
        self.live_handle = handle

    def upset_tap(self, field_low, width, value):
        """Deposit one field of the live bank register, as a state upset."""
        handle = self.live_handle
        word = handle.value.to_unsigned()
        mask = ((1 << width) - 1) << field_low
        word = (word & ~mask) | ((value & ((1 << width) - 1)) << field_low)
        handle.value = word


async def sequencer_start(bench, mse_limit, max_rollback=4, extra=None,
                          reset=True):
    """Cold start: committed reference set, fast profile, sequencer on.

    Every other field keeps its reset value unless extra writes it.
    """
    regs = bench.regs
    if reset:
        await bench.start(RESET_CYCLES)
    await bench.commit_set(bench.committed_set())
    await bench.write_field("CDR_LOCK1", "WIN", LOCK_WINDOW, 0)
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
