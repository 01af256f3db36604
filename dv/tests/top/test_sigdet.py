# =============================================================================
# test_sigdet.py : signal detect windows and ADC rail counter
# =============================================================================

import cocotb
import numpy as np

from nt_tb import N_SYM, Bench

SEED = 1901
LAT_RXFE = 3
FLAG_LATENCY = 4
# new flag first readable at setup cycle close + D, close = presentation cycle
D_RANGE = range(1, LAT_RXFE + FLAG_LATENCY + 1 + 1)
MAG_MAX = 127


# =============================================================================
# Stimulus
# =============================================================================
def word_with_sum(rng, total, minus128=0):
    """Word whose magnitudes add to total, minus128 samples at -128."""
    mags = np.zeros(N_SYM, dtype=np.int64)
    mags[:minus128] = 128
    rest = total - 128 * minus128
    free = N_SYM - minus128
    assert 0 <= rest <= MAG_MAX * free, (total, minus128)
    q, r = divmod(rest, free)
    mags[minus128:] = q
    mags[minus128:minus128 + r] += 1
    signs = np.where(rng.random(N_SYM) < 0.5, -1, 1)
    samples = mags * signs
    samples[:minus128] = -128
    return samples[rng.permutation(N_SYM)]


def window_words(rng, n_words, total, head, tail, minus128=0):
    """n_words words adding to total, heavy first and last word."""
    middle = total - head - tail
    assert middle >= 0
    q, r = divmod(middle, n_words - 2)
    sums = [head] + [q + (1 if i < r else 0) for i in range(n_words - 2)]
    sums.append(tail)
    words = [word_with_sum(rng, s) for s in sums]
    if minus128:
        words[1] = word_with_sum(rng, sums[1], minus128)
    return words


def magnitude(word):
    return int(np.sum(np.abs(np.asarray(word, dtype=np.int64))))


# =============================================================================
# Reference rule
# =============================================================================
def flag_sequence(sums, n, on, off, length, start=0):
    """(close cycle, flag) per window; length and start select the model."""
    flag = 0
    out = []
    first = start
    while first + length <= len(sums):
        total = sum(sums[max(first, 0):first + length])
        if total >= N_SYM * on * 2 ** n:
            flag = 1
        elif total < N_SYM * off * 2 ** n:
            flag = 0
        out.append((first + length - 1, flag))
        first += length
    return out


def trace(windows, polls, delay):
    """Expected flag at each poll setup cycle for one latency."""
    values = []
    for setup in polls:
        value = 0
        for close, flag in windows:
            if close + delay <= setup:
                value = flag
        values.append(value)
    return tuple(values)


def traces(windows, polls):
    return {delay: trace(windows, polls, delay) for delay in D_RANGE}


def fit(bench, label, windows, polls, seen, alternatives):
    """Seen flags must match the rule for one latency in D_RANGE."""
    wanted = traces(windows, polls)
    seen = tuple(seen)

    # the stimulus must tell every alternative window apart
    for name, other in alternatives.items():
        common = set(wanted.values()) & set(traces(other, polls).values())
        bench.expect(not common, f"{label}: stimulus separates {name}",
                     "no common flag trace", f"{len(common)} common")

    matched = [delay for delay, values in wanted.items() if values == seen]
    if matched:
        bench.dut._log.info(f"{label}: {len(windows)} windows, flag "
                            f"latencies fitting {matched}")
        return matched
    fitting = [name for name, other in alternatives.items()
               if seen in traces(other, polls).values()]

    def agree(values):
        return next((i for i, (a, b) in enumerate(zip(values, seen))
                     if a != b), len(seen))

    delay = max(wanted, key=lambda d: agree(wanted[d]))
    index = agree(wanted[delay])
    setup = polls[index]
    closes = [(close, flag) for close, flag in windows
              if close <= setup][-3:]
    bench.fail(f"{label}: STATUS.SIG_DET read with setup cycle {setup} "
               f"(latency {delay}, last windows (close, flag) {closes}, "
               f"seen trace fits {fitting or 'no alternative'})",
               wanted[delay][index], seen[index])


