# =============================================================================
# nt_adc.py : time-interleaved ADC with interpolator phase
# =============================================================================

from collections import deque

import numpy as np

from nt_channel import OVERSAMPLE, RATE_BAUD

SYMS = 160
SLICES = 32
PI_STEPS = 64
PI_CODES = 128

# samples of a word and PI steps per UI, indexed by rate (R106, R212). The
# PI step is 1/64 of the 53.125 GBd UI in both rates.
RATE_SYMS = (160, 320)
RATE_PI_STEPS = (64, 32)
ADC_MIN = -128
ADC_MAX = 127
NOISE_BLOCK = 64


class Adc:
    """32-slice 8-bit ADC sampling the channel at the interpolator phase.

    step() takes the codes driven in a cycle and returns the word presented
    in the same cycle, which was sampled with the codes driven `delay`
    cycles earlier. A PI step of +1 delays sampling by 1/64 UI in R106 and
    1/32 UI in R212, whose word holds 320 samples. The signed code
    difference is accumulated, so the phase has no wrap. ppm, phase,
    signal_on, stuck and uniform may be changed between words. uniform is
    the half-width in LSB of uniform noise added at the quantizer input. The channel must be
    made at the baud rate of the rate. syms sets another word size, such as
    the active word of a reduced build.
    """

    def __init__(self, channel, tx, delay=2, ppm=0.0, phase=0.0,
                 pi_code=0, vga_code=32, ctle_code=0,
                 offset=None, gain=None, seed=1, rate=0, syms=None):
        self.set_rate(rate, syms=syms)
        self.channel = channel
        self.tx = tx
        self.delay = delay
        self.ppm = ppm
        self.phase = phase
        self.offset = np.zeros(SLICES) if offset is None else np.asarray(offset, float)
        self.gain = np.ones(SLICES) if gain is None else np.asarray(gain, float)
        self.rng = np.random.default_rng(seed)

        self.signal_on = True
        self.stuck = {}
        self.uniform = 0.0
        self.uniform_rng = np.random.default_rng(seed + 0x5EED)

        self.vga_code = vga_code
        self.ctle_code = ctle_code
        self._codes = deque([(pi_code, vga_code, ctle_code)] * delay)
        self._pi_code = pi_code
        self._accumulated = pi_code
        self._time = 0.0
        self._levels = np.zeros(0)
        self._first = 0
        self._white = np.zeros(channel.NOISE_TAPS - 1)

        self.instants = np.zeros(self.syms)
        self.noise = np.zeros(self.syms)
        self._kernels = {}

    def set_rate(self, rate, channel=None, syms=None):
        """The PHY at another rate from the next word on.

        The sampling instants continue in UI of the new rate with the same
        accumulated code, and the symbol stream and the noise filter history
        continue. channel, if given, replaces the channel. Without it the
        channel of the same class is made at the baud rate of the new rate.
        """
        if channel is None and hasattr(self, "channel"):
            if self.channel.baud != RATE_BAUD[rate]:
                channel = self.channel.at_baud(RATE_BAUD[rate])
        self.rate = rate
        self.syms = RATE_SYMS[rate] if syms is None else syms
        self.pi_steps = RATE_PI_STEPS[rate]
        self.sample_index = np.arange(self.syms)
        self.slice_index = self.sample_index % SLICES
        self._spread = (None, None)
        self._normals = np.zeros(0)
        self._drawn = 0
        if channel is not None:
            self.channel = channel
            self._kernels = {}

    # -------------------------------------------------------------------------
    # Cycle
    # -------------------------------------------------------------------------
    def step(self, pi_code, vga_code=None, ctle_code=None):
        """Codes driven this cycle; returns this cycle's ADC word."""
        if vga_code is not None:
            self.vga_code = int(vga_code)
        if ctle_code is not None:
            self.ctle_code = int(ctle_code)
        self._codes.append((int(pi_code) % PI_CODES, self.vga_code, self.ctle_code))
        pi_code, vga_code, ctle_code = self._codes.popleft()
        return self.sample_word(pi_code, vga_code, ctle_code)

    def sample_word(self, pi_code, vga_code, ctle_code):
        """Word sampled with the given codes, without the code pipeline."""
        step = (pi_code - self._pi_code + PI_STEPS) % PI_CODES - PI_STEPS
        self._accumulated += step
        self._pi_code = pi_code

        # far-end UI advance per sample; ppm may change between words
        spacing = 1.0 + 1e-6 * self.ppm
        if self._spread[0] != spacing:
            self._spread = (spacing, spacing * self.sample_index)
        instants = (self._time + self._spread[1]
                    + self._accumulated / self.pi_steps + self.phase)
        self._time += spacing * self.syms
        self.instants = instants

        signal = self._signal(instants, ctle_code)
        noise = self._noise(ctle_code)
        if not self.signal_on:
            signal = np.zeros(self.syms)
        self.noise = noise

        analog = self.channel.vga_gain(vga_code) * (signal + noise)
        value = self.gain[self.slice_index] * analog + self.offset[self.slice_index]
        if self.uniform:
            value = value + self.uniform_rng.uniform(-self.uniform, self.uniform,
                                                     self.syms)
        word = np.minimum(np.maximum(np.floor(value + 0.5), ADC_MIN),
                          ADC_MAX).astype(np.int64)
        for slice_number, code in self.stuck.items():
            word[self.slice_index == slice_number] = code
        return word

    # -------------------------------------------------------------------------
    # Signal and noise
    # -------------------------------------------------------------------------
    def _kernel(self, pulse, offset, span):
        """UI-spaced taps of the pulse at one grid offset, reversed."""
        key = (offset, span)
        cached = self._kernels.get(key)
        if cached is None or cached[0] is not pulse:
            taps = np.ascontiguousarray(pulse[offset::OVERSAMPLE][:span][::-1])
            cached = (pulse, taps)
            self._kernels[key] = cached
        return cached[1]

    def _signal(self, instants, ctle_code):
        pre, post = self.channel.PRE, self.channel.POST
        pulse = self.channel.pulse(ctle_code)
        span = pre + post

        base = np.floor(instants).astype(np.int64)
        fine = (instants - base) * OVERSAMPLE
        fine_base = np.floor(fine).astype(np.int64)
        weight = fine - fine_base

        low, high = int(base[0]), int(base[-1])
        self._fill(low - post + 1, high + pre)
        start = low - post + 1 - self._first
        levels = self._levels[start:start + high - low + span]

        # one UI-spaced correlation per grid offset in use, then linear
        # interpolation between neighbouring offsets
        row = base - low
        first_offset = int(fine_base[0])
        if (fine_base == first_offset).all():
            early = np.correlate(levels, self._kernel(pulse, first_offset, span), "valid")
            late = np.correlate(levels, self._kernel(pulse, first_offset + 1, span), "valid")
            return (1.0 - weight) * early[row] + weight * late[row]

        # one correlation per grid point in use, shared by the neighbouring
        # offsets that take it as early and late. A grid wrap from 63 to 0
        # inside the word leaves the points far apart, so they are looked up.
        smallest, largest = int(fine_base.min()), int(fine_base.max())
        if largest - smallest < OVERSAMPLE // 2:
            points = np.arange(smallest, largest + 2)
            early_index = fine_base - smallest
            late_index = early_index + 1
        else:
            used = np.unique(fine_base)
            points = np.union1d(used, used + 1)
            early_index = np.searchsorted(points, fine_base)
            late_index = np.searchsorted(points, fine_base + 1)
        table = np.stack([np.correlate(levels, self._kernel(pulse, int(point), span), "valid")
                          for point in points])
        return (1.0 - weight) * table[early_index, row] + weight * table[late_index, row]

    def _fill(self, low, high):
        # symbols before the stream start are idle (zero)
        if low < self._first:
            self._levels = np.concatenate([np.zeros(self._first - low), self._levels])
            self._first = low
        end = self._first + len(self._levels)
        if high >= end:
            if end >= 0:
                fresh = self.tx.levels(high + 1 - end)
            else:
                fresh = np.zeros(high + 1 - end)
                live = np.arange(end, high + 1) >= 0
                if live.any():
                    fresh[live] = self.tx.levels(int(live.sum()))
            self._levels = np.concatenate([self._levels, fresh])
        if low - self._first > 4 * self.syms:
            self._levels = self._levels[low - self._first:]
            self._first = low

    def _noise(self, ctle_code):
        taps = self.channel.noise_filter(ctle_code)

        # normals are drawn a block at a time, the same sequence as per word
        syms = self.syms
        if self._drawn + syms > len(self._normals):
            self._normals = self.rng.standard_normal(NOISE_BLOCK * syms)
            self._drawn = 0
        normals = self._normals[self._drawn:self._drawn + syms]
        self._drawn += syms
        white = self.channel.noise_rms * normals
        joined = np.concatenate([self._white, white])
        self._white = joined[-(len(taps) - 1):]
        return np.convolve(joined, taps, mode="valid")


def capture(channel, tx, words, pi_code, vga_code, ctle_code, seed=1, rate=0):
    """ADC words at fixed codes, returned as one sample array."""
    adc = Adc(channel, tx, pi_code=pi_code, vga_code=vga_code, ctle_code=ctle_code,
              seed=seed, rate=rate)
    return np.concatenate([adc.step(pi_code) for _ in range(words)])
