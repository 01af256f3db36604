# =============================================================================
# nt_channel.py : copper channel, CTLE and VGA models
# =============================================================================

import numpy as np

BAUD = 53.125e9
NYQUIST = BAUD / 2
OVERSAMPLE = 64

# baud rate of each line rate, indexed by rate (R106, R212)
RATE_BAUD = (53.125e9, 106.25e9)


class Channel:
    """Copper channel with CTLE and VGA, as oversampled pulse responses.

    Signal units are TX levels (-3, -1, +1, +3). The pulse is the response
    to a one-UI hold of unit height, indexed from PRE UI before the
    reference instant, which is the code-0 pulse peak. An echo of relative
    height echo_gain, echo_ui UI behind the direct path, models a reflection
    (echo_ui = 2 gives a strong second post-cursor).

    baud sets the line rate. The class loss loss_db is the loss at that
    rate's Nyquist, of the same line as at 53.125 GBd made shorter or longer,
    so skin_share is the skin-effect share of the loss at 26.5625 GHz. Time
    is in UI of the line rate, and the CTLE peaks at its Nyquist.
    """

    PRE = 8
    POST = 88
    FFT_UI = 1024
    CTLE_CODES = 16
    VGA_CODES = 64
    VGA_STEP = 2.5
    NOISE_PRE = 4
    NOISE_TAPS = 48

    def __init__(self, loss_db=25.0, skin_share=0.4, noise_rms=0.0,
                 echo_ui=0.0, echo_gain=0.0, baud=BAUD):
        self.baud = baud
        self.nyquist = baud / 2
        self.loss_db = loss_db
        self.skin_share = skin_share
        self.noise_rms = noise_rms
        self.echo_ui = echo_ui
        self.echo_gain = echo_gain

        size = self.FFT_UI * OVERSAMPLE
        self.freq = np.fft.rfftfreq(size, 1.0 / (baud * OVERSAMPLE))
        self.h_channel = self._min_phase(self.loss_curve_db(self.freq))
        if echo_gain:
            self.h_channel = self.h_channel * (
                1.0 + echo_gain * np.exp(-2j * np.pi * self.freq * echo_ui / baud))
        self.impulse = np.fft.irfft(self.h_channel, size)

        hold = np.zeros(size)
        hold[:OVERSAMPLE] = 1.0
        self._hold = np.fft.rfft(hold)

        # reference instant from the code-0 peak
        raw = np.fft.irfft(self.h_channel * self.ctle(0, self.freq) * self._hold, size)
        self.delay = int(np.argmax(raw))
        self._pulses = {}
        self._noise_filters = {}

    def at_baud(self, baud):
        """The same class, noise and echo at another baud rate."""
        return Channel(loss_db=self.loss_db, skin_share=self.skin_share,
                       noise_rms=self.noise_rms, echo_ui=self.echo_ui,
                       echo_gain=self.echo_gain, baud=baud)

    # -------------------------------------------------------------------------
    # Channel
    # -------------------------------------------------------------------------
    def loss_curve_db(self, freq):
        """Insertion loss in dB (positive), exactly loss_db at Nyquist."""
        def shape(ratio):
            return (self.skin_share * np.sqrt(ratio)
                    + (1.0 - self.skin_share) * ratio)

        return (self.loss_db * shape(np.abs(freq) / NYQUIST)
                / shape(self.nyquist / NYQUIST))

    def _min_phase(self, loss_db):
        # minimum phase from the real cepstrum keeps the channel causal
        log_mag = -loss_db * np.log(10.0) / 20.0
        size = 2 * (len(log_mag) - 1)
        cepstrum = np.fft.irfft(log_mag, size)
        fold = np.zeros(size)
        fold[0] = 1.0
        fold[1:size // 2] = 2.0
        fold[size // 2] = 1.0
        return np.exp(np.fft.rfft(cepstrum * fold))

    def measured_loss_db(self, freq=None):
        """Loss of the truncated channel impulse response at freq, by
        default the Nyquist frequency of the rate."""
        freq = self.nyquist if freq is None else freq
        span = (self.PRE + self.POST) * OVERSAMPLE
        start = max(self.delay - self.PRE * OVERSAMPLE, 0)
        taps = self.impulse[start:start + span]
        time = (np.arange(len(taps)) + start) / (self.baud * OVERSAMPLE)
        response = np.sum(taps * np.exp(-2j * np.pi * freq * time))
        return -20.0 * np.log10(np.abs(response))

    # -------------------------------------------------------------------------
    # CTLE and VGA
    # -------------------------------------------------------------------------
    @staticmethod
    def ctle_response(code, freq, baud=BAUD):
        """CTLE with unit gain at Nyquist and a DC gain code dB below it."""
        if not 0 <= code < Channel.CTLE_CODES:
            raise ValueError(f"CTLE code {code} out of range")
        nyquist = baud / 2
        s = 2j * np.pi * np.asarray(freq)
        pole1 = 2 * np.pi * nyquist
        pole2 = 2 * np.pi * baud

        # zero placed so that |H(Nyquist)| / |H(0)| is exactly code dB
        pole_loss = (1 + (nyquist / nyquist) ** 2) * (1 + (nyquist / baud) ** 2)
        zero = pole1 / np.sqrt(10.0 ** (code / 10.0) * pole_loss - 1)
        dc_gain = 10.0 ** (-code / 20.0)
        return dc_gain * (1 + s / zero) / ((1 + s / pole1) * (1 + s / pole2))

    def ctle(self, code, freq):
        """CTLE of the line rate."""
        return self.ctle_response(code, freq, self.baud)

    @staticmethod
    def vga_gain(code):
        """ADC LSB per TX level unit."""
        if not 0 <= code < Channel.VGA_CODES:
            raise ValueError(f"VGA code {code} out of range")
        return Channel.VGA_STEP * (code + 1)

    # -------------------------------------------------------------------------
    # Responses
    # -------------------------------------------------------------------------
    def full_pulse(self, ctle_code):
        """Pulse over the whole FFT span, index 0 at the reference instant."""
        size = self.FFT_UI * OVERSAMPLE
        full = np.fft.irfft(self.h_channel * self.ctle(ctle_code, self.freq)
                            * self._hold, size)
        return np.roll(full, -self.delay)

    def pulse(self, ctle_code):
        """Oversampled pulse from -PRE to +POST UI, one extra point."""
        if ctle_code not in self._pulses:
            full = self.full_pulse(ctle_code)
            index = np.arange(-self.PRE * OVERSAMPLE, self.POST * OVERSAMPLE + 1)
            self._pulses[ctle_code] = full[index % len(full)]
        return self._pulses[ctle_code]

    def sampled(self, ctle_code, phase, fir=(0.0, 1.0, 0.0)):
        """UI-spaced symbol response at phase (UI), index 0 at -PRE UI.

        fir is the far-end (pre, main, post) tap set on the levels.
        """
        pulse = self.pulse(ctle_code)
        position = (np.arange(self.PRE + self.POST) + phase) * OVERSAMPLE
        position = np.clip(position, 0, len(pulse) - 1.000001)
        base = np.floor(position).astype(int)
        frac = position - base
        single = pulse[base] * (1 - frac) + pulse[base + 1] * frac

        # pre tap sends symbol n at n - 1
        out = fir[1] * single
        out[:-1] += fir[0] * single[1:]
        out[1:] += fir[2] * single[:-1]
        return out

    def noise_filter(self, ctle_code):
        """UI-spaced colouring filter of the CTLE for Nyquist-band noise."""
        if ctle_code not in self._noise_filters:
            size = self.FFT_UI
            freq = np.fft.fftfreq(size, 1.0 / self.baud)
            response = self.ctle(ctle_code, freq)
            response[size // 2] = response[size // 2].real
            full = np.fft.ifft(response).real
            index = np.arange(-self.NOISE_PRE, self.NOISE_TAPS - self.NOISE_PRE)
            self._noise_filters[ctle_code] = full[index % size]
        return self._noise_filters[ctle_code]

    def noise_autocorrelation(self, ctle_code, lags):
        """Noise autocorrelation at the CTLE output, in TX units squared."""
        taps = self.noise_filter(ctle_code)
        full = np.correlate(taps, taps, mode="full")
        centre = len(taps) - 1
        lags = np.abs(np.asarray(lags))
        out = np.zeros(lags.shape)
        inside = lags < len(taps)
        out[inside] = full[centre + lags[inside]]
        return self.noise_rms ** 2 * out
