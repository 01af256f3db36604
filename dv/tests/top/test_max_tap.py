# =============================================================================
# test_max_tap.py : maximum DFE tap, error bursts and the FFE rails
# =============================================================================

from dataclasses import replace

import cocotb
import numpy as np

from nt_ref import MODE_DFE, RESET_SET, SRC_PRBS31, CoefSet, feedback
from nt_tb import N_SYM, Bench

SEED = 401
H1_LIMITS = (511, -512)
H2_LIMITS = (511, -512)
H2_PAIRS = tuple((h1, h2) for h1 in (0,) + H1_LIMITS for h2 in H2_LIMITS)

# seed pair left by a clean set, first sample of the next word, h1, h2 and
# the decision and error of that symbol (y = 4 x with the loopback set)
WIDE_CASES = (
    ((3, 3), 50, 511, 200, 0, -1703),
    ((0, 0), 50, -512, -200, 0, -1706),
    ((3, 3), -50, -512, -512, 3, 2047),
    ((3, 0), -128, 511, -512, 0, -2048),
)
SEED_SAMPLE = (-128, -40, 40, 127)      # sample that a clean set decides as q


def error_words(bench, first_word, end_word=None):
    """Valid host words from first_word up to end_word that differ from the
    sent bits."""
    wrong = 0
    for _, index, data in bench.valid_words():
        if index < first_word or (end_word is not None and index >= end_word):
            continue
        sent = int.from_bytes(np.packbits(bench.sent_word(index),
                                          bitorder="little").tobytes(), "little")
        wrong += int(data != sent)
    return wrong


@cocotb.test()
async def test_max_tap_loopback(dut):
    """h1 at both limits in loopback, precoding on and off."""
    bench = Bench.deferring(dut, "test_max_tap_loopback", SEED, max_cycles=1400)
    await bench.start()
    for precode_on in (0, 1):
        for h1 in H1_LIMITS:
            await bench.set_ctrl(loopback=1, tx_src=SRC_PRBS31,
                                 tx_precode=precode_on, rx_precode=precode_on)
            await bench.commit(CoefSet(h1=h1))
            await bench.run(20)

            # back to a clean set: the bursts must end
            first = await bench.commit(CoefSet())
            await bench.run(40)
            clean = first + 8
            wrong = error_words(bench, clean)
            bench.expect(wrong == 0, f"erroneous words after the clean set "
                         f"from word {clean} (h1 {h1}, precode {precode_on})",
                         0, wrong)
    bench.finish()


@cocotb.test()
async def test_max_tap_random(dut):
    """h1 at both limits with random levels and random ADC words."""
    bench = Bench.deferring(dut, "test_max_tap_random", SEED + 1, max_cycles=1400)
    bench.adc_source = lambda cycle: bench.random_adc()
    await bench.start()
    for precode_on in (0, 1):
        await bench.set_ctrl(rx_precode=precode_on)
        for h1 in H1_LIMITS:
            for spread in (None, "wide"):
                coef = replace(CoefSet.random(bench.rng, mode=MODE_DFE,
                                              level_spread=spread), h1=h1)
                await bench.commit(coef)
                await bench.run(24)
    bench.finish()


@cocotb.test()
async def test_max_tap_rails(dut):
    """FFE output at +511 after a +3 and at -512 after a 0 decision."""
    bench = Bench.deferring(dut, "test_max_tap_rails", SEED + 2, max_cycles=900)
    choices = np.array([-128, -60, -20, 20, 60, 127])
    bench.adc_source = lambda cycle: bench.rng.choice(choices, N_SYM)
    await bench.start()

    rail = replace(CoefSet().with_main(0, 256), h1=150,
                   level=(-300, -100, 100, 300))
    for precode_on in (0, 1):
        await bench.set_ctrl(rx_precode=precode_on)
        first = await bench.commit(rail)
        await bench.run(30)

        high = low = 0
        for index in range(first, bench.cycle - 15):
            record = bench.lane.records[index]
            previous = np.concatenate(([record.seed[0]], record.dfe[:-1]))
            high += int(np.count_nonzero((record.y == 511) & (previous == 3)))
            low += int(np.count_nonzero((record.y == -512) & (previous == 0)))
        bench.expect(high > 0 and low > 0,
                     "rail symbols checked (+511 after 3, -512 after 0)",
                     "> 0 each", (high, low))
    bench.finish()


async def rollback_count(bench):
    word = await bench.read(bench.regs.addr("SEQ_STATUS"))
    return bench.regs.get("SEQ_STATUS", "ROLLBACKS", word)