def alternatives(sums, n, on, off):
    size = 2 ** (n + 4)
    return {
        "window one word shorter": flag_sequence(sums, n + 4, on, off,
                                                 size - 1),
        "window one word longer": flag_sequence(sums, n + 4, on, off,
                                                size + 1),
        "window starting one word late": flag_sequence(sums, n + 4, on, off,
                                                       size, 1),
        "window starting one word early": flag_sequence(sums, n + 4, on, off,
                                                        size, -1),
    }


async def poll(bench, stop, addrs):
    """Back-to-back reads of addrs in turn until cycle stop."""
    seen = {addr: [] for addr in addrs}
    while bench.cycle < stop:
        for addr in addrs:
            transfer = await bench.wait(bench.post(addr))
            seen[addr].append((transfer.setup_cycle, transfer.rdata))
    return seen


def sigdet_word(regs, win, on, off):
    word = regs.put("SIGDET", "WIN", win)
    word = regs.put("SIGDET", "ON", on, word)
    return regs.put("SIGDET", "OFF", off, word)


# =============================================================================
# Windows from reset, reset thresholds
# =============================================================================
@cocotb.test()
async def test_sigdet_reset_window(dut):
    """Reset WIN 4: windows of 256 words from the first valid word."""
    bench = Bench(dut, "test_sigdet_reset_window", SEED, max_cycles=1300)
    bench.check_rx = False
    rng = np.random.default_rng(SEED)
    n, on, off, size = 4 + 4, 16, 8, 256
    on_sum, off_sum = N_SYM * on * 2 ** n, N_SYM * off * 2 ** n

    # exact set, exact clear, one under set, exact set
    plan = [(on_sum, 9000, 12000), (off_sum - 1, 15000, 8000),
            (on_sum - 1, 7000, 16000), (on_sum, 16000, 3000)]
    words = []
    for total, head, tail in plan:
        words += window_words(rng, size, total, head, tail)
    sums = [magnitude(word) for word in words]
    zero = np.zeros(N_SYM, dtype=np.int64)
    bench.adc_source = lambda cycle: (words[cycle] if cycle < len(words)
                                      else zero)
    await bench.start()
    regs = bench.regs

    seen = await poll(bench, len(words) + 16,
                      [regs.addr("STATUS"), regs.addr("INT_STATUS")])
    status = seen[regs.addr("STATUS")]
    polls = [setup for setup, _ in status]
    flags = [data & regs.mask("STATUS", "SIG_DET") for _, data in status]
    windows = flag_sequence(sums, n, on, off, size)
    bench.expect([f for _, f in windows] == [1, 0, 0, 1],
                 "window plan", [1, 0, 0, 1], [f for _, f in windows])
    fit(bench, "WIN 4 from reset", windows, polls, flags,
        alternatives(sums, 4, on, off))

    # loss of signal after the fall of window 1
    fall = windows[1][0]
    los = regs.mask("INT_STATUS", "LOS")
    for setup, data in seen[regs.addr("INT_STATUS")]:
        if setup <= fall:
            bench.expect(data & los == 0, f"INT_STATUS.LOS read at {setup}, "
                         f"before the fall closing at {fall}", 0,
                         hex(data))
        elif setup >= fall + max(D_RANGE):
            bench.expect(data & los, f"INT_STATUS.LOS read at {setup}, "
                         f"after the fall closing at {fall}", hex(los),
                         hex(data))


