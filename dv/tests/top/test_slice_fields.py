# =============================================================================
# test_slice_fields.py : SLICE field writes meeting offset adaptation steps
# =============================================================================

import cocotb

from nt_tb_loops import LoopBench, slice_fields, slice_word
from test_slice_offset import SEED, WINDOW, start_walk

SLICE = 2                   # DC +3 LSB, offset walks up one code per window
GAIN_LANES = 0b1100
OFFSET_JUNK = 0x155         # offset bits of the data, not strobed
PASS_WINDOWS = 3


# =============================================================================
# Gain-only writes in every other cycle while the offset walks
# =============================================================================
@cocotb.test()
async def test_slice_gain_write_keeps_offset_step(dut):
    """A gain-only SLICE write never drops the offset step of its cycle."""
    bench = LoopBench(dut, "test_slice_gain_write_keeps_offset_step",
                      SEED + 10, max_cycles=1500)
    await start_walk(bench)
    regs = bench.regs
    addr = regs.addr("SLICE", SLICE)

    # Writes take two cycles, so one pass meets every step cycle of its
    # parity. Passes are shifted by one cycle until both parities are done.
    await bench.run(WINDOW)
    parities = set()
    number = 0
    while len(parities) < 2 and number < 4:
        await bench.run(1)
        before = slice_fields(await bench.read(addr))
        gain = 500 + 10 * number
        writes = [bench.post(addr, slice_word(OFFSET_JUNK, gain), GAIN_LANES)
                  for _ in range(PASS_WINDOWS * WINDOW // 2)]
        for transfer in writes:
            await bench.wait(transfer)
        after = slice_fields(await bench.read(addr))

        first = writes[0].access_cycle
        last = writes[-1].access_cycle
        what = (f"pass {number}: gain-only writes (PSTRB {GAIN_LANES:#06b}) "
                f"of SLICE[{SLICE}] in cycles {first} to {last} every other "
                f"cycle, offset walking up one code per {WINDOW}-cycle window")
        bench.expect(all(b.access_cycle - a.access_cycle == 2
                         for a, b in zip(writes, writes[1:])),
                     f"{what}: access phases two cycles apart", "yes",
                     [transfer.access_cycle for transfer in writes])
        bench.expect(after[1] == gain, f"{what}: gain read back", gain,
                     after[1])
        steps = after[0] - before[0]
        bench.expect(PASS_WINDOWS - 1 <= steps <= PASS_WINDOWS + 1,
                     f"{what}: offset {before[0]} before and {after[0]} after",
                     f"{PASS_WINDOWS} +/- 1 steps", steps)
        dut._log.info(f"{what}: offset {before[0]} -> {after[0]}")
        parities.add(first % 2)
        number += 1
    bench.expect(len(parities) == 2, "passes in both cycle parities",
                 "even and odd", sorted(parities))
