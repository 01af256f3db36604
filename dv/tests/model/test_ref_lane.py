# =============================================================================
# test_ref_lane.py : end-to-end lane model checks
# =============================================================================

from dataclasses import replace

import numpy as np
import pytest

from nt_ref import (DFE_DEPTH, GRAY, MODE_DFE, MODE_MLSE, N_ACT_BITS, N_ACT,
                    SEAM_D, SRC_HOST, SRC_PRBS15, SRC_PRBS31, CoefSet, Ctrl,
                    Lane, bits_to_symbols, symbol_latency, symbols_to_bits)

# receive word w carries the transmit word taken in cycle w - 3
TX_TO_RX = 4


def run(lane, cycles, ctrl, live_of=None, host=None):
    outputs = []
    for _ in range(cycles):
        cycle = lane.cycle
        live = live_of(cycle) if live_of else CoefSet()
        bits = host(cycle) if host else None
        outputs.append(lane.step(tx_bits=bits, ctrl=ctrl, live=live))
    return outputs


def expected_bits(tx_bits, invert, precode_on):
    gray = bits_to_symbols(tx_bits)
    if invert and precode_on:
        gray = (2 - gray) % 4
    elif invert:
        gray = 3 - gray
    return symbols_to_bits(gray)


def host_source(seed):
    rng = np.random.default_rng(seed)
    cache = {}

    def host(cycle):
        if cycle not in cache:
            cache[cycle] = rng.integers(0, 2, N_ACT_BITS).astype(np.uint8)
        return cache[cycle]
    return host


@pytest.mark.parametrize("src", [SRC_HOST, SRC_PRBS15, SRC_PRBS31])
@pytest.mark.parametrize("precode_on", [0, 1])
@pytest.mark.parametrize("invert", [0, 1])
def test_loopback_returns_host_bits(src, precode_on, invert):
    lane = Lane()
    ctrl = Ctrl(loopback=1, tx_src=src, tx_precode=precode_on,
                rx_precode=precode_on, rx_invert=invert)
    outputs = run(lane, 60, ctrl, host=host_source(61))
    checked = 0
    for out in outputs:
        if not out.rx_valid or out.rx_index < TX_TO_RX + 1:
            continue
        sent = lane.tx_words[out.rx_index - TX_TO_RX]
        assert out.rx_bits.tolist() == \
            expected_bits(sent, invert, precode_on).tolist()
        checked += 1
    assert checked == 60 - DFE_DEPTH - 1 - TX_TO_RX - 1


def test_loopback_sample_is_twice_dac():
    lane = Lane()
    ctrl = Ctrl(loopback=1, tx_src=SRC_PRBS31, fir_pre=-4, fir_main=30,
                fir_post1=12, fir_post2=-7)
    outputs = run(lane, 12, ctrl)
    for out in outputs:
        record = lane.records[out.cycle]
        assert record.samples.tolist() == (2 * out.dac).tolist()
    assert outputs[-1].dac.min() >= -64 and outputs[-1].dac.max() <= 63


def test_first_valid_word_and_dac_start():
    lane = Lane()
    outputs = run(lane, 20, Ctrl(tx_src=SRC_PRBS15))
    valid = [out.cycle for out in outputs if out.rx_valid]
    assert valid[0] == DFE_DEPTH + 1 and outputs[valid[0]].rx_index == 0
    assert [out.tx_ready for out in outputs[:3]] == [0, 1, 1]
    assert not outputs[3].dac.any() and outputs[4].dac.any()


def switch_run(first_mode, second_mode, switch, precode_on, cycles=70):
    lane = Lane()
    ctrl = Ctrl(loopback=1, tx_src=SRC_PRBS31, tx_precode=precode_on,
                rx_precode=precode_on)

    def live_of(cycle):
        return CoefSet(mode=first_mode if cycle < switch else second_mode)
    return lane, run(lane, cycles, ctrl, live_of=live_of)


@pytest.mark.parametrize("precode_on", [0, 1])
def test_mode_switch_seams(precode_on):
    for first, second, dropped in ((MODE_DFE, MODE_MLSE, [0]),
                                   (MODE_MLSE, MODE_DFE,
                                    list(range(-SEAM_D, SEAM_D + 1)))):
        switch = 30
        lane, outputs = switch_run(first, first, 0, precode_on)
        start_first = [o.cycle for o in outputs if o.rx_valid][0]
        lane, outputs = switch_run(first, second, switch, precode_on)
        indices = [o.rx_index for o in outputs if o.rx_valid]
        missing = sorted(set(range(indices[0], indices[-1])) - set(indices))
        assert missing == [switch + d for d in dropped]
        assert indices == sorted(indices) and len(set(indices)) == len(indices)

        low = [o.cycle for o in outputs
               if not o.rx_valid and o.cycle > start_first]
        assert len(low) == SEAM_D + 1
        assert low == list(range(low[0], low[0] + SEAM_D + 1))

        for out in outputs:
            if out.rx_valid and out.rx_index >= TX_TO_RX + 1:
                sent = lane.tx_words[out.rx_index - TX_TO_RX]
                assert out.rx_bits.tolist() == sent.tolist(), out.rx_index


