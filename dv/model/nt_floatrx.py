# =============================================================================
# nt_floatrx.py : double-precision FFE, DFE and Viterbi receiver
# =============================================================================

import numpy as np
from scipy.linalg import solve, toeplitz

from nt_channel import BAUD, RATE_BAUD, Channel

TAPS = 24
MAIN_POSITIONS = 8
LEVELS = np.array([-3.0, -1.0, 1.0, 3.0])
SYMBOL_POWER = 5.0
QUANT_NOISE = 1.0 / 12.0

# accuracy operating point: noise is set per mode for a model SER near 1e-4,
# in DFE mode for the one-tap and the two-tap receiver
CTLE_CODE = 8
VGA_CODE = 32
NOISE = {"dfe": 0.042, "mlse": 0.0485}
NOISE_TWO_TAP = 0.045

# the same operating points on the 25 dB class at 53.125 GHz (R212)
NOISE_R212 = {"dfe": 0.0435, "mlse": 0.050}
NOISE_TWO_TAP_R212 = 0.0465
PEAK = 384

# reflection two UI behind the direct path, noise for a two-tap SER near 1e-4
ECHO_CHANNEL = {"loss_db": 25.0, "echo_ui": 2.0, "echo_gain": 0.5,
                "noise_rms": 0.040}

# segment length of the serial decision chains
SEGMENT = 64

# block formats
TAP_MIN, TAP_MAX = -512, 511
FFE_SHIFT = 5
A_FRAC = 8
A_MAX = 255


# -----------------------------------------------------------------------------
# MMSE solution
# -----------------------------------------------------------------------------
def symbol_response(channel, ctle_code, vga_code, phase, fir=(0.0, 1.0, 0.0)):
    """UI-spaced response in ADC LSB per level unit, index 0 at -PRE UI."""
    return channel.vga_gain(vga_code) * channel.sampled(ctle_code, phase, fir)


def noise_lags(channel, ctle_code, vga_code, count=TAPS):
    """Noise autocorrelation at the ADC in LSB squared, with quantization."""
    lags = np.arange(count)
    out = channel.vga_gain(vga_code) ** 2 * channel.noise_autocorrelation(ctle_code, lags)
    out[0] += QUANT_NOISE
    return out


def solve_mmse(response, noise, main, pre, taps=TAPS, dfe_taps=1):
    """Joint MMSE of the FFE taps and dfe_taps post-cursors, unit target.

    response[i] is the response i - pre UI after a symbol's main-cursor
    sample. The result holds the taps, the equalized main cursor, first and
    second post-cursor and first pre-cursor, and the unbiased SNR. With one
    DFE tap the second post-cursor is left to the FFE, and post2 is its
    residual.
    """
    # row k: output n + main sees x(n + main - k); column r: symbol n - r
    span = len(response)
    reach = np.arange(-taps - pre, span)
    index = main - np.arange(taps)[:, None] + reach[None, :] + pre
    inside = (index >= 0) & (index < span)
    matrix = np.where(inside, response[np.clip(index, 0, span - 1)], 0.0)
    cursor = int(np.nonzero(reach == 0)[0][0])

    r_xx = SYMBOL_POWER * matrix @ matrix.T + toeplitz(noise[:taps])
    size = taps + dfe_taps
    gram = np.zeros((size, size))
    gram[:taps, :taps] = r_xx
    for tap in range(dfe_taps):
        r_post = SYMBOL_POWER * matrix[:, cursor + 1 + tap]
        gram[:taps, taps + tap] = r_post
        gram[taps + tap, :taps] = r_post
        gram[taps + tap, taps + tap] = SYMBOL_POWER
    cross = np.zeros(size)
    cross[:taps] = SYMBOL_POWER * matrix[:, cursor]
    weights = solve(gram, cross, assume_a="pos")
    taps_out = weights[:taps]

    equalized = taps_out @ matrix
    main_gain = equalized[cursor]
    post = equalized[cursor + 1]
    residual = equalized.copy()
    residual[cursor:cursor + 1 + dfe_taps] = 0.0
    distortion = SYMBOL_POWER * np.sum(residual ** 2)
    noise_power = taps_out @ toeplitz(noise[:taps]) @ taps_out
    return {
        "taps": taps_out,
        "main_gain": main_gain,
        "post": post,
        "post2": equalized[cursor + 2],
        "dfe_taps": dfe_taps,
        "pre": equalized[cursor - 1],
        "mse": SYMBOL_POWER - cross @ weights,
        "snr_db": 10 * np.log10(main_gain ** 2 * SYMBOL_POWER / (distortion + noise_power)),
        "sigma": np.sqrt(distortion + noise_power),
        "matrix": matrix,
        "cursor": cursor,
    }


def pi_steps(channel):
    """PI steps per UI at the channel's baud rate, 1/64 of the 53.125 GBd UI
    each."""
    return int(round(64 * BAUD / channel.baud))


