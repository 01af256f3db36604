# =============================================================================
# test_ref_tx.py : transmitter model checks
# =============================================================================

import numpy as np

from nt_ref import (N_ACT, N_ACT_BITS, SRC_HOST, SRC_PRBS15, SRC_PRBS31,
                    SRC_ZERO, Ctrl, Prbs, Transmitter, bits_to_symbols, sat)


def serial_prbs(order, count):
    """Bit-serial Fibonacci generator started from all ones."""
    long, short = {15: (15, 14), 31: (31, 28)}[order]
    history = [1] * long
    out = []
    for _ in range(count):
        bit = history[-long] ^ history[-short]
        history.append(bit)
        out.append(bit)
    return out


def test_prbs_matches_serial_generator():
    for order in (15, 31):
        generator = Prbs(order)
        words = np.concatenate([generator.next_bits() for _ in range(12)])
        assert words.tolist() == serial_prbs(order, 12 * N_ACT_BITS)


def test_prbs15_first_bits_and_period():
    bits = Prbs(15).next_bits(2 * 32767)
    assert bits[:14].tolist() == [0] * 14 and bits[14] == 1
    assert np.array_equal(bits[:32767], bits[32767:])
    assert int(bits[:32767].sum()) == 16384
    for period in (3, 5, 7, 31, 151, 217, 1057, 4681):
        assert not np.array_equal(bits[:32767], bits[period:period + 32767])


def direct_fir(nominal, ctrl, index):
    def symbol(n):
        return nominal[n] if n >= 0 else -3
    total = (ctrl.fir_pre * symbol(index + 1) + ctrl.fir_main * symbol(index)
             + ctrl.fir_post1 * symbol(index - 1)
             + ctrl.fir_post2 * symbol(index - 2))
    return sat(total, 7)


def test_transmitter_stream():
    rng = np.random.default_rng(21)
    for precode_on in (0, 1):
        ctrl = Ctrl(tx_src=SRC_HOST, tx_precode=precode_on, fir_pre=-5,
                    fir_main=17, fir_post1=9, fir_post2=-31)
        tx = Transmitter()
        words = [rng.integers(0, 2, N_ACT_BITS).astype(np.uint8) for _ in range(6)]
        dacs = []
        for word in words:
            _, dac = tx.take(word, ctrl)
            if dac is not None:
                dacs.append(dac)

        gray = np.concatenate([bits_to_symbols(w) for w in words])
        symbols = []
        previous = 0
        for g in gray.tolist():
            previous = (g - previous) % 4 if precode_on else g
            symbols.append(previous)
        nominal = [2 * s - 3 for s in symbols]
        expected = [direct_fir(nominal, ctrl, n) for n in range(5 * N_ACT)]
        assert np.concatenate(dacs).tolist() == expected


def test_sources_and_underrun():
    tx = Transmitter()
    reference15 = Prbs(15)
    reference31 = Prbs(31)
    sources = [SRC_PRBS15, SRC_HOST, SRC_PRBS31, SRC_ZERO, SRC_HOST]
    for src in sources:
        offered = np.ones(N_ACT_BITS, dtype=np.uint8) if src != SRC_HOST else None
        bits, _ = tx.take(offered, Ctrl(tx_src=src))
        p15 = reference15.next_bits()
        p31 = reference31.next_bits()
        expected = {SRC_PRBS15: p15, SRC_PRBS31: p31}.get(
            src, np.zeros(N_ACT_BITS, dtype=np.uint8))
        assert bits.tolist() == expected.tolist()
    assert tx.underruns == 2
