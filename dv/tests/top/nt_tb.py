# =============================================================================
# nt_tb.py : shared top-level testbench helpers
# =============================================================================

import os
from collections import deque
from dataclasses import dataclass, field

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly

import nt_ref
from nt_ref import (COMMIT_DELAY, DFE_DEPTH, LOOPBACK_SET, N_SLICE, RESET_SET,
                    Banks, Ctrl, Lane, pack, pack_bits, unpack, unpack_bits)
from nt_ref_slice import SliceControl, SliceWrite, slice_window
from nt_regmap import PROFILE_RESET, RegMap, mapped_addresses, register_table

# =============================================================================
# Constants
# =============================================================================
# Port word of the build (N_SYM of nt_top, NT_N_SYM of the models). An R106
# word is its lower half, and N_SYM names that word, as the tests of one rate
# use it.
PORT_SYM = nt_ref.N_SYM
N_SYM = PORT_SYM // 2
N_BITS = 2 * N_SYM
RATE_R106 = 0
RATE_R212 = 1
RATE_NAMES = ("R106", "R212")

# Fill of the inactive upper half of i_adc_data and i_tx_data in R106:
# random (default) or zero
IDLE_FILL = os.environ.get("NT_IDLE_FILL", "random")
IDLE_WORDS = 16

# Rate change: DRAIN holds the transmit latency, then RESTART
TX_LATENCY = nt_ref.LAT_TX
RESTART_CYCLES = 2

CLOCK_NS = 4
TX_TO_RX = 4            # receive word w carries tx_words[w - TX_TO_RX]
FIR_RESET = 0x00001500
VGA_RESET = RESET_SET.vga
CTLE_RESET = RESET_SET.ctle

REGS = RegMap()
TABLE = {register.addr: register for register in register_table(REGS)}
MAPPED = mapped_addresses(REGS)
CLOCK_TASK = {}
APB_INPUTS = ("i_psel", "i_penable", "i_pwrite", "i_paddr", "i_pwdata",
              "i_pstrb", "i_pprot")


class CaseFailure(AssertionError):
    pass


# =============================================================================
# Word packing
# =============================================================================
def pack_samples(samples):
    raw = (np.asarray(samples, dtype=np.int64) & 0xFF).astype(np.uint8)
    return int.from_bytes(raw.tobytes(), "little")


def uint(handle):
    """Value of a port as an unsigned integer, one bit or many."""
    # The binary string read skips the LogicArray object, which costs more
    # than the read itself on the wide ports. An X or Z falls back to the
    # LogicArray conversion, which raises as before.
    try:
        return int(handle._handle.get_signal_val_binstr(), 2)
    except (AttributeError, ValueError):
        pass
    value = handle.value
    if hasattr(value, "to_unsigned"):
        return value.to_unsigned()
    return int(value)


DAC_SHIFTS = np.arange(7, dtype=np.int64)


def pack_dac(values):
    """DAC word of 7-bit codes, symbol 0 in the least significant bits."""
    bits = (np.asarray(values, dtype=np.int64)[:, None] >> DAC_SHIFTS) & 1
    return int.from_bytes(np.packbits(bits.astype(np.uint8).ravel(),
                                      bitorder="little").tobytes(), "little")


def rx_symbols(word, count=N_SYM):
    """Gray-coded bit pairs of the lower count symbols of a host word,
    symbol i = bits 2i+1:2i; by default those of an R106 word."""
    bits = unpack_bits(word & ((1 << 2 * count) - 1), 2 * count)
    return 2 * bits[1::2].astype(np.int64) + bits[0::2]


def active_symbols(rate):
    return PORT_SYM if rate == RATE_R212 else PORT_SYM // 2


def new_lane(rate=RATE_R106, **kwargs):
    """Lane model of a rate on the port word of the build."""
    return Lane(rate=rate, n_sym=PORT_SYM, **kwargs)


