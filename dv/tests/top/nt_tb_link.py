# =============================================================================
# nt_tb_link.py : link-up checks on channels of any loss
# =============================================================================

import functools
from types import SimpleNamespace

import numpy as np

from nt_channel import Channel
from nt_adc import Adc
from nt_fartx import FarTx
from nt_floatrx import CTLE_CODE, VGA_CODE, best_setting, quantize
from nt_tb import N_SYM, adc_size
from nt_regmap import CONTROL_RESET
from nt_tb_channel import (ADC_HISTORY, CDR_NOISE, CHECK_DELAY,
                           COLD_START_CYCLES, COLD_START_RUN, PI_STEPS,
                           POLL_EVERY, RESET_CYCLES, ColdStart, LaneWatch,
                           PrbsReference, SequencerBench, StreamCheck,
                           cold_start_failures, finish_figures,
                           host_bring_up_ctrl, model_errors, record,
                           watch_until)
from nt_tb_loops import STATE_CODE

# =============================================================================
# Constants
# =============================================================================
LINK_ALLOWANCE = CHECK_DELAY    # cycles of link-up before its words count
SER_RATIO_LIMIT = 1.2
FAST_TIMEOUTS = {"SD": 32, "VGA": 16, "CDR": 32, "ADAPT": 64}
LONGEST_WAIT = 256 * max(FAST_TIMEOUTS.values())
STATUS_POLL = 16                # SEQ_STATUS read period of LaneWatch
COLD_SEEDS = {0.0: 1101, 90.0: 1104, -90.0: 1105}
TRACK = STATE_CODE["TRACK"]
IDLE = STATE_CODE["IDLE"]
TARGET_SKIP = 10                # ADC words before the magnitude is taken
TARGET_WORDS = 60


def channel_at(bench, loss_db, noise):
    """Replace the reference channel of a fresh bench with one of loss_db."""
    bench.channel = Channel(loss_db=loss_db, noise_rms=noise)
    bench.setting = best_setting(bench.channel, CTLE_CODE, VGA_CODE)
    bench.pi_optimum = int(round(bench.setting["phase"] * PI_STEPS))
    bench.quantized = quantize(bench.setting)
    adc = bench.adc
    bench.adc = Adc(bench.channel, bench.tx, ppm=adc.ppm, phase=adc.phase,
                    pi_code=0, vga_code=32, ctle_code=0, seed=bench.seed + 1,
                    **adc_size())
    bench.reference = PrbsReference(bench.tx)


# =============================================================================
# Host words while the link is up
# =============================================================================
class LinkSpan:
    """One stretch of o_link_up high, and its checked words."""

    def __init__(self, rise):
        self.rise = rise
        self.fall = None
        self.check = None
        self.first_cycle = None
        self.last_cycle = None
        self.unaligned = []
        self.model_errors = None
        self.model = None

    def summary(self):
        check = self.check
        aligned = check is not None and check.offset is not None
        return {"rise": self.rise, "fall": self.fall,
                "checked": [self.first_cycle, self.last_cycle],
                "unaligned": len(self.unaligned),
                "errors": check.errors if aligned else None,
                "words": check.symbols // N_SYM if aligned else 0,
                "slips": [slip[0] for slip in check.slips][:8] if aligned else [],
                "model_errors": self.model_errors,
                "errors_per_4096": self.error_profile() if aligned else []}

    def error_profile(self, period=4096):
        """Host symbol errors in each period from the first checked cycle."""
        bins = {}
        for cycle, count in self.check.error_words:
            number = (cycle - self.first_cycle) // period
            bins[number] = bins.get(number, 0) + count
        return [bins.get(number, 0) for number in range(max(bins, default=-1) + 1)]


