# =============================================================================
# test_commit.py : coefficient commits under traffic
# =============================================================================

from dataclasses import replace

import cocotb
import numpy as np

from nt_ref import MODE_DFE, SRC_PRBS15, CoefSet
from nt_tb import Bench

SEED = 301


def isi_sets():
    """DFE sets for a main 18, post 3 FIR in loopback.

    The mirrored set negates the main tap and the levels, so it decides
    3 - q where the others decide q and a word given the wrong set shows.
    """
    full = CoefSet(h1=24, level=(-432, -144, 144, 432))
    half = replace(full.with_main(0, 64), h1=12, level=(-216, -72, 72, 216))
    mirrored = replace(full.with_main(0, -128), level=(432, 144, -144, -432))
    return full, half, mirrored


def expected_word(bench, index):
    """Sent bits of a receive word, b1 inverted under the mirrored set."""
    bits = bench.sent_word(index)
    if bench.banks.live_at(index).ffe[0] < 0:
        bits = bits.copy()
        bits[1::2] ^= 1
    return int.from_bytes(np.packbits(bits, bitorder="little").tobytes(),
                          "little")


def mirror_change(bench, index):
    previous = bench.banks.live_at(index - 1).ffe[0] < 0
    return previous != (bench.banks.live_at(index).ffe[0] < 0)


@cocotb.test()
async def test_commit_loopback(dut):
    """Equalizer sets committed at random cycles, each word with its own."""
    bench = Bench.deferring(dut, "test_commit_loopback", SEED, max_cycles=1600)
    await bench.start()
    full, half, mirrored = isi_sets()
    await bench.set_fir(main=18, post1=3)
    await bench.set_ctrl(loopback=1, tx_src=SRC_PRBS15)
    await bench.commit(full)
    start = bench.cycle + 4

    sets = [half, mirrored, full, mirrored]
    for index in range(16):
        await bench.run(int(bench.rng.integers(0, 24)))
        bench.post_set(sets[index % 4])
        await bench.wait(bench.post_commit())
    await bench.run(20)

    # the first word after a mirror change starts from a mirrored seed
    checked = 0
    for cycle, index, data in bench.valid_words():
        if index < start or mirror_change(bench, index):
            continue
        expected = expected_word(bench, index)
        bench.expect(data == expected, f"word {index} (cycle {cycle}) "
                     "against the sent PRBS-15 bits", hex(expected)[:18],
                     hex(data)[:18])
        checked += 1
    bench.expect(len(bench.commits) == 17, "commits issued", 17,
                 len(bench.commits))
    bench.expect(checked > 300, "words checked", "> 300", checked)
    bench.finish()


@cocotb.test()
async def test_commit_back_to_back(dut):
    """Random sets on random ADC words, commits one transfer apart."""
    bench = Bench.deferring(dut, "test_commit_back_to_back", SEED + 1, max_cycles=1500)
    bench.adc_source = lambda cycle: bench.random_adc(-64, 63)
    await bench.start()

    for _ in range(6):
        first = CoefSet.random(bench.rng, mode=MODE_DFE)
        second = CoefSet.random(bench.rng, mode=MODE_DFE)
        await bench.commit(first)
        await bench.wait(bench.post_commit())
        await bench.run(int(bench.rng.integers(0, 8)))

        # shadow write between two commits: the second commit carries it
        bench.post_set(replace(first, h1=second.h1))
        bench.post_commit()
        bench.post_set(second)
        await bench.wait(bench.post_commit())
        await bench.run(int(bench.rng.integers(16, 30)))

    # commits landing on consecutive words
    gaps = np.diff(bench.commits)
    bench.expect(gaps.min() == 2, "closest commits in cycles", 2,
                 int(gaps.min()))
    bench.finish()