def adc_size(rate=RATE_R106):
    """Arguments that size an ADC model to the active word of the build."""
    return {"rate": rate, "syms": active_symbols(rate)}


class IdleFill:
    """Upper halves of the input ports in R106, drawn once per bench."""

    def __init__(self, seed):
        rng = np.random.default_rng(seed)
        half = PORT_SYM // 2
        zero = IDLE_FILL == "zero"
        self.adc = [0 if zero else int.from_bytes(
            rng.integers(0, 256, half, dtype=np.uint8).tobytes(), "little") << (8 * half)
            for _ in range(IDLE_WORDS)]
        self.tx = [0 if zero else int.from_bytes(
            rng.integers(0, 256, PORT_SYM // 8, dtype=np.uint8).tobytes(),
            "little") << PORT_SYM for _ in range(IDLE_WORDS)]


def strobe_mask(strobe):
    return sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)


def merge(old, data, strobe, mask=0xFFFFFFFF):
    lanes = strobe_mask(strobe)
    return ((old & ~lanes) | (data & lanes)) & mask


def expect_error(addr, write):
    """PSLVERR of an access by the register map."""
    if addr & 3 or addr not in MAPPED:
        return 1
    register = TABLE.get(addr)
    return int(bool(write and register is not None and register.access == "RO"))


# =============================================================================
# APB transfer
# =============================================================================
@dataclass
class Transfer:
    addr: int
    write: bool
    data: int = 0
    strobe: int = 0xF
    prot: int = 0
    phase: str = "queued"
    rdata: int = None
    error: int = None
    setup_cycle: int = None
    access_cycle: int = None

    @property
    def done(self):
        return self.phase == "done"


@dataclass
class RateChange:
    """One rate change by bench cycles, s + 1 to s + 5 of the Lane Interface
    Specification (section Rate change): DRAIN from start = s + 1, the lane
    reset in restart = s + 4, and the last RESTART cycle first = s + 5, which
    is cycle 0 of the lane in the new rate."""
    old: int
    start: int
    new: int = None
    held_commits: list = field(default_factory=list)

    @property
    def restart(self):
        return self.start + TX_LATENCY

    @property
    def first(self):
        return self.restart + RESTART_CYCLES - 1

    def phase(self, cycle):
        if cycle < self.start or cycle > self.first:
            return None
        if cycle < self.restart:
            return "drain"
        return "first" if cycle == self.first else "restart"


@dataclass
class Observation:
    time: int
    cycle: int
    rx_valid: int
    rx_data: int
    irq: int = 0
    model: object = field(repr=False, default=None)