class LinkCheck:
    """Checks every host word of a LaneWatch while o_link_up is high.

    LaneWatch hands it each word with the far-end offset expected from the
    sampling phase. Each stretch of link-up aligns afresh on its first
    checked word, so an offset may change only across a link-down.
    """

    def __init__(self, bench, allowance=LINK_ALLOWANCE):
        self.bench = bench
        self.allowance = allowance
        self.spans = []
        self.current = None

    def add(self, cycle, index, symbols, centre):
        link = self.bench.link[cycle] if cycle < len(self.bench.link) else 0
        if not link:
            if self.current is not None:
                self.current.fall = cycle
                self.current = None
            return None
        if self.current is None:
            self.current = LinkSpan(cycle)
            self.spans.append(self.current)
        span = self.current
        if cycle - span.rise < self.allowance:
            return None
        if span.check is None:
            span.check = StreamCheck(self.bench.tx)
            span.first_cycle = cycle
        span.last_cycle = cycle
        count = span.check.add(cycle, index, symbols, centre)
        if count is None:
            span.unaligned.append(cycle)
        return count

    # figures that finish_figures reads from a stream
    @property
    def checked(self):
        return [span for span in self.spans
                if span.check is not None and span.check.offset is not None]

    @property
    def offset(self):
        return 0 if self.checked else None

    @property
    def errors(self):
        return sum(span.check.errors for span in self.checked)

    @property
    def symbols(self):
        return sum(span.check.symbols for span in self.checked)

    @property
    def error_words(self):
        return [word for span in self.checked for word in span.check.error_words]

    @property
    def slips(self):
        return [slip for span in self.checked for slip in span.check.slips]


class LossWatch(LaneWatch):
    """LaneWatch on a channel of chosen loss that checks every link-up."""

    def __init__(self, dut, test, seed, max_cycles, loss_db, ppm=0.0,
                 noise=None, phase=None):
        super().__init__(dut, test, seed, max_cycles, ppm=ppm, noise=noise,
                         phase=phase, follow=True)
        channel_at(self, loss_db, self.channel.noise_rms)
        self.loss_db = loss_db
        self.stream = LinkCheck(self)
        self.check_from = 0
        self.keep_adc = True
        self.valid = []

    async def tick(self, adc=None, tx=None, reset=False, first=False):
        await super().tick(adc, tx, reset, first)
        if not reset:
            self.valid.append(self.rx_valid)


def new_loss_watch(dut, test, seed, ppm, loss_db, max_cycles, noise=None):
    """LossWatch with the start phase drawn from the seed as new_watch does."""
    rng = np.random.default_rng(seed + 0x3C)
    start = float(rng.uniform(0.0, 1.0))
    return LossWatch(dut, test, seed, max_cycles, loss_db, ppm=ppm, noise=noise,
                     phase=start)


# =============================================================================
# Cold start on a channel of chosen loss
# =============================================================================
def mean_magnitude(bench, coef):
    """Mean ADC magnitude of the bench channel at the set's VGA and CTLE codes.

    The host knows its channel, so the magnitude comes from a separate ADC on
    the same channel at the set's sampling phase, with its own far-end PRBS
    and noise, and the bench's ADC and generators are left as they are.
    """
    tx = FarTx(source="prbs31", seed=bench.seed + 0x7A)
    adc = Adc(bench.channel, tx, phase=bench.setting["phase"], pi_code=0,
              vga_code=coef.vga, ctle_code=coef.ctle, seed=bench.seed + 0x7B,
              **adc_size())
    words = [adc.step(0) for _ in range(TARGET_SKIP + TARGET_WORDS)]
    return float(np.mean(np.abs(words[TARGET_SKIP:])))


def vga_target(bench, coef):
    """VGA target of a set: its mean ADC magnitude, rounded to a whole LSB."""
    return int(np.floor(mean_magnitude(bench, coef) + 0.5))


