# =============================================================================
# test_mlse.py : sequence detector mode, commits and mode switches
# =============================================================================

from dataclasses import replace

import cocotb
import numpy as np

from nt_ref import MODE_DFE, MODE_MLSE, SEAM_D, SRC_PRBS31, CoefSet
from nt_tb import N_SYM, TX_TO_RX, Bench

SEED = 801

# Sets that equalize a main 18, post 3 FIR in loopback
DFE_SET = CoefSet(h1=24, level=(-432, -144, 144, 432))
MLSE_SET = replace(DFE_SET, mode=MODE_MLSE, a=43)
MLSE_HALF = replace(MLSE_SET.with_main(0, 64), h1=12,
                    level=(-216, -72, 72, 216))

# Reversed levels make the nearest-path search decide 3 - q, so a word given
# the wrong set shows
MLSE_MIRRORED = replace(MLSE_SET, level=(432, 144, -144, -432))


def word_key(bits):
    return np.packbits(np.asarray(bits, dtype=np.uint8),
                       bitorder="little").tobytes()


def received_indices(bench, since):
    """Receive word index of every valid host word, from the sent bits."""
    sent = {word_key(bits): number + TX_TO_RX
            for number, bits in enumerate(bench.lane.tx_words)}
    found = []
    for entry in bench.log:
        if entry.cycle < since or not entry.rx_valid:
            continue
        key = entry.rx_data.to_bytes(N_SYM // 4, "little")
        found.append((entry.cycle, sent.get(key)))
    return found


async def loopback_bench(dut, name, seed, max_cycles, precode_on):
    bench = Bench.deferring(dut, name, seed, max_cycles)
    bench.adc_source = lambda cycle: bench.random_adc()
    await bench.start()
    await bench.set_fir(main=18, post1=3)
    await bench.set_ctrl(loopback=1, tx_src=SRC_PRBS31, tx_precode=precode_on,
                         rx_precode=precode_on)
    return bench


def check_clean(bench, since, label):
    """Every valid word from cycle since carries the sent bits."""
    found = received_indices(bench, since)
    bad = [(cycle, index) for cycle, index in found if index is None]
    bench.expect(not bad, f"{label}: host words not matching any sent word",
                 "none", bad[:3])
    return found


@cocotb.test()
async def test_mlse_loopback(dut):
    """MLSE mode through loopback, precoding off and on, error-free."""
    for precode_on in (0, 1):
        bench = await loopback_bench(dut, f"test_mlse_loopback/{precode_on}",
                                     SEED + precode_on, 400, precode_on)
        first = await bench.commit(MLSE_SET)
        await bench.run(120)
        found = check_clean(bench, first + 30, f"precode {precode_on}")
        indices = [index for _, index in found]
        bench.expect(indices == list(range(indices[0], indices[0] +
                                           len(indices))),
                     "consecutive MLSE words", "consecutive", indices[:8])
        bench.finish()


@cocotb.test()
async def test_mlse_random(dut):
    """Random MLSE sets on random ADC words in the FFE range."""
    bench = Bench.deferring(dut, "test_mlse_random", SEED + 10, 1400)
    bench.adc_source = lambda cycle: bench.random_adc(-64, 63)
    await bench.start()
    for index in range(6):
        await bench.set_ctrl(rx_precode=index % 2)
        coef = CoefSet.random(bench.rng, mode=MODE_MLSE,
                              main_pos=int(bench.rng.integers(0, 8)),
                              level_spread="wide" if index == 5 else None)
        await bench.commit(coef)
        await bench.run(40)
    bench.finish()


@cocotb.test()
async def test_mlse_commit_under_traffic(dut):
    """Three MLSE sets at random cycles, each word decided with its own."""
    bench = await loopback_bench(dut, "test_mlse_commit_under_traffic",
                                 SEED + 20, 1200, 0)
    first = await bench.commit(MLSE_SET)
    await bench.run(30)
    sets = [MLSE_HALF, MLSE_MIRRORED, MLSE_SET, MLSE_MIRRORED]
    for index in range(12):
        await bench.run(int(bench.rng.integers(0, 30)))
        bench.post_set(sets[index % 4])
        await bench.wait(bench.post_commit())
    await bench.run(30)

    # windows next to a mirror change straddle two mirrored trellises
    checked = 0
    for cycle, index, data in bench.valid_words():
        mirrored = [bench.banks.live_at(word).level[0] > 0
                    for word in (index - 1, index, index + 1)]
        if index < first + 30 or len(set(mirrored)) > 1:
            continue
        bits = bench.sent_word(index)
        if mirrored[1]:
            bits = bits.copy()
            bits[1::2] ^= 1
        bench.expect(data.to_bytes(N_SYM // 4, "little") == word_key(bits),
                     f"word {index} (cycle {cycle}) against the sent bits",
                     word_key(bits).hex()[:16],
                     data.to_bytes(N_SYM // 4, "little").hex()[:16])
        checked += 1
    bench.expect(checked > 200, "words checked", "> 200", checked)
    bench.finish()


@cocotb.test()
async def test_mlse_mode_switch(dut):
    """DFE to MLSE and back under traffic: seams exactly as specified."""
    for precode_on in (0, 1):
        bench = await loopback_bench(dut, f"test_mlse_mode_switch/{precode_on}",
                                     SEED + 30 + precode_on, 900, precode_on)
        await bench.commit(DFE_SET)
        await bench.run(int(bench.rng.integers(25, 40)))

        for coef, dropped in ((MLSE_SET, [0]),
                              (DFE_SET, list(range(-SEAM_D, SEAM_D + 1)))):
            since = bench.cycle
            seam_word = await bench.commit(coef)
            await bench.run(int(bench.rng.integers(40, 60)))
            label = (f"switch to mode {coef.mode} at word {seam_word}, "
                     f"precode {precode_on}")

            # valid-low cycles between the two runs of valid words
            window = [entry for entry in bench.log if entry.cycle > since]
            low = [entry.cycle for entry in window if not entry.rx_valid]
            bench.expect(len(low) == SEAM_D + 1 and
                         low == list(range(low[0], low[0] + SEAM_D + 1)),
                         f"{label}: valid-low cycles", SEAM_D + 1, low)

            # words in order, none repeated, exactly the seam words lost
            found = check_clean(bench, since + 1, label)
            indices = [index for _, index in found]
            span = range(indices[0], indices[-1] + 1)
            missing = sorted(set(span) - set(indices))
            wanted = [seam_word + offset for offset in dropped]
            bench.expect(indices == sorted(set(indices)),
                         f"{label}: words in order without repeats",
                         "increasing", indices)
            bench.expect(missing == wanted, f"{label}: dropped words",
                         wanted, missing)
        bench.finish()


@cocotb.test()
async def test_mlse_mode_switch_h2(dut):
    """Loops off: MLSE with h2 not zero stays DFE, h2 = 0 switches, and back."""
    bench = await loopback_bench(dut, "test_mlse_mode_switch_h2", SEED + 40,
                                 1000, 0)
    regs = bench.regs

    # residual second post-cursor of 3 h2 = 24 against a half spacing of 144
    dfe_set = replace(DFE_SET, h2=8)
    await bench.commit(dfe_set)
    await bench.run(int(bench.rng.integers(25, 40)))

    # a set in MLSE mode with h2 not zero is held in DFE mode while no loop runs
    since = bench.cycle
    first = await bench.commit(replace(MLSE_SET, h2=8))
    await bench.run(60)
    low = [entry.cycle for entry in bench.log
           if entry.cycle > since and not entry.rx_valid]
    bench.expect(not low, f"o_rx_valid with the MLSE set of h2 8 committed for "
                 f"word {first} and the loops off", "high", low)
    found = check_clean(bench, since + 1, "pending MLSE set")
    indices = [index for _, index in found]
    bench.expect(indices == list(range(indices[0], indices[0] + len(indices))),
                 "consecutive words while the switch is pending", "consecutive",
                 indices[:8])
    modes = {bank: regs.get("BANK_CFG", "MODE", await bench.read(
        regs.bank(bank, "CFG"))) for bank in ("LIVE", "COMMITTED")}
    bench.expect(modes == {"LIVE": MODE_DFE, "COMMITTED": MODE_MLSE},
                 "MODE of LIVE and COMMITTED while the switch is pending",
                 {"LIVE": MODE_DFE, "COMMITTED": MODE_MLSE}, modes)

    # h2 = 0 switches at once, and the way back with h2 not zero is seamless
    for coef, dropped in ((MLSE_SET, [0]),
                          (dfe_set, list(range(-SEAM_D, SEAM_D + 1)))):
        since = bench.cycle
        seam_word = await bench.commit(coef)
        await bench.run(int(bench.rng.integers(40, 60)))
        label = f"switch to mode {coef.mode} with h2 {coef.h2} at word {seam_word}"

        window = [entry for entry in bench.log if entry.cycle > since]
        low = [entry.cycle for entry in window if not entry.rx_valid]
        bench.expect(len(low) == SEAM_D + 1 and
                     low == list(range(low[0], low[0] + SEAM_D + 1)),
                     f"{label}: valid-low cycles", SEAM_D + 1, low)
        found = check_clean(bench, since + 1, label)
        indices = [index for _, index in found]
        missing = sorted(set(range(indices[0], indices[-1] + 1)) - set(indices))
        wanted = [seam_word + offset for offset in dropped]
        bench.expect(missing == wanted, f"{label}: dropped words", wanted, missing)
    bench.finish()