# =============================================================================
# Bench
# =============================================================================
class Bench:
    """Clock, reset, APB master and a model scoreboard for nt_top.

    self.cycle counts cycles from the end of the last reset, cycle 0 being
    the last cycle before the first rising edge with i_rst_n high.
    """

    def __init__(self, dut, test, seed, max_cycles, deferred=False):
        self.dut = dut
        self.deferred = deferred
        self.test = test
        self.seed = seed
        self.max_cycles = max_cycles
        self.rng = np.random.default_rng(seed)
        self.prot_rng = np.random.default_rng(seed + 0x5A5A)
        self.regs = REGS

        self.line_rate = RATE_R106
        self.change = None
        self.queued = None
        self.changes = []
        self.rate_cycle = None
        self.lane = new_lane(self.line_rate)
        self.banks = Banks()
        self.idle = IdleFill(seed + 0x1D1E)
        self.ctrl_word = 0
        self.fir_word = FIR_RESET
        self.slice_ctrl_word = 0
        self.prof_adapt = {p: PROFILE_RESET[p]["PROF_ADAPT"] for p in (0, 1)}
        self.int_enable = 0
        self.int_enable_from = 0
        self.resets = 0
        self.in_reset = True
        self.cycle = -1
        self.time = 0

        self.queue = deque()
        self.current = None
        self.adc_source = None
        self.tx_source = None
        self.check_rx = True
        self.check_loops = True
        self.noted = {}
        self.log = []
        self.commits = []
        self.tx_taken = {}
        self.apb_idle = False
        self.driven = {}
        self.readers = {}

    # -------------------------------------------------------------------------
    # Failure reports
    # -------------------------------------------------------------------------
    def where(self):
        return (f"{self.test} seed {self.seed} cycle {self.cycle} "
                f"(after reset {self.resets}, time {self.time})")

    def fail(self, what, expected, seen):
        earlier = (f" (earlier: {', '.join(self.noted)})" if self.noted
                   else "")
        raise CaseFailure(f"{self.where()}: {what}: expected {expected}, "
                          f"seen {seen}{earlier}")

    def expect(self, condition, what, expected, seen):
        if not condition:
            self.fail(what, expected, seen)

    @classmethod
    def deferring(cls, *args, **kwargs):
        """Bench whose reset-value failures wait for finish()."""
        return cls(*args, deferred=True, **kwargs)

    def note(self, condition, what, expected, seen):
        """Reset-value check, fatal unless the bench defers it to finish()."""
        if not condition and not self.deferred:
            self.fail(what, expected, seen)
        if not condition and what not in self.noted:
            self.noted[what] = (f"{self.where()}: {what}: expected "
                                f"{expected}, seen {seen}")

    def finish(self):
        if self.noted:
            first = next(iter(self.noted.values()))
            more = len(self.noted) - 1
            raise CaseFailure(first + (f" (and {more} more checks: "
                                       f"{', '.join(list(self.noted)[1:])})"
                                       if more else ""))

    # -------------------------------------------------------------------------
    # Start and reset
    # -------------------------------------------------------------------------
    async def start(self, reset_cycles=3):
        dut = self.dut

        # one clock per test, shared by the benches a test opens in turn
        task = CLOCK_TASK.get("task")
        if task is None or task.done():
            dut.i_rst_n.value = Immediate(0)
            dut.i_adc_data.value = Immediate(0)
            dut.i_tx_data.value = Immediate(0)
            dut.i_tx_valid.value = Immediate(0)
            self.drive_apb_idle()

            # The clock toggles inside the simulator and every input is
            # written without delay, so the model is evaluated once per clock
            # edge rather than again after the writes of the edge. The inputs
            # above are set before the first rising edge.
            CLOCK_TASK["task"] = cocotb.start_soon(
                Clock(dut.i_clk, CLOCK_NS, unit="ns", impl="gpi",
                      set_action=Immediate).start())
        await self.reset(reset_cycles)

    async def reset(self, cycles=3):
        """Hold i_rst_n low for a number of cycles, then release it."""
        if self.current is not None:
            self.fail("reset requested", "no APB transfer in flight",
                      self.current)
        self.in_reset = True
        for index in range(cycles):
            await self.tick(tx=self.random_host(), reset=True,
                            first=(index == 0))
        self.resets += 1
        self.line_rate = RATE_R106
        self.change = None
        self.queued = None
        self.rate_cycle = None
        self.reset_lane()
        self.banks.reset()
        self.ctrl_word = 0
        self.fir_word = FIR_RESET
        self.slice_ctrl_word = 0
        self.prof_adapt = {p: PROFILE_RESET[p]["PROF_ADAPT"] for p in (0, 1)}
        self.int_enable = 0
        self.int_enable_from = 0
        self.in_reset = False
        self.cycle = -1
        self.tx_taken = {}

    # -------------------------------------------------------------------------
    # Port words of the rate in force
    # -------------------------------------------------------------------------
    def adc_port(self, samples):
        """ADC word in the lower symbols, the idle fill above in R106."""
        word = pack_samples(samples)
        if self.line_rate == RATE_R106:
            word |= self.idle.adc[self.time % IDLE_WORDS]
        return word

    def tx_port(self, bits):
        if bits is None:
            return 0
        word = pack_bits(bits)
        if self.line_rate == RATE_R106:
            word |= self.idle.tx[self.time % IDLE_WORDS]
        return word

    def active(self):
        return active_symbols(self.line_rate)

    def check_upper_zero(self, name, word, width):
        """An output port's upper half is zero in R106."""
        if self.line_rate != RATE_R106:
            return
        half = PORT_SYM // 2
        upper = word >> (width * half)
        if upper:
            symbol = half + (((upper & -upper).bit_length() - 1) // width)
            self.fail(f"{name} symbol {symbol} in R106 (upper half)", 0,
                      (word >> (width * symbol)) & ((1 << width) - 1))

    def check_upper_bits_zero(self, name):
        """An output port's upper half is 0 in every bit in R106, X failing."""
        if self.line_rate != RATE_R106:
            return
        bits = getattr(self.dut, name)._handle.get_signal_val_binstr()
        upper = bits[:len(bits) // 2]
        if upper.strip("0"):
            self.fail(f"{name} upper half in R106", "0" * len(upper), upper)

    def check_rate(self, wanted):
        seen = self.port("o_rate")
        self.expect(seen == wanted, "o_rate", wanted, seen)

    # -------------------------------------------------------------------------
    # Rate change
    # -------------------------------------------------------------------------
    def requested_rate(self):
        """CTRL.RATE as it stands in this cycle."""
        return self.regs.get("CTRL", "RATE", self.ctrl_word)

    def advance_rate(self):
        """Rate in force and change phase of self.cycle, once per cycle."""
        if self.rate_cycle == self.cycle or self.cycle < 0:
            return
        self.rate_cycle = self.cycle
        change = self.change
        if change is not None and self.cycle > change.first:
            # A held commit is applied in s + 6 with the shadow bank of that
            # cycle. A change that follows at once keeps it held (the
            # specification gives no row for this meeting).
            following = self.queued
            if change.held_commits and following is not None:
                following.held_commits += change.held_commits
            elif change.held_commits:
                self.banks.commit(self.cycle - 1)
            self.change = change = following
            self.queued = None

        # A change starts in the cycle after a cycle s in which CTRL.RATE
        # differs from the rate in force, s outside a change or its last cycle
        if ((change is None or self.cycle == change.first) and self.queued is None
                and self.requested_rate() != self.line_rate):
            following = RateChange(old=self.line_rate, start=self.cycle + 1)
            self.changes.append(following)
            if change is None:
                self.change = following
            else:
                self.queued = following
        if change is None:
            return

        # CTRL.RATE as it stands in s + 3, in force from s + 4
        if self.cycle == change.restart - 1:
            change.new = self.requested_rate()
        if self.cycle == change.restart:
            self.line_rate = change.new
        # the banks hold the reset set of the new rate from s + 5
        if self.cycle == change.first:
            self.banks.restart(self.line_rate, self.cycle)

    def change_phase(self):
        return None if self.change is None else self.change.phase(self.cycle)

    def restart_lane(self):
        """Last RESTART cycle: the lane as after a reset in the new rate."""
        self.lane.restart(self.line_rate)

    async def wait_rate(self, rate, since=0, limit=64):
        """Steps until a change after the first since changes has put rate
        in force and reached its last RESTART cycle; returns it."""
        for _ in range(limit):
            done = [change for change in self.changes[since:]
                    if change.new == rate and self.cycle >= change.first]
            if done:
                return done[-1]
            await self.step()
        self.fail(f"change to {RATE_NAMES[rate]}", f"within {limit} cycles",
                  f"rate {RATE_NAMES[self.line_rate]}")

    async def set_rate(self, rate):
        """Writes CTRL.RATE and steps to the last cycle of the change."""
        since = len(self.changes)
        await self.set_ctrl(rate=rate)
        return await self.wait_rate(rate, since)

    def before_drive(self):
        """Forces of a test, written after the falling edge with the inputs."""

    def reset_lane(self):
        """Lane model after a reset, in R106."""
        if self.lane.rate != RATE_R106:
            self.lane.set_rate(RATE_R106)
        self.lane.reset()

    def port(self, name):
        """Unsigned value of a port, its handle looked up once."""
        # as uint(), with the handle and its binary string read kept per port
        reader = self.readers.get(name)
        if reader is None:
            handle = getattr(self.dut, name)
            reader = (handle, handle._handle.get_signal_val_binstr)
            self.readers[name] = reader
        try:
            return int(reader[1](), 2)
        except ValueError:
            return uint(reader[0])

    def drive(self, name, value):
        """Write an input port unless it already holds value."""
        # Every write is a round trip through cocotb and VPI, and most
        # inputs keep their value from one cycle to the next.
        held = self.driven.get(name)
        if held is None:
            handle = getattr(self.dut, name)
        elif held[1] == value:
            return
        else:
            handle = held[0]
        handle.value = Immediate(value)
        self.driven[name] = (handle, value)

    def drive_apb_idle(self):
        # idle inputs are written once, not in every idle cycle
        if self.apb_idle:
            return
        self.apb_idle = True
        for name in APB_INPUTS:
            self.drive(name, 0)

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------
    def post(self, addr, data=None, strobe=0xF, prot=None):
        """Queue a transfer and return it; it runs under traffic."""
        if prot is None:
            prot = int(self.prot_rng.integers(0, 8))
        transfer = Transfer(addr=addr, write=data is not None,
                            data=data or 0, strobe=strobe, prot=prot)
        self.queue.append(transfer)
        return transfer

    async def wait(self, transfer):
        while not transfer.done:
            await self.step()
        return transfer

    async def write(self, addr, data, strobe=0xF):
        return await self.wait(self.post(addr, data, strobe))

    async def read(self, addr):
        transfer = await self.wait(self.post(addr))
        return transfer.rdata

    async def idle_apb(self):
        while self.current is not None or self.queue:
            await self.step()

    def drive_apb(self):
        dut = self.dut
        if self.current is None and self.queue and not self.in_reset:
            self.current = self.queue.popleft()
            self.current.phase = "setup"
            self.current.setup_cycle = self.cycle
        elif self.current is not None and self.current.phase == "setup":
            self.current.phase = "access"
        transfer = self.current
        if transfer is None:
            self.drive_apb_idle()
            return
        self.apb_idle = False
        self.drive("i_psel", 1)
        self.drive("i_penable", int(transfer.phase == "access"))
        self.drive("i_pwrite", int(transfer.write))
        self.drive("i_paddr", transfer.addr)
        self.drive("i_pwdata", transfer.data if transfer.write else 0)
        self.drive("i_pstrb", transfer.strobe if transfer.write else 0)
        self.drive("i_pprot", transfer.prot)

    def sample_apb(self):
        transfer = self.current
        if transfer is None or transfer.phase != "access":
            return None
        ready = self.port("o_pready")
        # the access phase waits out the lane reset cycle of a rate change
        if self.change_phase() == "restart":
            self.expect(ready == 0, "o_pready in the lane reset cycle", 0, ready)
            return None
        self.expect(ready == 1, "o_pready in access phase", 1, ready)
        transfer.rdata = self.port("o_prdata")
        transfer.error = self.port("o_pslverr")
        transfer.access_cycle = self.cycle
        transfer.phase = "done"
        self.current = None
        wanted = expect_error(transfer.addr, transfer.write)
        self.expect(transfer.error == wanted,
                    f"o_pslverr of {'write' if transfer.write else 'read'} "
                    f"0x{transfer.addr:03x}", wanted, transfer.error)
        return transfer

    def apply_write(self, transfer):
        """Mirror of the fields that the model needs, acting from t + 1."""
        if not transfer.write or transfer.error:
            return
        regs = self.regs
        addr = transfer.addr
        register = TABLE.get(addr)
        if addr == regs.addr("CTRL"):
            self.ctrl_word = merge(self.ctrl_word, transfer.data,
                                   transfer.strobe, register.mask)
        elif addr == regs.addr("TX_FIR"):
            self.fir_word = merge(self.fir_word, transfer.data,
                                  transfer.strobe, register.mask)
        elif addr == regs.addr("INT_ENABLE"):
            self.int_enable = merge(self.int_enable, transfer.data,
                                    transfer.strobe, register.mask)
            self.int_enable_from = transfer.access_cycle + 1
        elif addr == regs.addr("CMD"):
            if transfer.strobe & 1 and transfer.data & regs.const(
                    "CMD_COMMIT_MASK"):
                self.commits.append(transfer.access_cycle)
                holding = self.holding_change(transfer.access_cycle)
                if holding is not None:
                    holding.held_commits.append(transfer.access_cycle)
                else:
                    self.banks.commit(transfer.access_cycle)
        elif regs.bank("SHADOW") <= addr < regs.bank("SHADOW") + 0x80:
            index = (addr - regs.bank("SHADOW")) // 4
            self.banks.write_shadow(index, transfer.data, transfer.strobe)
        elif addr == regs.addr("SLICE_CTRL"):
            self.slice_ctrl_word = merge(self.slice_ctrl_word, transfer.data,
                                         transfer.strobe, register.mask)
        elif addr in (regs.addr("PROF_ADAPT", 0), regs.addr("PROF_ADAPT", 1)):
            profile = int(addr == regs.addr("PROF_ADAPT", 1))
            self.prof_adapt[profile] = merge(self.prof_adapt[profile],
                                             transfer.data, transfer.strobe,
                                             register.mask)

    def holding_change(self, cycle):
        """The change that holds a commit with its access phase in cycle, one
        due in s + 1 to s + 5 (access phase s to s + 3), or None."""
        for change in (self.change, self.queued):
            if change is not None and change.start - 1 <= cycle < change.restart:
                return change
        return None

    def slice_write(self, transfer):
        """SLICE write of this access phase, for the model's front end."""
        if transfer is None or not transfer.write or transfer.error:
            return None
        index = (transfer.addr - self.regs.addr("SLICE", 0)) >> 2
        if not 0 <= index < N_SLICE:
            return None
        return SliceWrite(index, transfer.data, transfer.strobe)

    def slice_control(self):
        """Slice adaptation controls of the sequencer's IDLE state.

        With CTRL.SEQ_EN set the sequencer drives them, which the lane model
        does not follow, so the model then leaves the slices alone.
        """
        regs = self.regs
        ctrl = self.ctrl_word
        if regs.get("CTRL", "SEQ_EN", ctrl):
            return SliceControl()
        profile = self.prof_adapt[regs.get("CTRL", "PROFILE", ctrl)]
        return SliceControl(
            enable=regs.get("CTRL", "SLICE_ADAPT_EN", ctrl),
            win=slice_window(regs.get("PROF_ADAPT", "SLICE_WIN", profile),
                             regs.get("PROF_ADAPT", "TRK_SLICE", profile),
                             tracking=True),
            offset_freeze=self.slice_ctrl_word & 1,
            gain_freeze=self.slice_ctrl_word >> 1 & 1)

    # -------------------------------------------------------------------------
    # Coefficient sets
    # -------------------------------------------------------------------------
    def post_set(self, coef):
        """Queue the shadow writes that turn the shadow bank into coef."""
        base = self.regs.bank("SHADOW")
        shadow = list(self.banks.shadow)
        posted = []
        for index, word in enumerate(coef.bank_words()):
            if shadow[index] != word:
                posted.append(self.post(base + 4 * index, word))
                shadow[index] = word
        return posted

    def post_commit(self):
        return self.post(self.regs.addr("CMD"),
                         self.regs.const("CMD_COMMIT_MASK"))

    async def commit(self, coef):
        """Write and commit a set; returns the first cycle that uses it."""
        self.post_set(coef)
        transfer = await self.wait(self.post_commit())
        return transfer.access_cycle + COMMIT_DELAY

    async def commit_loopback_set(self):
        """Commit the near-end loopback set in place of the reset preset."""
        return await self.commit(LOOPBACK_SET)

    async def read_bank(self, bank):
        base = self.regs.bank(bank)
        transfers = [self.post(base + 4 * index) for index in range(32)]
        for transfer in transfers:
            await self.wait(transfer)
        return [transfer.rdata for transfer in transfers]

    async def command(self, name):
        return await self.write(self.regs.addr("CMD"),
                                self.regs.const(f"CMD_{name}_MASK"))

    async def set_ctrl(self, **fields):
        word = self.ctrl_word
        for name, value in fields.items():
            word = self.regs.put("CTRL", name.upper(), int(value), word)
        return await self.write(self.regs.addr("CTRL"), word)

    async def set_fir(self, pre=0, main=21, post1=0, post2=0):
        word = Ctrl(fir_pre=pre, fir_main=main, fir_post1=post1,
                    fir_post2=post2).fir_word()
        return await self.write(self.regs.addr("TX_FIR"), word)

    # -------------------------------------------------------------------------
    # Stimulus
    # -------------------------------------------------------------------------
    def random_adc(self, low=-128, high=127):
        return self.rng.integers(low, high + 1, self.active())

    def random_host(self):
        return self.rng.integers(0, 2, 2 * self.active()).astype(np.uint8)

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    async def step(self, adc=None, tx=None, offer=True):
        """One cycle of traffic. adc and tx default to the sources."""
        self.cycle += 1
        self.advance_rate()
        if adc is None:
            adc = (self.adc_source(self.cycle) if self.adc_source
                   else np.zeros(self.active(), dtype=np.int64))
        if tx is None and offer:
            tx = (self.tx_source(self.cycle) if self.tx_source
                  else self.random_host())
        await self.tick(adc=adc, tx=tx)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def tick(self, adc=None, tx=None, reset=False, first=False):
        self.time += 1
        if self.time > self.max_cycles:
            self.fail("cycle watchdog", f"at most {self.max_cycles} cycles",
                      self.time)
        dut = self.dut

        await FallingEdge(dut.i_clk)
        self.before_drive()
        self.drive("i_rst_n", int(not reset))
        if adc is None:
            adc = self.random_adc()
        self.drive("i_adc_data", self.adc_port(adc))
        self.drive("i_tx_valid", int(tx is not None))
        self.drive("i_tx_data", self.tx_port(tx))
        if reset:
            self.drive_apb_idle()
        else:
            self.drive_apb()
        await ReadOnly()

        if reset:
            if not first:
                self.check_reset_outputs()
            return
        if self.cycle == 0:
            self.check_reset_outputs(last=True)

        self.advance_rate()
        transfer = self.sample_apb()
        phase = self.change_phase()
        if phase == "first":
            self.restart_lane()
        if phase and len(adc) < PORT_SYM:
            # a word drawn in the other rate, zero above it as driven
            adc = np.concatenate((adc, np.zeros(PORT_SYM - len(adc), dtype=np.int64)))
        ctrl = Ctrl.from_words(self.ctrl_word, self.fir_word)
        live = self.banks.live_at(self.cycle)
        # o_tx_ready is low from the start of a change to its end
        out = self.lane.step(adc=adc, tx_bits=None if phase else tx,
                             ctrl=ctrl, live=live,
                             slice_control=self.slice_control(),
                             slice_write=self.slice_write(transfer))
        if phase:
            out.tx_ready = 0
        if phase == "restart":
            out.rx_valid = 0
        if out.tx_ready and tx is not None:
            self.tx_taken[self.cycle] = tx
        self.compare(out, live)
        if transfer is not None:
            self.apply_write(transfer)

    # -------------------------------------------------------------------------
    # Scoreboard
    # -------------------------------------------------------------------------
    def check_reset_outputs(self, last=False):
        dut = self.dut
        phase = "in the last reset cycle" if last else "in reset"
        for name, wanted in (("o_tx_ready", 0), ("o_pready", 0),
                             ("o_rx_valid", 0), ("o_link_up", 0),
                             ("o_irq", 0), ("o_pslverr", 0),
                             ("o_pi_code", 0), ("o_vga_code", VGA_RESET),
                             ("o_ctle_code", CTLE_RESET), ("o_dac_data", 0),
                             ("o_rate", RATE_R106)):
            seen = uint(getattr(dut, name))
            self.note(seen == wanted, f"{name} {phase}", wanted, seen)

    def compare(self, out, live):
        port = self.port

        ready = port("o_tx_ready")
        self.expect(ready == out.tx_ready, "o_tx_ready", out.tx_ready, ready)

        self.check_rate(self.line_rate)

        dac = port("o_dac_data")
        wanted = pack_dac(out.dac)
        if self.change_phase() == "restart":
            self.expect(dac == 0, "o_dac_data in the lane reset cycle", 0, hex(dac))
        elif dac != wanted:
            self.check_upper_zero("o_dac_data", dac, 7)
            seen = unpack(dac, 7, len(out.dac), signed=True)
            symbol = int(np.flatnonzero(seen != out.dac)[0])
            self.fail(f"o_dac_data symbol {symbol}", int(out.dac[symbol]),
                      int(seen[symbol]))

        valid = port("o_rx_valid")
        if valid:
            data = port("o_rx_data")
            self.check_upper_zero("o_rx_data", data, 2)
        else:
            # no value is defined for a word that is not valid, except the
            # zero upper half in R106
            self.check_upper_bits_zero("o_rx_data")
            data = None
        irq = port("o_irq")
        self.log.append(Observation(self.time, self.cycle, valid, data, irq,
                                    out))
        self.expect(valid == out.rx_valid, "o_rx_valid",
                    f"{out.rx_valid} (word {out.rx_index})", valid)
        if valid and self.check_rx:
            wanted = pack_bits(out.rx_bits)
            if data != wanted:
                seen = rx_symbols(data, self.active())
                expected = rx_symbols(wanted, self.active())
                symbol = int(np.flatnonzero(seen != expected)[0])
                self.fail(f"o_rx_data word {out.rx_index} symbol {symbol} "
                          f"(bits b1b0)", f"{int(expected[symbol]):02b}",
                          f"{int(seen[symbol]):02b}")

        # loops are off unless a test enables them
        if self.check_loops:
            for name, wanted in (("o_pi_code", 0), ("o_link_up", 0),
                                 ("o_vga_code", live.vga),
                                 ("o_ctle_code", live.ctle)):
                seen = port(name)
                self.expect(seen == wanted, name, wanted, seen)
        # o_irq is registered, so it may lag a cleared enable by one cycle
        if self.int_enable == 0 and self.cycle > self.int_enable_from:
            self.expect(irq == 0, "o_irq with INT_ENABLE zero", 0, irq)

    # -------------------------------------------------------------------------
    # Log queries
    # -------------------------------------------------------------------------
    def valid_words(self, since=0):
        """(cycle, model word index, data) of every valid host word."""
        return [(entry.cycle, entry.model.rx_index, entry.rx_data)
                for entry in self.log
                if entry.rx_valid and entry.time >= since]

    def sent_word(self, index):
        """Host bits that went into receive word index in loopback."""
        return self.lane.tx_words[index - TX_TO_RX]


def first_rx_cycle():
    """Cycle of the first valid host word after reset."""
    return DFE_DEPTH + 1
