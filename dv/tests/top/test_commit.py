# =============================================================================
# test_commit.py : coefficient commits under traffic
# =============================================================================

from dataclasses import replace

import cocotb
import numpy as np

from nt_ref import MODE_DFE, SRC_PRBS15, CoefSet
from nt_tb import Bench
from nt_tb_channel import record
from nt_tb_echo import TRACK, EchoBench, echo_start
from nt_tb_link import LINK_ALLOWANCE

SEED = 301
ADAPT_UP_LIMIT = 24000      # cycles from SEQ_EN to link-up on the echo channel
ADAPT_SETTLED = 2048        # link-up held before the first commit
ADAPT_COMMITS = 6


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


# =============================================================================
# Second DFE tap
# =============================================================================
TWO_TAP_FIR = {"main": 15, "post1": 3, "post2": 3}


def two_tap_sets():
    """DFE sets for a main 15, post 3, post 3 FIR in loopback.

    y = 120 a(n) + 24 a(n-1) + 24 a(n-2), so the full set cancels both
    post-cursors, the one-tap set leaves 72 at most of a half spacing of 120
    and still decides right, and the mirrored set decides 3 - q.
    """
    full = CoefSet(h1=24, h2=24, level=(-360, -120, 120, 360))
    half = replace(full.with_main(0, 64), h1=12, h2=12,
                   level=(-180, -60, 60, 180))
    one_tap = replace(full, h2=0)
    mirrored = replace(full.with_main(0, -128), level=(360, 120, -120, -360))
    return full, half, one_tap, mirrored


@cocotb.test()
async def test_commit_h2_loopback(dut):
    """Sets with and without h2 committed at random cycles, no adaptation."""
    bench = Bench.deferring(dut, "test_commit_h2_loopback", SEED + 2,
                            max_cycles=2000)
    await bench.start()
    full, half, one_tap, mirrored = two_tap_sets()
    await bench.set_fir(**TWO_TAP_FIR)
    await bench.set_ctrl(loopback=1, tx_src=SRC_PRBS15)
    await bench.commit(full)
    start = bench.cycle + 4

    sets = [half, mirrored, one_tap, full, mirrored, half]
    for index in range(18):
        await bench.run(int(bench.rng.integers(0, 24)))
        bench.post_set(sets[index % len(sets)])
        await bench.wait(bench.post_commit())
    await bench.run(20)

    checked = 0
    for cycle, index, data in bench.valid_words():
        if index < start or mirror_change(bench, index):
            continue
        expected = expected_word(bench, index)
        coef = bench.banks.live_at(index)
        bench.expect(data == expected, f"word {index} (cycle {cycle}, h1 "
                     f"{coef.h1}, h2 {coef.h2}) against the sent PRBS-15 bits",
                     hex(expected)[:18], hex(data)[:18])
        checked += 1
    h2_values = {coef.h2 for _, coef in bench.banks.changes}
    bench.expect(h2_values >= {0, 12, 24}, "h2 values committed",
                 {0, 12, 24}, h2_values)
    bench.expect(checked > 300, "words checked", "> 300", checked)
    bench.finish()


@cocotb.test()
async def test_commit_h2_back_to_back(dut):
    """Random sets with random h2 on random words, H2 alone between commits."""
    bench = Bench.deferring(dut, "test_commit_h2_back_to_back", SEED + 3,
                            max_cycles=2000)
    bench.adc_source = lambda cycle: bench.random_adc(-64, 63)
    await bench.start()
    dfe_addr = bench.regs.bank("SHADOW", "DFE")

    def random_set():
        coef = CoefSet.random(bench.rng, mode=MODE_DFE)
        return replace(coef, h2=int(bench.rng.integers(-512, 512)))

    edges = iter(((511, 511), (-512, -512), (511, -512), (-512, 511)))
    for round_number in range(8):
        first = random_set()
        second = random_set()
        if round_number % 2:
            h1, h2 = next(edges)
            second = replace(second, h1=h1, h2=h2)
        await bench.commit(first)
        await bench.wait(bench.post_commit())
        await bench.run(int(bench.rng.integers(0, 8)))

        # H2 lanes alone between two commits: the second commit carries it
        bench.post(dfe_addr, (second.h2 & 0x3FF) << 16, strobe=0b1100)
        bench.post_commit()
        bench.post_set(second)
        await bench.wait(bench.post_commit())
        await bench.run(int(bench.rng.integers(16, 30)))

    committed = [coef.h2 for _, coef in bench.banks.changes]
    bench.expect(511 in committed and -512 in committed,
                 "h2 at 511 and -512 committed", "both", committed)
    gaps = np.diff(bench.commits)
    bench.expect(gaps.min() == 2, "closest commits in cycles", 2,
                 int(gaps.min()))
    bench.finish()


