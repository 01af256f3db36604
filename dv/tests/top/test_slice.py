# =============================================================================
# test_slice.py : slice correction and slice adaptation
# =============================================================================

from dataclasses import replace

import cocotb
import numpy as np

from nt_ref import N_SLICE, SRC_PRBS31, CoefSet
from nt_tb import N_SYM, merge
from nt_tb_loops import LoopBench, slice_fields, slice_word

SEED = 401
GAIN_ONE = 512
GAIN_MAX = 1023
STUCK_SLICE = 5
STUCK_CODE = -3
HEALTHY_TOLERANCE = 26      # 5 % of unity gain
MEAN_TOLERANCE = 1
SLICE_MASK = 0x03FF03FF
STROBES = (0xF, 0xF, 0xF, 0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x5)


def sensitive_set(rng, main_pos):
    """Random set with a small DFE tap, so decisions follow the samples."""
    return replace(CoefSet.random(rng, main_pos=main_pos),
                   h1=int(rng.integers(-40, 41)))


class SliceMirror:
    """Written slice registers, for the read-back after the writes."""

    def __init__(self, bench):
        self.bench = bench
        self.words = [slice_word(0, GAIN_ONE)] * N_SLICE
        self.writes = 0

    def hook(self, transfer):
        regs = self.bench.regs
        index = (transfer.addr - regs.addr("SLICE", 0)) // 4
        if not 0 <= index < N_SLICE:
            return
        word = merge(self.words[index], transfer.data, transfer.strobe,
                     SLICE_MASK)
        self.words[index] = word
        self.writes += 1


def random_slice(rng, extreme):
    if extreme:
        return (int(rng.choice([-512, 511, 0])),
                int(rng.choice([0, GAIN_MAX, 1])))
    return int(rng.integers(-64, 65)), int(rng.integers(380, 700))


async def check_readback(bench, mirror):
    regs = bench.regs
    reads = [bench.post(regs.addr("SLICE", index)) for index in range(N_SLICE)]
    reads += [bench.post(regs.addr("SLICE_LG", index))
              for index in range(N_SLICE)]
    for transfer in reads:
        await bench.wait(transfer)
    for index in range(N_SLICE):
        for name, transfer in (("SLICE", reads[index]),
                               ("SLICE_LG", reads[N_SLICE + index])):
            bench.expect(transfer.rdata == mirror.words[index],
                         f"{name}[{index}] after writes",
                         f"0x{mirror.words[index]:08x}",
                         f"0x{transfer.rdata:08x}")


# =============================================================================
# Correction from the SLICE registers
# =============================================================================
@cocotb.test()
async def test_slice_correction(dut):
    """Random offsets and gains, host bits bit-exact against the model."""
    bench = LoopBench(dut, "test_slice_correction", SEED, max_cycles=1500)
    mirror = SliceMirror(bench)
    bench.slice_hook = mirror.hook
    # small words keep the FFE output off its rails, so decisions see the gains
    bench.adc_source = lambda cycle: bench.random_adc(-48, 47)
    await bench.start()
    regs = bench.regs

    await bench.commit(sensitive_set(bench.rng, 3))
    await bench.run(10)
    for round_index in range(3):
        for index in bench.rng.permutation(N_SLICE):
            offset, gain = random_slice(bench.rng, bench.rng.random() < 0.1)
            strobe = int(bench.rng.choice(STROBES))
            bench.post(regs.addr("SLICE", int(index)),
                       slice_word(offset, gain), strobe)
            if bench.rng.random() < 0.3:
                await bench.idle_apb()
                await bench.run(int(bench.rng.integers(1, 4)))
        await bench.idle_apb()
        await bench.run(24)
        await check_readback(bench, mirror)
        if round_index == 1:
            await bench.commit(sensitive_set(bench.rng, 0))
    await bench.run(20)
    bench.expect(mirror.writes >= 3 * N_SLICE, "slice writes applied",
                 3 * N_SLICE, mirror.writes)
    checked = sum(1 for entry in bench.log if entry.rx_valid)
    bench.expect(checked > 200, "host words compared", "more than 200",
                 checked)


# =============================================================================
# Slice adaptation with one stuck slice
# =============================================================================
def stuck_word(bench):
    def source(cycle):
        samples = bench.loop_word(cycle)
        samples[np.arange(N_SYM) % N_SLICE == STUCK_SLICE] = STUCK_CODE
        return samples
    return source


def check_gains(bench, when, gains):
    healthy = np.delete(gains, STUCK_SLICE)
    worst = int(np.argmax(np.abs(healthy - GAIN_ONE)))
    index = worst if worst < STUCK_SLICE else worst + 1
    bench.expect(abs(int(healthy[worst]) - GAIN_ONE) <= HEALTHY_TOLERANCE,
                 f"{when}: healthy slice {index} gain (all gains "
                 f"{gains.tolist()})", f"{GAIN_ONE} +/- {HEALTHY_TOLERANCE}",
                 int(healthy[worst]))
    mean = float(np.mean(gains))
    bench.expect(abs(mean - GAIN_ONE) <= MEAN_TOLERANCE,
                 f"{when}: mean of the 32 gains", f"{GAIN_ONE} +/- "
                 f"{MEAN_TOLERANCE}", f"{mean:.2f}")


@cocotb.test()
async def test_slice_stuck(dut):
    """A stuck slice leaves the healthy gains near unity."""
    bench = LoopBench(dut, "test_slice_stuck", SEED + 1, max_cycles=9000)
    bench.check_loops = False
    bench.adc_source = stuck_word(bench)
    await bench.start()
    regs = bench.regs

    profile = regs.put("PROF_ADAPT", "WIN", 6)
    profile = regs.put("PROF_ADAPT", "DEAD_ZONE", 8, profile)
    profile = regs.put("PROF_ADAPT", "SLICE_WIN", 0, profile)
    await bench.write(regs.addr("PROF_ADAPT", 0), profile)
    await bench.set_ctrl(tx_src=SRC_PRBS31, slice_adapt_en=1)

    history = []
    for checkpoint in range(4):
        await bench.run(1500)
        offsets, gains = np.array(await bench.read_slices()).T
        history.append((bench.cycle, int(gains[STUCK_SLICE]),
                        int(offsets[STUCK_SLICE])))
        check_gains(bench, f"cycle {bench.cycle}", gains)
    bench.dut._log.info(f"stuck slice (cycle, gain, offset): {history}")

    # the stuck slice must have been adapted, or the check above is empty
    _, gain, offset = history[-1]
    bench.expect(offset < 0 or gain != GAIN_ONE,
                 f"slice {STUCK_SLICE} stuck at {STUCK_CODE} after "
                 f"{bench.cycle} cycles of slice adaptation",
                 "offset below 0 or gain moved from 512",
                 f"offset {offset}, gain {gain}")

    # an APB write wins over the update of its cycle, at every window phase
    for attempt in range(20):
        index = int(bench.rng.integers(0, N_SLICE))
        offset, gain = random_slice(bench.rng, False)
        write = await bench.write(regs.addr("SLICE", index),
                                  slice_word(offset, gain))
        read = bench.post(regs.addr("SLICE", index))
        await bench.wait(read)
        bench.expect(read.setup_cycle == write.access_cycle + 1,
                     "read right after the slice write",
                     write.access_cycle + 1, read.setup_cycle)
        bench.expect(slice_fields(read.rdata) == (offset, gain),
                     f"SLICE[{index}] read after the write in cycle "
                     f"{write.access_cycle}", (offset, gain),
                     slice_fields(read.rdata))
        await bench.run(1)
