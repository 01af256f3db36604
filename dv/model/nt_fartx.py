# =============================================================================
# nt_fartx.py : far-end PAM4 transmitter model
# =============================================================================

import numpy as np

SYMS = 160
BITS = 2 * SYMS
STOCK_WORDS = 64

# bits b1 b0 to symbol, and symbol to level
GRAY_MAP = np.array([0, 1, 3, 2], dtype=np.int8)
GRAY_DEMAP = np.array([0, 1, 3, 2], dtype=np.int8)
LEVELS = np.array([-3.0, -1.0, 1.0, 3.0])

PRBS_TAPS = {
    "prbs15": (15, 14),
    "prbs31": (31, 28),
}


class Prbs:
    """Fibonacci PRBS s(n) = s(n - order) ^ s(n - feedback).

    The seed is the register contents, oldest bit first, and output starts
    with the bit after it.
    """

    HISTORY_LIMIT = 4096

    def __init__(self, order, feedback, seed=None):
        seed = np.ones(order, dtype=np.uint8) if seed is None else np.asarray(seed, np.uint8)
        if seed.shape != (order,) or not seed.any():
            raise ValueError("PRBS seed must be a nonzero vector of the order")

        # squaring the polynomial keeps the recurrence at doubled lags, so a
        # whole chunk of bits follows from the history at once
        self.far, self.near = order, feedback
        while 2 * self.far <= self.HISTORY_LIMIT:
            self.far, self.near = 2 * self.far, 2 * self.near

        bits = list(seed)
        for _ in range(self.far - order):
            bits.append(bits[-order] ^ bits[-feedback])
        self._history = np.array(bits, dtype=np.uint8)
        self._ready = self._history[order:].copy()

    def next(self, count):
        out = [self._ready]
        have = len(self._ready)
        history = self._history
        while have < count:
            chunk = history[-self.far:self.near - self.far] ^ history[-self.near:]
            history = np.concatenate([history, chunk])[-self.far:]
            out.append(chunk)
            have += len(chunk)
        self._history = history
        data = np.concatenate(out)
        self._ready = data[count:]
        return data[:count]


def gray_map(bits):
    """Host bits (2i + 1 is b1, 2i is b0) to symbols 0..3."""
    bits = np.asarray(bits, dtype=np.int8).reshape(-1, 2)
    return GRAY_MAP[2 * bits[:, 1] + bits[:, 0]]


def gray_demap(symbols):
    """Symbols 0..3 to host bits, b0 first."""
    code = GRAY_DEMAP[np.asarray(symbols, dtype=np.int8)]
    bits = np.empty((len(code), 2), dtype=np.uint8)
    bits[:, 0] = code & 1
    bits[:, 1] = code >> 1
    return bits.reshape(-1)


def precode(symbols, last=0):
    """p(n) = (g(n) - p(n - 1)) mod 4. Returns symbols and the new carry."""
    symbols = np.asarray(symbols, dtype=np.int64)
    sign = np.where(np.arange(len(symbols)) % 2 == 0, 1, -1)

    # alternating prefix sum solves the recursion without a loop
    partial = np.cumsum(sign * symbols)
    out = np.mod(sign * (partial - last), 4)
    return out.astype(np.int8), int(out[-1]) if len(out) else last


class FarTx:
    """Far-end transmitter: host bits or PRBS, Gray map, precoder, FIR.

    Output levels are -3, -1, +1, +3 shaped by fir = (pre, main, post).
    """

    def __init__(self, source="prbs31", precoder=False, fir=(0.0, 1.0, 0.0),
                 seed=1, record=True):
        if source not in ("host", "prbs15", "prbs31"):
            raise ValueError(f"unknown source {source}")
        self.source = source
        self.precoder = precoder
        self.fir = tuple(float(tap) for tap in fir)
        self.record = record
        self.rng = np.random.default_rng(seed)
        self._host = []
        self._prbs = Prbs(*PRBS_TAPS[source]) if source != "host" else None
        self._stock_bits = np.zeros(0, dtype=np.uint8)
        self._stock_symbols = np.zeros(0, dtype=np.int8)
        self._carry = 0
        self._pending = np.zeros(0, dtype=np.int8)
        self._last_symbol = None
        self.sent_symbols = []
        self.sent_bits = []

    # -------------------------------------------------------------------------
    # Words
    # -------------------------------------------------------------------------
    def push_bits(self, bits):
        """Queue host bits (multiples of 320) for the host source."""
        self._host.append(np.asarray(bits, dtype=np.uint8).reshape(-1))

    def next_bits(self, count):
        if self.source == "host":
            if self._host:
                data = np.concatenate(self._host)
                self._host = []
            else:
                data = np.zeros(0, dtype=np.uint8)
            if len(data) < count:
                extra = self.rng.integers(0, 2, count - len(data), dtype=np.uint8)
                data = np.concatenate([data, extra])
            bits, rest = data[:count], data[count:]
            if len(rest):
                self._host = [rest]
            return bits
        return self._prbs.next(count)

    def next_symbols(self, words=1):
        """Line symbols (after the precoder) for whole words."""
        if self.source == "host":
            bits = self.next_bits(words * BITS)
            symbols = gray_map(bits)
        else:
            bits, symbols = self._pattern(words)
        if self.precoder:
            symbols, self._carry = precode(symbols, self._carry)
        if self.record:
            self.sent_bits.append(bits)
            self.sent_symbols.append(symbols)
        return symbols

    def _pattern(self, words):
        """PRBS bits and Gray symbols of whole words, mapped a block at a time."""
        if len(self._stock_symbols) < words * SYMS:
            block = max(words, STOCK_WORDS)
            bits = np.concatenate([self._stock_bits, self._prbs.next(block * BITS)])
            self._stock_bits = bits
            self._stock_symbols = gray_map(bits)
        bits = self._stock_bits[:words * BITS]
        symbols = self._stock_symbols[:words * SYMS]
        self._stock_bits = self._stock_bits[words * BITS:]
        self._stock_symbols = self._stock_symbols[words * SYMS:]
        return bits, symbols

    # -------------------------------------------------------------------------
    # Levels
    # -------------------------------------------------------------------------
    def levels(self, count):
        """Next count FIR output levels; level n is centred on symbol n."""
        need = count + 1
        while len(self._pending) < need:
            words = max(1, -(-(need - len(self._pending)) // SYMS))
            self._pending = np.concatenate([self._pending, self.next_symbols(words)])
        raw = LEVELS[self._pending[:need]]
        before = LEVELS[self._last_symbol] if self._last_symbol is not None else 0.0
        previous = np.concatenate([[before], raw[:count - 1]])
        out = self.fir[0] * raw[1:need] + self.fir[1] * raw[:count] + self.fir[2] * previous
        self._last_symbol = self._pending[count - 1]
        self._pending = self._pending[count:]
        return out

    def symbol_log(self):
        """All line symbols generated so far, in time order."""
        if not self.sent_symbols:
            return np.zeros(0, dtype=np.int8)
        return np.concatenate(self.sent_symbols)