async def loss_cold_start(dut, name, loss_db, ppm, results, own_set=False,
                          bounds=None, end=COLD_START_RUN, extra=None,
                          during=None):
    """Cold start judged by the cold-start, link-up and no-hang rules.

    With own_set the host commits the channel's own quantized set before
    the bring-up write, as for a channel outside the long-reach class.
    bounds gives (lock, settle, link-up) cycles in place of the cold-start
    budget, a link-up bound of None meaning none, or a function of the bench
    and the result that returns them at the end of the run. extra(bench, result)
    adds figures to the result and returns failure lines of its own.
    during(bench) is called after every cycle from the bring-up write on,
    to change the channel or the ADC model.
    """
    bench = new_loss_watch(dut, name, COLD_SEEDS[ppm], ppm, loss_db, end + 4000)
    result = ColdStart(ppm, bench.channel.noise_rms, bench.phase)
    regs = bench.regs
    await bench.start(RESET_CYCLES)
    if own_set:
        coef = bench.committed_set()
        await bench.commit_set(coef)
        result.vga_target = vga_target(bench, coef)
        await bench.write(regs.addr("ADAPT_CTRL"),
                          regs.put("ADAPT_CTRL", "VGA_TARGET", result.vga_target,
                                   CONTROL_RESET["ADAPT_CTRL"]))
    write = await bench.write(regs.addr("CTRL"), host_bring_up_ctrl(regs))
    result.ctrl_access = write.access_cycle

    def stimulus():
        during(bench)
        return False

    # the whole run, lock or not, so that a late link-up is judged too
    await watch_until(bench, result, end, check_delay=None,
                      stop=stimulus if during is not None else None)
    finish_figures(bench, result)
    if callable(bounds):
        bounds = bounds(bench, result)
    lock, settle, link = bounds or (COLD_START_CYCLES, COLD_START_CYCLES, None)
    failures = cold_start_failures(result, lock, settle, link)
    invariant, lane, model = link_failures(bench, bench.stream)
    failures += invariant
    failures += hang_failures(bench, end)
    if extra is not None:
        failures += extra(bench, result)

    result.loss_db = loss_db
    result.own_set = str(bench.committed_set()) if own_set else None
    result.link_errors = lane
    result.link_model_errors = model
    result.spans = str([span.summary() for span in bench.stream.spans][:12])
    summary = result.summary()
    record(results, name, summary)
    dut._log.info(f"{name}: {summary}")
    if failures:
        start = "its own set committed" if own_set else "the reset set"
        bench.fail(f"cold start on the {loss_db:g} dB channel from {start} at "
                   f"{ppm:+g} ppm, noise {result.noise} TX units, start phase "
                   f"{result.start_phase:.3f} UI", "every criterion",
                   "; ".join(failures))


def cold_start_case(results, loss_db, ppm, own_set=False, **options):
    """Decorator that makes a test function one loss_cold_start() case.

    The body of the decorated function is not run. The case is recorded
    under the function's name, and options go to loss_cold_start().
    """
    def decorate(function):
        @functools.wraps(function)
        async def case(dut):
            await loss_cold_start(dut, function.__name__, loss_db, ppm, results,
                                  own_set=own_set, **options)
        return case
    return decorate


# =============================================================================
# Double-precision receiver on one link-up
# =============================================================================
def span_model_errors(bench, span):
    """Model errors over exactly the far-end symbols of a span's words."""
    check = span.check
    low = max(0, span.first_cycle + RESET_CYCLES - ADC_HISTORY - bench.adc_first)
    high = min(len(bench.adc_words), span.last_cycle + RESET_CYCLES + 2 - bench.adc_first)
    view = SimpleNamespace(adc=bench.adc, adc_words=bench.adc_words[low:high],
                           adc_first=bench.adc_first + low, codes=bench.codes,
                           relative=bench.relative, channel=bench.channel,
                           tx=bench.tx)
    return model_errors(view, "dfe", check.first[1], check.last[1])


def link_failures(bench, check):
    """Failure lines of the link-up invariant; fills the spans' model figures."""
    failures = []
    unaligned = [cycle for span in check.spans for cycle in span.unaligned]
    if unaligned:
        failures.append(f"every host word of a link-up from {check.allowance} cycles "
                        f"after its rise aligned to the far-end PRBS-31: "
                        f"{len(unaligned)} words not aligned, first at "
                        f"{unaligned[:4]}")
    slips = check.slips
    if slips:
        failures.append(f"no cycle slip while o_link_up is high: (cycle, old, new "
                        f"offset) {slips[:4]}, {len(slips)} in all")

    lane = 0
    model = 0
    for span in check.checked:
        span.model_errors, span.model = span_model_errors(bench, span)
        if span.model_errors is None:
            failures.append(f"double-precision receiver aligned on the link-up from "
                            f"{span.rise}: {span.model}")
            continue
        lane += span.check.errors
        model += span.model_errors
    if check.checked and lane > SER_RATIO_LIMIT * model:
        failures.append(f"host SER while o_link_up is high at most {SER_RATIO_LIMIT} "
                        f"times the double-precision receiver on the same samples "
                        f"(none where the receiver has none): {lane} against "
                        f"{model} errors in {check.symbols} symbols")
    return failures, lane, model