@pytest.mark.parametrize("precode_on", [0, 1])
def test_mode_changes_four_words_apart(precode_on):
    # MLSE from word s, DFE from s + 4, MLSE from s + 8. Word s + 3 leaves
    # the MLSE path after DFE words s + 4 and s + 5 were decoded, so it is
    # dropped with the rest of s to s + 8 except s + 5.
    start = 30
    lane = Lane()
    ctrl = Ctrl(loopback=1, tx_src=SRC_PRBS31, tx_precode=precode_on,
                rx_precode=precode_on)

    def live_of(cycle):
        if start <= cycle < start + 4 or cycle >= start + 8:
            return CoefSet(mode=MODE_MLSE)
        return CoefSet()
    outputs = run(lane, 80, ctrl, live_of=live_of)
    indices = [o.rx_index for o in outputs if o.rx_valid]
    kept = [index for index in indices if start - 2 <= index <= start + 10]
    assert kept == [start - 2, start - 1, start + 5, start + 9, start + 10]
    assert indices == list(range(indices[0], start)) + [start + 5] \
        + list(range(start + 9, indices[-1] + 1))

    for out in outputs:
        if out.rx_valid and out.rx_index >= TX_TO_RX + 1:
            sent = lane.tx_words[out.rx_index - TX_TO_RX]
            assert out.rx_bits.tolist() == sent.tolist(), out.rx_index


def isi_sets():
    """Sets that equalize a main 18, post 3 transmit FIR in loopback."""
    full = CoefSet(h1=24, level=(-432, -144, 144, 432))
    half = replace(full.with_main(0, 64), h1=12, level=(-216, -72, 72, 216))
    shifted = replace(full.with_main(3), h1=24)
    mlse = replace(full, mode=MODE_MLSE, a=43)
    mlse_half = replace(half, mode=MODE_MLSE, a=43)
    return full, half, shifted, mlse, mlse_half


@pytest.mark.parametrize("modes", ["dfe", "mlse"])
def test_commit_under_traffic(modes):
    full, half, _, mlse, mlse_half = isi_sets()
    sets = [full, half] if modes == "dfe" else [mlse, mlse_half]
    rng = np.random.default_rng(62)
    changes = sorted(rng.choice(np.arange(20, 110), 6, replace=False).tolist())

    def live_of(cycle):
        return sets[sum(cycle >= c for c in changes) % 2]

    lane = Lane()
    ctrl = Ctrl(loopback=1, tx_src=SRC_PRBS15, fir_main=18, fir_post1=3)
    outputs = run(lane, 140, ctrl, live_of=live_of)
    checked = 0
    for out in outputs:
        if out.rx_valid and out.rx_index >= TX_TO_RX + 1:
            sent = lane.tx_words[out.rx_index - TX_TO_RX]
            assert out.rx_bits.tolist() == sent.tolist(), out.rx_index
            checked += 1
    assert checked > 90

    # one word scored with its neighbour's set errs, so the sets matter
    record = lane.records[changes[0]]
    other = lane.records[changes[0] - 1].coef
    assert record.coef != other


def test_reset_restarts_every_loop():
    lane = Lane()
    ctrl = Ctrl(loopback=1, tx_src=SRC_PRBS31, tx_precode=1, rx_precode=1)
    first = run(lane, 45, ctrl)
    lane.reset()
    second = run(lane, 45, ctrl)
    for a, b in zip(first, second):
        assert a.rx_valid == b.rx_valid and a.dac.tolist() == b.dac.tolist()
        if a.rx_valid:
            assert a.rx_bits.tolist() == b.rx_bits.tolist()


@pytest.mark.parametrize("mode", [MODE_DFE, MODE_MLSE])
@pytest.mark.parametrize("main_pos", [0, 7])
def test_marker_latency(mode, main_pos):
    live = CoefSet(mode=mode).with_main(main_pos)
    for sample in (0, N_ACT // 2, N_ACT - 8, N_ACT - 7, N_ACT - 1):
        lane = Lane()
        marker_cycle = 30
        found = []
        for _ in range(70):
            adc = np.full(N_ACT, 42)
            if lane.cycle == marker_cycle:
                adc[sample] = -126
            out = lane.step(adc=adc, live=replace(live, mode=mode) if
                            lane.cycle >= 0 else live)
            if out.rx_valid and out.cycle > 25:
                symbols = GRAY[2 * out.rx_bits[1::2] + out.rx_bits[0::2]]
                for index in np.flatnonzero(symbols == 0):
                    found.append((out.cycle, int(index)))
        assert len(found) == 1
        cycle, index = found[0]
        assert index == (sample + main_pos) % N_ACT
        assert cycle - marker_cycle == symbol_latency(mode, main_pos, sample)
        assert cycle - marker_cycle <= (16 if mode == MODE_DFE else 22)