# =============================================================================
# Small windows, thresholds and hysteresis
# =============================================================================
async def small_window(dut, name, seed, win, on, off, plan):
    bench = Bench(dut, name, seed, max_cycles=40 * 2 ** (win + 4) + 600)
    bench.check_rx = False
    rng = np.random.default_rng(seed)
    n, size = win + 4, 2 ** (win + 4)
    on_sum, off_sum = N_SYM * on * 2 ** n, N_SYM * off * 2 ** n

    words = []
    for entry in plan:
        total = {"on": on_sum, "on-1": on_sum - 1, "off": off_sum,
                 "off-1": off_sum - 1, "zero": 0,
                 "band": (on_sum + off_sum) // 2,
                 "high": on_sum + 3000}[entry[0]]
        head, tail = entry[1], entry[2]
        minus128 = entry[3] if len(entry) > 3 else 0
        if total == 0:
            words += [np.zeros(N_SYM, dtype=np.int64)] * size
        else:
            words += window_words(rng, size, total, head, tail, minus128)
    sums = [magnitude(word) for word in words]
    zero = np.zeros(N_SYM, dtype=np.int64)
    bench.adc_source = lambda cycle: (words[cycle] if cycle < len(words)
                                      else zero)
    await bench.start()
    regs = bench.regs

    # written at once, so the first window already has the new n
    write = await bench.write(regs.addr("SIGDET"),
                              sigdet_word(regs, win, on, off))
    bench.expect(write.access_cycle == 1, "SIGDET write access cycle", 1,
                 write.access_cycle)
    readback = await bench.read(regs.addr("SIGDET"))
    bench.expect(readback == sigdet_word(regs, win, on, off),
                 "SIGDET read-back", hex(sigdet_word(regs, win, on, off)),
                 hex(readback))

    windows = flag_sequence(sums, n, on, off, size)
    falls = [close for (close, flag), (_, before)
             in zip(windows, [(None, 0)] + windows[:-1])
             if before == 1 and flag == 0]
    bench.expect(len(falls) >= 2, "falls in the window plan", "2 or more",
                 len(falls))

    # poll, clear LOS between the first two falls
    status_addr, int_addr = regs.addr("STATUS"), regs.addr("INT_STATUS")
    los = regs.mask("INT_STATUS", "LOS")
    clear_at = (falls[0] + falls[1]) // 2
    first = await poll(bench, clear_at, [status_addr, int_addr])
    clear = await bench.write(int_addr, los)
    second = await poll(bench, len(words) + 16, [status_addr, int_addr])
    status = first[status_addr] + second[status_addr]
    polls = [setup for setup, _ in status]
    flags = [data & regs.mask("STATUS", "SIG_DET") for _, data in status]
    fit(bench, f"WIN {win}", windows, polls, flags,
        alternatives(sums, win, on, off))

    # sticky LOS, then cleared by the write
    late = max(D_RANGE)
    sets = 0
    for setup, data in first[int_addr] + second[int_addr]:
        known = [fall for fall in falls if fall + late <= setup
                 and (setup <= clear.access_cycle
                      or fall + 1 > clear.access_cycle)]
        possible = [fall for fall in falls if fall + 1 <= setup
                    and (setup <= clear.access_cycle
                         or fall + late > clear.access_cycle)]
        if known:
            sets += 1
            bench.expect(data & los, f"INT_STATUS.LOS read at {setup} "
                         f"(falls close at {falls}, W1C at "
                         f"{clear.access_cycle})", hex(los), hex(data))
        elif not possible:
            bench.expect(data & los == 0, f"INT_STATUS.LOS read at {setup} "
                         f"(falls close at {falls}, W1C at "
                         f"{clear.access_cycle})", 0, hex(data))
    bench.expect(sets >= 2, "LOS reads after a fall", "2 or more", sets)


# the entry is (sum, head word sum, tail word sum[, words at -128])
PLAN_WIN0 = [
    ("on-1", 5000, 9000), ("on", 9000, 14000, 10), ("off", 12000, 3000),
    ("band", 2000, 11000), ("off-1", 8000, 9000), ("band", 10000, 4000),
    ("on", 3000, 13000), ("off-1", 12000, 2500), ("on-1", 6000, 10000),
    ("on", 14000, 1000), ("zero", 0, 0), ("high", 8000, 8000),
    ("off", 1000, 12000), ("off-1", 11000, 7000), ("zero", 0, 0),
]

PLAN_WIN1 = [
    ("on", 12000, 9000), ("off", 9000, 15000), ("off-1", 15000, 6000),
    ("on-1", 4000, 16000), ("high", 16000, 4000), ("off-1", 3000, 14000),
    ("on", 10000, 2000, 20), ("zero", 0, 0),
]