# =============================================================================
# Hang
# =============================================================================
def hang_failures(bench, end):
    """Failure lines of the no-hang rules for a LaneWatch run to cycle end."""
    failures = []
    valid = np.asarray(bench.valid)
    first = int(np.argmax(valid)) if valid.any() else None
    if first is None or not valid[first:].all():
        gaps = [] if first is None else (np.flatnonzero(valid[first:] == 0) + first)[:4]
        failures.append(f"o_rx_valid high in every cycle from the first valid word: "
                        f"first valid {first}, low at {list(gaps)}")
    if bench.cycle < end:
        failures.append(f"run reaches cycle {end}: stopped at {bench.cycle}")
    reads = bench.polls["SEQ_STATUS"]
    if not reads or reads[-1][0] < bench.cycle - 4 * STATUS_POLL:
        failures.append(f"SEQ_STATUS read completes every {STATUS_POLL} cycles to the "
                        f"end: last read at {reads[-1][0] if reads else None}")
    # a waiting state either leaves, times out or rolls back within its timeout
    limit = LONGEST_WAIT + 2 * STATUS_POLL
    since = None
    last = None
    for cycle, word in reads:
        state = word & 0xF
        mark = (state, word >> 8)
        if state in (TRACK, IDLE):
            since = None
        elif mark != last or since is None:
            since = cycle
        elif cycle - since > limit:
            failures.append(f"sequencer leaves, times out or rolls back within "
                            f"{limit} cycles outside TRACK: state {state} with the "
                            f"same counts from {since} to {cycle}")
            break
        last = mark
    return failures


# =============================================================================
# Sequencer bench with per-cycle host word outcomes
# =============================================================================
class SlipBench(SequencerBench):
    """SequencerBench that keeps o_link_up and the word outcome per cycle.

    outcome holds the symbol errors of the cycle's host word, -1 for a word
    that could not be aligned and -2 for a cycle without a word.
    """

    def __init__(self, dut, test, seed, max_cycles, ppm=0.0, noise=CDR_NOISE):
        super().__init__(dut, test, seed, max_cycles, ppm=ppm, noise=noise,
                         follow=True)
        self.links = []
        self.outcome = []
        self.offsets = []
        self.times = []
        self.integ_reads = []
        self.integ = []             # (time, CDR_INTEG)
        self._count = None
        check = self.stream.check

        def recording(cycle, index, symbols):
            self._count = check(cycle, index, symbols)
            return self._count

        self.stream.check = recording

    async def tick(self, adc=None, tx=None, reset=False, first=False):
        self._count = -2
        await super().tick(adc=adc, tx=tx, reset=reset, first=first)
        if reset:
            return
        self.times.append(self.time)
        self.links.append(self.link_now)
        self.outcome.append(-1 if self._count is None else self._count)
        self.offsets.append(self.stream.offset)

        # integrator reads between the SEQ_STATUS reads
        while self.integ_reads and self.integ_reads[0].done:
            word = self.integ_reads.pop(0).rdata
            self.integ.append((self.time, word - (1 << 32) if word >> 31 else word))
        if (self.polling and self.current is None and not self.queue
                and self.cycle % POLL_EVERY == POLL_EVERY // 2):
            self.integ_reads.append(self.post(self.regs.addr("CDR_INTEG")))

    def integrator_at(self, when):
        """Last CDR_INTEG read at or before a time."""
        value = None
        for read, word in self.integ:
            if read > when:
                break
            value = word
        return value

    def link_age(self):
        """Cycles that o_link_up has been high, per recorded cycle."""
        links = np.asarray(self.links, dtype=np.int64)
        age = np.zeros(len(links), dtype=np.int64)
        run = 0
        for position, value in enumerate(links):
            run = run + 1 if value else 0
            age[position] = run
        return age

    def bad_link_cycles(self, exempt=(), allowance=LINK_ALLOWANCE):
        """Times with o_link_up high past the allowance and a word not clean.

        exempt lists (first, last) time ranges where the rule is suspended.
        """
        times = np.asarray(self.times)
        outcome = np.asarray(self.outcome)
        age = self.link_age()
        bad = (age > allowance) & (outcome != 0)
        for low, high in exempt:
            bad &= ~((times >= low) & (times <= high))
        return [int(value) for value in times[bad]]
