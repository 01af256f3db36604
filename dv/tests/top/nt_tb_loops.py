# =============================================================================
# nt_tb_loops.py : loop and monitor testbench helpers
# =============================================================================

import numpy as np

from nt_ref import N_SLICE, N_TAPS, CoefSet, to_signed
from nt_tb import Bench

# =============================================================================
# Constants
# =============================================================================
LEVEL_SAMPLE = np.array([-126, -42, 42, 126], dtype=np.int64)
GRAY_BITS = np.array([0b00, 0b01, 0b11, 0b10], dtype=np.int64)

STATE_CODE = {"IDLE": 0, "RESET": 1, "SIGDET": 2, "VGA": 3, "CDR": 4,
              "STAGE0": 5, "STAGE1": 6, "TRACK": 7, "LOS": 8}


def gray_distance(old_level, new_level):
    """Host bit errors of one symbol sent at old_level, read as new_level."""
    return bin(int(GRAY_BITS[old_level] ^ GRAY_BITS[new_level])).count("1")


def slice_word(offset, gain):
    return (offset & 0x3FF) | ((gain & 0x3FF) << 16)


def slice_fields(word):
    return to_signed(word & 0x3FF, 10), (word >> 16) & 0x3FF


# =============================================================================
# Bench
# =============================================================================
class LoopBench(Bench):
    """Bench that keeps every transfer and can drive an external loopback.

    With loopback off the ADC port can carry the model's own DAC word times
    two, which is the near-end loopback word, with chosen symbols moved to
    other levels.
    """

    def __init__(self, dut, test, seed, max_cycles):
        super().__init__(dut, test, seed, max_cycles)
        self.transfers = []
        self.plants = {}
        self.planted_bits = {}
        self.slice_hook = None
        self.samples = []

    # -------------------------------------------------------------------------
    # Transfers
    # -------------------------------------------------------------------------
    def post(self, addr, data=None, strobe=0xF, prot=0):
        transfer = super().post(addr, data, strobe, prot)
        self.transfers.append(transfer)
        return transfer

    def sample_apb(self):
        transfer = super().sample_apb()
        if (transfer is not None and self.slice_hook is not None
                and transfer.write and not transfer.error):
            self.slice_hook(transfer)
        return transfer

    def apply_write(self, transfer):
        regs = self.regs
        if (transfer.write and not transfer.error
                and regs.addr("SLICE", 0) <= transfer.addr
                <= regs.addr("SLICE", N_SLICE - 1)
                and self.slice_hook is not None):
            return
        super().apply_write(transfer)

    async def field(self, reg, name, *index):
        word = await self.read(self.regs.addr(reg, *index))
        return self.regs.get(reg, name, word)

    async def write_field(self, reg, name, value, *index):
        addr = self.regs.addr(reg, *index)
        word = await self.read(addr)
        return await self.write(addr, self.regs.put(reg, name, value, word))

    async def read_slices(self, name="SLICE"):
        """(offset, gain) of every slice in the SLICE or SLICE_LG array."""
        regs = self.regs
        reads = [self.post(regs.addr(name, index)) for index in range(N_SLICE)]
        for transfer in reads:
            await self.wait(transfer)
        return [slice_fields(transfer.rdata) for transfer in reads]

    async def seq_state(self):
        return await self.field("SEQ_STATUS", "STATE")

    async def wait_state(self, codes, limit, what):
        """Poll SEQ_STATUS until its state is one of codes."""
        start = self.cycle
        while self.cycle - start < limit:
            state = await self.seq_state()
            if state in codes:
                return state
        self.fail(f"{what}: sequencer state within {limit} cycles",
                  f"one of {sorted(codes)}", state)

    # -------------------------------------------------------------------------
    # External loopback with planted symbol errors
    # -------------------------------------------------------------------------
    def loop_word(self, cycle):
        """DAC word of this cycle times two, with planted symbols moved.

        plants maps an ADC cycle to (symbol, shift) pairs, and the symbol
        is sent at its level plus shift, modulo 4.
        """
        dac = self.lane.dac_schedule.get(self.lane.cycle)
        if dac is None:
            return np.zeros(self.active(), dtype=np.int64)
        samples = 2 * np.asarray(dac, dtype=np.int64)
        planted = 0
        for symbol, shift in self.plants.get(cycle, ()):
            level = int(np.flatnonzero(LEVEL_SAMPLE == samples[symbol])[0])
            moved = (level + shift) % 4
            samples[symbol] = LEVEL_SAMPLE[moved]
            planted += gray_distance(level, moved)
        if planted:
            self.planted_bits[cycle] = planted
        return samples

    # -------------------------------------------------------------------------
    # Sequencer watch
    # -------------------------------------------------------------------------
    async def watch(self, cycles, stop=None):
        """Poll SEQ_STATUS back to back for a number of cycles.

        Each sample is (setup cycle, state, rollbacks, fallbacks, timeouts).
        stop(sample) returning true ends the watch early.
        """
        regs = self.regs
        addr = regs.addr("SEQ_STATUS")
        end = self.cycle + cycles
        polls = []
        while self.cycle < end:
            if self.current is None and not self.queue:
                polls.append(self.post(addr))
            await self.step()
            while polls and polls[0].done:
                poll = polls.pop(0)
                word = poll.rdata
                sample = (poll.setup_cycle,
                          regs.get("SEQ_STATUS", "STATE", word),
                          regs.get("SEQ_STATUS", "ROLLBACKS", word),
                          regs.get("SEQ_STATUS", "FALLBACKS", word),
                          regs.get("SEQ_STATUS", "TIMEOUTS", word))
                self.samples.append(sample)
                if stop is not None and stop(sample):
                    await self.idle_apb()
                    return sample
        await self.idle_apb()
        return self.samples[-1] if self.samples else None


# Bank word fields, packed from the CTLE code upwards
BANK_FIELDS = (("ctle", 4), ("vga", 6), ("level", 10, 4), ("a", 8),
               ("h2", 10), ("h1", 10), ("ffe", 10, N_TAPS), ("main_pos", 3),
               ("mode", 1))
SIGNED_FIELDS = ("level", "h1", "h2", "ffe")


def bank_set(word):
    """CoefSet of a bank_t value."""
    fields = {}
    for name, width, *count in BANK_FIELDS:
        values = []
        for _ in range(count[0] if count else 1):
            value = word & ((1 << width) - 1)
            word >>= width
            values.append(to_signed(value, width) if name in SIGNED_FIELDS else value)
        fields[name] = tuple(values) if count else values[0]
    return CoefSet(**fields)