@cocotb.test()
async def test_sigdet_win0(dut):
    """WIN 0: exact thresholds, hysteresis, LOS."""
    await small_window(dut, "test_sigdet_win0", SEED + 1, 0, 20, 10,
                       PLAN_WIN0)


@cocotb.test()
async def test_sigdet_win1(dut):
    """WIN 1: exact thresholds, hysteresis, LOS."""
    await small_window(dut, "test_sigdet_win1", SEED + 2, 1, 24, 9,
                       PLAN_WIN1)


# =============================================================================
# ADC rail counter
# =============================================================================
def rail_word(rng, low, high):
    """Word with low samples at -128 and high at +127, none elsewhere."""
    samples = rng.integers(-127, 127, N_SYM)
    places = rng.permutation(N_SYM)
    samples[places[:low]] = -128
    samples[places[low:low + high]] = 127
    return samples


@cocotb.test()
async def test_sigdet_adc_sat(dut):
    """ADC_SAT_CNT exact, INT_STATUS.ADC_SAT, CMD.CLR_CNT."""
    bench = Bench(dut, "test_sigdet_adc_sat", SEED + 3, max_cycles=500)
    bench.check_rx = False
    rng = np.random.default_rng(SEED + 3)
    quiet = np.full(N_SYM, 24)
    bench.adc_source = lambda cycle: quiet
    await bench.start()
    regs = bench.regs
    count_addr, int_addr = regs.addr("ADC_SAT_CNT"), regs.addr("INT_STATUS")
    sat = regs.mask("INT_STATUS", "ADC_SAT")
    settle = LAT_RXFE + 3

    await bench.run(8)
    count = await bench.read(count_addr)
    status = await bench.read(int_addr)
    bench.expect(count == 0, "ADC_SAT_CNT with no rail samples", 0, count)
    bench.expect(status & sat == 0, "INT_STATUS.ADC_SAT with no rail samples",
                 0, hex(status))

    total = 0
    bursts = [[(0, 1)], [(1, 0)], [(3, 5), (0, 0), (N_SYM, 0), (0, N_SYM)],
              [(int(rng.integers(0, 40)), int(rng.integers(0, 40)))
               for _ in range(25)]]
    for index, burst in enumerate(bursts):
        for low, high in burst:
            await bench.step(adc=rail_word(rng, low, high))
            total += low + high
        await bench.run(settle)
        count = await bench.read(count_addr)
        bench.expect(count == total, f"ADC_SAT_CNT after burst {index} "
                     f"(-128, +127 per word {burst[:4]}...)", total, count)
        status = await bench.read(int_addr)
        bench.expect(status & sat, f"INT_STATUS.ADC_SAT after burst {index}",
                     hex(sat), hex(status))
        await bench.write(int_addr, sat)
        await bench.run(2)
        status = await bench.read(int_addr)
        bench.expect(status & sat == 0, "INT_STATUS.ADC_SAT after W1C", 0,
                     hex(status))

    # near-rail codes are not rails
    for _ in range(4):
        word = rng.choice([-127, 126, 0, 5], N_SYM)
        await bench.step(adc=word)
    await bench.run(settle)
    count = await bench.read(count_addr)
    bench.expect(count == total, "ADC_SAT_CNT after -127 and +126 words",
                 total, count)
    status = await bench.read(int_addr)
    bench.expect(status & sat == 0, "INT_STATUS.ADC_SAT after -127 and +126",
                 0, hex(status))

    await bench.write(regs.addr("CMD"), regs.const("CMD_CLR_CNT_MASK"))
    await bench.run(2)
    count = await bench.read(count_addr)
    bench.expect(count == 0, f"ADC_SAT_CNT after CMD.CLR_CNT (was {total})",
                 0, count)

    # counts again from zero
    total = 0
    for _ in range(6):
        low, high = int(rng.integers(0, 80)), int(rng.integers(0, 80))
        await bench.step(adc=rail_word(rng, low, high))
        total += low + high
    await bench.run(settle)
    count = await bench.read(count_addr)
    bench.expect(count == total, "ADC_SAT_CNT after the clear and 6 words",
                 total, count)