@cocotb.test()
async def test_max_tap_h2_loopback(dut):
    """h1 and h2 at their limits in loopback, precoding on and off."""
    bench = Bench.deferring(dut, "test_max_tap_h2_loopback", SEED + 3,
                            max_cycles=2600)
    await bench.start()
    for precode_on in (0, 1):
        for h1, h2 in H2_PAIRS:
            await bench.set_ctrl(loopback=1, tx_src=SRC_PRBS31,
                                 tx_precode=precode_on, rx_precode=precode_on)
            burst = await bench.commit(CoefSet(h1=h1, h2=h2))
            await bench.run(20)

            first = await bench.commit(CoefSet())
            await bench.run(40)
            wrong = error_words(bench, burst + 8, first)
            bench.expect(wrong > 0, f"erroneous words under h1 {h1}, h2 {h2} "
                         f"(precode {precode_on})", "> 0", wrong)
            clean = first + 8
            wrong = error_words(bench, clean)
            bench.expect(wrong == 0, f"erroneous words after the clean set "
                         f"from word {clean} (h1 {h1}, h2 {h2}, precode "
                         f"{precode_on})", 0, wrong)
    rollbacks = await rollback_count(bench)
    bench.expect(rollbacks == 0, "SEQ_STATUS.ROLLBACKS", 0, rollbacks)
    bench.finish()


@cocotb.test()
async def test_max_tap_h2_random(dut):
    """h1 and h2 at their limits with random levels and random ADC words."""
    bench = Bench.deferring(dut, "test_max_tap_h2_random", SEED + 4,
                            max_cycles=3200)
    bench.adc_source = lambda cycle: bench.random_adc()
    await bench.start()
    for precode_on in (0, 1):
        await bench.set_ctrl(rx_precode=precode_on)
        for h1, h2 in H2_PAIRS:
            for spread in (None, "wide"):
                coef = replace(CoefSet.random(bench.rng, mode=MODE_DFE,
                                              level_spread=spread), h1=h1, h2=h2)
                await bench.commit(coef)
                await bench.run(12)
    rollbacks = await rollback_count(bench)
    bench.expect(rollbacks == 0, "SEQ_STATUS.ROLLBACKS", 0, rollbacks)
    bench.finish()


@cocotb.test()
async def test_max_tap_wide_feedback(dut):
    """F(p1, p2) past the 12-bit range on the first symbol after a commit.

    Every word ends with two samples that the clean set decides as the
    case's seed pair and starts with the case's sample, so the first word
    of the wide set sees that seed. An F wrapped to 12 bits decides the
    other outer level in every case, and a saturated one changes the errors
    only.
    """
    bench = Bench.deferring(dut, "test_max_tap_wide_feedback", SEED + 5,
                            max_cycles=1400)
    pattern = {"tail": (127, 127), "head": 50}

    def adc(cycle):
        word = bench.random_adc()
        word[0] = pattern["head"]
        word[-1], word[-2] = pattern["tail"]
        return word

    bench.adc_source = adc
    await bench.start()
    clean = CoefSet()
    for precode_on in (0, 1):
        await bench.set_ctrl(rx_precode=precode_on)
        for seed, head, h1, h2, decision, error in WIDE_CASES:
            pattern["tail"] = (SEED_SAMPLE[seed[0]], SEED_SAMPLE[seed[1]])
            pattern["head"] = head
            await bench.commit(clean)
            await bench.run(6)
            wide = replace(clean, h1=h1, h2=h2, level=RESET_SET.level)
            first = await bench.commit(wide)
            await bench.run(24)

            record = bench.lane.records[first]
            fb = feedback(wide)[seed[0]][seed[1]]
            seen = (record.seed, int(record.y[0]), int(record.dfe[0]),
                    int(record.errors[0]))
            bench.expect(seen == (seed, 4 * head, decision, error),
                         f"model case at word {first} (F {fb}, precode "
                         f"{precode_on}): seed, y, decision, error",
                         (seed, 4 * head, decision, error), seen)
            bench.expect(abs(fb) > 2047, "F outside the 12-bit range", "> 2047",
                         fb)
            bench.expect(record.coef == wide, f"model set of word {first}",
                         wide, record.coef)
    rollbacks = await rollback_count(bench)
    bench.expect(rollbacks == 0, "SEQ_STATUS.ROLLBACKS", 0, rollbacks)
    bench.finish()