def best_setting(channel, ctle_code, vga_code, fir=(0.0, 1.0, 0.0),
                 phases=None, mains=range(MAIN_POSITIONS), dfe_taps=1):
    """Phase (UI) and main-cursor position with the highest unbiased SNR.

    The phases searched are those of the PI codes of one UI."""
    steps = pi_steps(channel)
    phases = np.arange(steps) / steps if phases is None else phases
    noise = noise_lags(channel, ctle_code, vga_code)
    best = None
    for phase in phases:
        response = symbol_response(channel, ctle_code, vga_code, phase, fir)
        for main in mains:
            result = solve_mmse(response, noise, main, channel.PRE,
                                dfe_taps=dfe_taps)
            if best is None or result["snr_db"] > best["snr_db"]:
                best = dict(result, phase=phase, main=main)
    return best


# -----------------------------------------------------------------------------
# Receiver
# -----------------------------------------------------------------------------
def ffe(samples, taps):
    """y(j) = sum c(k) x(j - k), samples before the first are zero."""
    return np.convolve(samples, taps)[:len(samples)]


def chain_states(table, state):
    """States after each row of a next-state table, from a start state.

    table[n, s] is the state after row n from state s before it. Segments of
    SEGMENT rows are followed from every start state at once, then joined
    one after the other, so the Python loop runs once per segment instead of
    once per row.
    """
    count, width = table.shape
    segments = -(-count // SEGMENT)
    padded = np.empty((segments * SEGMENT, width), dtype=np.int64)
    padded[:count] = table
    padded[count:] = np.arange(width)
    by_row = padded.reshape(segments, SEGMENT, width).transpose(1, 0, 2).copy()

    # states of every segment from each of its start states
    offset = (width * np.arange(segments))[:, None]
    paths = np.empty((SEGMENT, segments, width), dtype=np.int64)
    current = offset + np.arange(width)
    for row in range(SEGMENT):
        paths[row] = by_row[row].ravel()[current]
        current = offset + paths[row]

    # start state of each segment from the end of the one before
    starts = np.empty(segments, dtype=np.int64)
    ends = paths[-1].tolist()
    for segment in range(segments):
        starts[segment] = state
        state = ends[segment][state]
    return paths[:, np.arange(segments), starts].T.reshape(-1)[:count]


def select_chain(equalized, candidates, first=0, chunk=1 << 16):
    """Serial decisions from per-symbol candidates, one per previous decision.

    candidates(block) gives an array of shape (len(block), 4) whose column p
    is the decision of each symbol after a previous decision p. first is the
    decision before the first symbol.
    """
    out = np.empty(len(equalized), dtype=np.int8)
    last = first
    for start in range(0, len(equalized), chunk):
        block = equalized[start:start + chunk]
        decided = chain_states(np.asarray(candidates(block)), last)
        out[start:start + len(block)] = decided
        last = int(decided[-1])
    return out


def dfe(equalized, main_gain, post, first=0, chunk=1 << 16):
    """Serial one-tap DFE on the unit levels scaled by main_gain."""
    levels = main_gain * LEVELS
    thresholds = 0.5 * (levels[1:] + levels[:-1])
    feedback = post * LEVELS

    def candidates(block):
        return np.stack(
            [np.searchsorted(thresholds, block - feedback[p]) for p in range(4)], axis=1)

    return select_chain(equalized, candidates, first, chunk)


def select_pairs(equalized, candidates, first=(0, 0), chunk=1 << 16):
    """Serial decisions from per-symbol candidates, one per previous pair.

    candidates(block) gives an array of shape (len(block), 16) whose column
    4 p1 + p2 is the decision of each symbol after d(n-1) = p1 and
    d(n-2) = p2. first is the pair before the first symbol.
    """
    older = np.arange(16) // 4
    out = np.empty(len(equalized), dtype=np.int8)
    state = 4 * first[0] + first[1]
    for start in range(0, len(equalized), chunk):
        block = equalized[start:start + chunk]
        states = chain_states(4 * np.asarray(candidates(block)) + older, state)
        out[start:start + len(block)] = states >> 2
        state = int(states[-1])
    return out


def dfe_two_tap(equalized, main_gain, post, post2, first=(0, 0), chunk=1 << 16):
    """Serial two-tap DFE, feedback post s(d(n-1)) + post2 s(d(n-2))."""
    levels = main_gain * LEVELS
    thresholds = 0.5 * (levels[1:] + levels[:-1])
    feedback = (post * LEVELS[:, None] + post2 * LEVELS[None, :]).reshape(16)

    def candidates(block):
        return np.searchsorted(thresholds, np.asarray(block)[:, None] - feedback[None, :])

    return select_pairs(equalized, candidates, first, chunk)


def viterbi(equalized, expected, chunk=1 << 16):
    """Full-length serial Viterbi, squared Euclidean metric.

    expected[p, q] is the noiseless output for previous symbol p and symbol q.
    Ties go to the lower state index.
    """
    count = len(equalized)
    survivor = bytearray(count)
    m0 = m1 = m2 = m3 = 0.0
    e = [[float(expected[p, q]) for p in range(4)] for q in range(4)]

    # plain Python floats, because four states are too few for NumPy to pay
    # off; the four survivor indices of a step are packed into one byte
    n = 0
    for start in range(0, count, chunk):
        for y in equalized[start:start + chunk].tolist():
            new = []
            packed = 0
            for q in range(4):
                row = e[q]
                c0 = m0 + (y - row[0]) ** 2
                c1 = m1 + (y - row[1]) ** 2
                c2 = m2 + (y - row[2]) ** 2
                c3 = m3 + (y - row[3]) ** 2
                if c0 <= c1:
                    best, arg = c0, 0
                else:
                    best, arg = c1, 1
                if c2 < best:
                    best, arg = c2, 2
                if c3 < best:
                    best, arg = c3, 3
                new.append(best)
                packed |= arg << (2 * q)
            m0, m1, m2, m3 = new
            survivor[n] = packed
            n += 1
        low = min(m0, m1, m2, m3)
        m0, m1, m2, m3 = m0 - low, m1 - low, m2 - low, m3 - low

    metrics = [m0, m1, m2, m3]
    state = metrics.index(min(metrics))
    out = bytearray(count)
    for n in range(count - 1, -1, -1):
        out[n] = state
        state = (survivor[n] >> (2 * state)) & 3
    return np.frombuffer(bytes(out), dtype=np.int8).copy()


class FloatRx:
    """Double-precision receiver for one MMSE setting from best_setting()."""

    def __init__(self, setting):
        self.setting = setting
        self.taps = np.asarray(setting["taps"])
        self.main = setting["main"]
        self.main_gain = setting["main_gain"]
        self.post = setting["post"]
        self.post2 = setting.get("post2", 0.0)
        self.dfe_taps = setting.get("dfe_taps", 1)

    def equalize(self, samples):
        """Output n estimates the symbol whose main-cursor sample is x(n)."""
        full = ffe(np.asarray(samples, dtype=float), self.taps)
        return full[self.main:]

    def detect_dfe(self, samples):
        """DFE with the tap count that the setting was solved for."""
        if self.dfe_taps == 2:
            return dfe_two_tap(self.equalize(samples), self.main_gain, self.post,
                               self.post2)
        return dfe(self.equalize(samples), self.main_gain, self.post)

    def detect_mlse(self, samples):
        expected = self.main_gain * LEVELS[None, :] + self.post * LEVELS[:, None]
        return viterbi(self.equalize(samples), expected)


def echo_channel():
    """Reference channel with a strong second post-cursor."""
    return Channel(**ECHO_CHANNEL)


def operating_point(mode, noise=None, ctle_code=CTLE_CODE, vga_code=VGA_CODE,
                    dfe_taps=1, channel=None, rate=0):
    """Channel, MMSE setting and PI code of the accuracy runs for a mode.

    A given channel, with its own noise, replaces the reference channel of
    the rate. MLSE mode is always solved with one post-cursor, the 1+aD
    target.
    """
    taps = dfe_taps if mode == "dfe" else 1
    if channel is None:
        if noise is None:
            if rate:
                noise = NOISE_TWO_TAP_R212 if taps == 2 else NOISE_R212[mode]
            else:
                noise = NOISE_TWO_TAP if taps == 2 else NOISE[mode]
        channel = Channel(noise_rms=noise, baud=RATE_BAUD[rate])
    setting = best_setting(channel, ctle_code, vga_code, dfe_taps=taps)
    pi_code = int(round(setting["phase"] * pi_steps(channel)))
    return channel, setting, pi_code


# -----------------------------------------------------------------------------
# Quantized coefficient set
# -----------------------------------------------------------------------------
def round_half_away(value):
    value = np.asarray(value, dtype=float)
    return (np.sign(value) * np.floor(np.abs(value) + 0.5)).astype(np.int64)


def quantize(setting, peak=PEAK):
    """Block coefficient codes for a setting, largest E(p, q) near peak.

    Returns FFE taps (code / 128), levels, h1 and h2 in FFE output LSB,
    target a (code / 256) and the main-cursor position. h2 is zero for a
    setting solved with one DFE tap. The scale does not include the second
    post-cursor, so a two-tap set keeps the level spacing of the rule.
    """
    main_gain = setting["main_gain"]
    post = setting["post"]
    two_tap = setting.get("dfe_taps", 1) == 2
    scale = peak / (3.0 * (abs(main_gain) + abs(post)))
    taps = round_half_away(setting["taps"] * scale * 2 ** FFE_SHIFT)
    taps = np.clip(taps, TAP_MIN, TAP_MAX)

    # levels and h1 follow the quantized taps
    equalized = taps / 2 ** FFE_SHIFT @ setting["matrix"]
    cursor = setting["cursor"]
    levels = round_half_away(equalized[cursor] * LEVELS)
    h1 = int(round_half_away(equalized[cursor + 1]))
    h2 = int(round_half_away(equalized[cursor + 2])) if two_tap else 0
    target = round_half_away(2 ** A_FRAC * equalized[cursor + 1] / equalized[cursor])
    return {
        "main": int(setting["main"]),
        "ffe": taps,
        "levels": levels,
        "h1": h1,
        "h2": h2,
        "a": int(np.clip(target, 0, A_MAX)),
    }