@cocotb.test()
async def test_commit_h2_adapting(dut):
    """Lane up on the echo channel, h2 changed by host commits while adapting."""
    name = "test_commit_h2_adapting"
    bench = EchoBench(dut, name, SEED + 4, 40000, two_tap=True)
    enable = await echo_start(bench)
    rise = await bench.wait_link(ADAPT_SETTLED, ADAPT_UP_LIMIT + ADAPT_SETTLED)
    if rise is None:
        bench.fail(f"{name}: o_link_up within {ADAPT_UP_LIMIT} cycles of "
                   f"SEQ_EN in cycle {enable}, held {ADAPT_SETTLED} cycles",
                   "link-up", f"none (polled states {bench.state_trace()[-10:]})")
    rollbacks = (await bench.seq_status())["ROLLBACKS"]
    first = bench.cycle

    # h2 of each commit within 6 codes of the adapted value on either side,
    # because the tracking window is too long to undo a walk of the steps
    commits = []
    base = None
    for number in range(ADAPT_COMMITS):
        live = await bench.live()
        base = live.h2 if base is None else base
        step = int(bench.rng.integers(2, 7)) * (1 if number % 2 else -1)
        coef = replace(live, h2=base + step)
        transfer = await bench.commit_set(coef)
        commits.append((transfer.access_cycle + 1, live.h2, coef.h2))
        await bench.run_cycles(int(bench.rng.integers(400, 900)))
        seen = await bench.read(bench.regs.bank("COMMITTED", "DFE"))
        bench.expect(seen == coef.bank_words()[24], "COMMITTED.DFE after the "
                     f"commit applied in {commits[-1][0]}",
                     hex(coef.bank_words()[24]), hex(seen))
    status = await bench.seq_status()

    failures = []
    low = [cycle for cycle in range(first, bench.cycle) if not bench.links[cycle]]
    if low:
        failures.append(f"o_link_up high through the commits: low in {low[:4]}")
    invalid = bench.valid_low_while_up(first)
    if invalid:
        failures.append(f"o_rx_valid high while the mode stays DFE: low in "
                        f"{invalid[:6]}")
    steps = [step for step in bench.far_word_steps(first, bench.cycle)
             if step[1] != 1]
    if steps:
        failures.append(f"consecutive far-end words: (cycle, step) {steps[:4]}")
    wrong = bench.wrong_words(rise)
    if wrong:
        failures.append(f"every host word error-free while o_link_up has been "
                        f"high for more than {LINK_ALLOWANCE} cycles: "
                        f"{len(wrong)} words not clean, first in {wrong[:6]}")
    if status["STATE"] != TRACK or status["ROLLBACKS"] != rollbacks:
        failures.append(f"SEQ_STATUS after the commits in TRACK with "
                        f"{rollbacks} rollbacks: {status}")
    if not bench.model_words:
        failures.append("host words compared with the closed lane model: none")
    figures = {"seed": bench.seed, "rise": rise,
               "commits (cycle, live h2, committed h2)": str(commits),
               "rate": round(bench.rate(), 1), "model_words": bench.model_words}
    record("commit.json", name, figures)
    dut._log.info(f"{name}: {figures}")
    if failures:
        bench.fail(name, "every criterion", "; ".join(failures))
