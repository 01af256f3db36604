# =============================================================================
# test_ref_arith.py : rounding, packing, Gray map and precoder checks
# =============================================================================

from fractions import Fraction

import numpy as np

from nt_ref import (GRAY, bits_to_symbols, decode_precode, pack, pack_bits,
                    precode, rnd, sat, symbols_to_bits, unpack, unpack_bits)


def round_away(value):
    """Round half away from zero on an exact fraction."""
    magnitude = abs(value)
    whole = int(magnitude)
    if magnitude - whole >= Fraction(1, 2):
        whole += 1
    return whole if value >= 0 else -whole


def test_rnd_matches_exact_rounding():
    rng = np.random.default_rng(11)
    values = rng.integers(-(1 << 22), 1 << 22, 4000)
    for shift in (1, 5, 8, 11):
        expected = [round_away(Fraction(int(v), 1 << shift)) for v in values]
        assert rnd(values, shift).tolist() == expected
        assert [rnd(int(v), shift) for v in values] == expected


def test_rnd_halves():
    assert rnd(np.array([-48, -16, 16, 48, -15, 15]), 5).tolist() == \
        [-2, -1, 1, 2, 0, 0]


def test_sat_limits():
    assert sat(np.array([-3000, -2048, 2047, 3000]), 12).tolist() == \
        [-2048, -2048, 2047, 2047]
    assert sat(600, 10) == 511 and sat(-600, 10) == -512


def test_pack_round_trip():
    rng = np.random.default_rng(12)
    samples = rng.integers(-128, 128, 160)
    assert unpack(pack(samples, 8), 8, 160, signed=True).tolist() == \
        samples.tolist()
    bits = rng.integers(0, 2, 320).astype(np.uint8)
    word = pack_bits(bits)
    assert unpack_bits(word, 320).tolist() == bits.tolist()
    assert word & 1 == bits[0] and (word >> 319) & 1 == bits[319]


def test_gray_map():
    # b1 b0 = 00, 01, 11, 10 give symbols 0, 1, 2, 3
    bits = np.array([0, 0, 1, 0, 1, 1, 0, 1], dtype=np.uint8)
    assert bits_to_symbols(bits).tolist() == [0, 1, 2, 3]
    assert symbols_to_bits(np.array([0, 1, 2, 3])).tolist() == bits.tolist()
    assert GRAY[GRAY].tolist() == [0, 1, 2, 3]


def test_precoder_prefix_matches_serial():
    rng = np.random.default_rng(13)
    carry = 0
    serial = 0
    for _ in range(20):
        gray = rng.integers(0, 4, 160)
        symbols, carry = precode(gray, carry)
        expected = []
        for g in gray.tolist():
            serial = (g - serial) % 4
            expected.append(serial)
        assert symbols.tolist() == expected
        assert carry == serial


def test_decoder_inverts_precoder():
    rng = np.random.default_rng(14)
    tx_carry = int(rng.integers(0, 4))
    rx_carry = tx_carry
    for _ in range(10):
        gray = rng.integers(0, 4, 160)
        symbols, tx_carry = precode(gray, tx_carry)
        decoded, rx_carry = decode_precode(symbols, rx_carry)
        assert decoded.tolist() == gray.tolist()
