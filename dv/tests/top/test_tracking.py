# =============================================================================
# test_tracking.py : long tracking run with the loops closed
# =============================================================================

from dataclasses import replace
from types import SimpleNamespace

import cocotb
import numpy as np

from nt_floatrx import NOISE
from nt_tb_channel import (ADC_HISTORY, CDR_NOISE, COLD_START_RUN, RESET_CYCLES,
                           bring_up, checker_failures, finish_figures,
                           model_errors, new_watch, record, watch_until)
from nt_tb_ladder import (CLASS_BOUNDS, FIRST_VGA, SIGDET_START, WRITE_CYCLES,
                          v0_of)
from nt_tb_link import channel_at

RESULTS = "tracking.json"
SEED = 1401
TRACK_CYCLES = 150_000      # from link-up
REFERENCE_DELAY = 4096      # link-up to the reference phase and set
REFERENCE_SPAN = 1024
READ_PERIOD = 2048
TAP_PERIOD = 256            # reads of h1, h2, c(m+1) and c(m+2)
PIECE_READS = 8             # read periods per piece of the receiver count
PHASE_BOUND = 8             # PI steps from the reference phase
TAP_BOUND = 16              # codes from the reference set
VGA_BOUND = 4
MSE_BAND_DB = 0.5
DFE_TAPS = 2
CODE_MIN, CODE_MAX = -512, 511
A_MAX = 255

# Pair rule with a frozen h1
PAIR_SEED = SEED + 3
PAIR_SETTLE = 3072          # link-up to the commit, three tracking windows
PAIR_CYCLES = 12_600        # commit to the end, twelve 1,024-word windows
# A larger offset takes the CDR lock away before the first window after the
# commit closes, and the pair part does not act with the link down
H1_LOWERED = 6
SPAN_DOWN_STEPS = 2         # least down steps of c(m+2) after the commit
COMMIT_LIMIT = 400          # cycles for the freeze, shadow and commit writes


def set_failures(reference, seen, cycle):
    failures = []
    if (seen.mode, seen.main_pos) != (reference.mode, reference.main_pos):
        failures.append(f"mode and m at cycle {cycle}: {seen.mode}, {seen.main_pos}")
    pairs = ([(f"c({k})", reference.ffe[k], seen.ffe[k]) for k in range(len(seen.ffe))]
             + [("h1", reference.h1, seen.h1), ("h2", reference.h2, seen.h2),
                ("a", reference.a, seen.a)]
             + [(f"L({q})", reference.level[q], seen.level[q]) for q in range(4)])
    # The transfer of the DFE span rule goes on handing the second
    # post-cursor to h2 after link-up, which reshapes the FFE from c(m+2) on
    # and moves h1 and h2, so those are held to the MSE band, not to the bound.
    reshaped = {f"c({k})" for k in range(reference.main_pos + 2, len(seen.ffe))} | {"h1", "h2"}
    for name, old, new in pairs:
        if name not in reshaped and abs(new - old) > TAP_BOUND:
            failures.append(f"{name} at cycle {cycle}: {new} against {old} at the reference")
        if name != "a" and new in (CODE_MIN, CODE_MAX):
            failures.append(f"{name} at its clamp at cycle {cycle}: {new}")
    if seen.a == A_MAX:
        failures.append(f"a at its clamp at cycle {cycle}")
    if abs(seen.vga - reference.vga) > VGA_BOUND:
        failures.append(f"VGA code at cycle {cycle}: {seen.vga} against {reference.vga}")
    return failures


# =============================================================================
# Taps on the first two post-cursors
# =============================================================================
class PostCursorTaps:
    """h1, h2, c(m+1) and c(m+2) read from the LIVE bank every TAP_PERIOD.

    A tracking window is at least 1,024 cycles, so no tap steps twice
    between two reads.
    """

    NAMES = ("h1", "h2", "c(m+1)", "c(m+2)")

    def __init__(self, bench, main_pos):
        regs = bench.regs
        self.bench = bench
        self.addrs = (regs.bank("LIVE", "DFE"),
                      regs.bank("LIVE", "FFE_TAP", main_pos + 1),
                      regs.bank("LIVE", "FFE_TAP", main_pos + 2))
        self.pending = []
        self.samples = []           # (cycle, h1, h2, c(m+1), c(m+2))

    def __call__(self):
        bench = self.bench
        if bench.cycle % TAP_PERIOD == 0:
            self.pending.append((bench.cycle, [bench.post(addr) for addr in self.addrs]))
        self.collect()
        return False

    def collect(self):
        while self.pending and self.pending[0][1][-1].done:
            cycle, transfers = self.pending.pop(0)
            dfe, first, second = (transfer.rdata for transfer in transfers)
            self.samples.append((cycle, signed(dfe), signed(dfe >> 16), signed(first),
                                 signed(second)))

    def figures(self):
        """Final value, steps and step reversals of each tap."""
        out = {}
        series = np.asarray([sample[1:] for sample in self.samples], dtype=np.int64)
        if not len(series):
            return out
        for number, name in enumerate(self.NAMES):
            steps = np.diff(series[:, number])
            moves = np.sign(steps[steps != 0])
            out[name] = {"final": int(series[-1, number]),
                         "steps": int(np.abs(steps).sum()),
                         "reversals": int(np.count_nonzero(moves[1:] != moves[:-1]))}
        changed = np.diff(series, axis=0) != 0
        out["same_read_steps"] = {"h1, c(m+1)": int(np.count_nonzero(changed[:, 0] & changed[:, 2])),
                                  "h2, c(m+2)": int(np.count_nonzero(changed[:, 1] & changed[:, 3]))}
        return out


def signed(word, bits=10):
    word &= (1 << bits) - 1
    return word - (1 << bits) if word >> (bits - 1) else word


# =============================================================================
# Double-precision receiver over the checked span
# =============================================================================
class ReceiverCount:
    """Receiver errors over the checked host words, one piece at a time.

    Each piece is decoded by the receiver solved on its own samples, and
    its ADC words are then dropped, so a long run keeps a small footprint.
    """

    def __init__(self, bench):
        self.bench = bench
        self.start = None           # (cycle, far-end index) of the next piece
        self.errors = 0
        self.pieces = []            # (first cycle, last cycle, errors)
        self.failed = []

    def close(self):
        bench = self.bench
        stream = bench.stream
        if stream.last is None:
            return
        start = self.start or stream.first
        end = stream.last
        if end[0] < start[0]:
            return
        low = max(0, start[0] + RESET_CYCLES - ADC_HISTORY - bench.adc_first)
        high = min(len(bench.adc_words), end[0] + RESET_CYCLES + 2 - bench.adc_first)
        view = SimpleNamespace(adc=bench.adc, adc_words=bench.adc_words[low:high],
                               adc_first=bench.adc_first + low, codes=bench.codes,
                               relative=bench.relative, channel=bench.channel,
                               tx=bench.tx)
        errors, info = model_errors(view, "dfe", start[1], end[1], DFE_TAPS)
        self.pieces.append((start[0], end[0], errors))
        if errors is None:
            self.failed.append((start[0], str(info)))
        else:
            self.errors += errors
        self.start = (end[0] + 1, end[1])

        # ADC words before the history of the next piece are no longer needed
        drop = self.start[0] + RESET_CYCLES - ADC_HISTORY - bench.adc_first
        if drop > 0:
            del bench.adc_words[:drop]
            bench.adc_first += drop


# =============================================================================
# Run
# =============================================================================
async def tracking_run(dut, name, seed, ppm, loss_db=25.0, noise=CDR_NOISE,
                       preset=None):
    """Cold start with only the bring-up write, then TRACK_CYCLES of tracking.

    Every coefficient but c(m-1) adapts, h2 included. loss_db other than
    25 replaces the reference channel, and preset is the preset that the
    lane must come up on and keep.
    """
    bounds = CLASS_BOUNDS[loss_db]
    link_wait = max(COLD_START_RUN, WRITE_CYCLES + FIRST_VGA + SIGDET_START + bounds.link)
    bench, result = new_watch(dut, name, seed, ppm, noise=noise,
                              max_cycles=link_wait + TRACK_CYCLES + 4000,
                              follow=True)
    if loss_db != 25.0:
        channel_at(bench, loss_db, noise)
    result.loss_db = loss_db
    regs = bench.regs
    await bring_up(bench, main_en=True, free_h2=True)
    await watch_until(bench, result, link_wait,
                      stop=lambda: result.link_cycle is not None)
    failures = []
    sets = []
    seq_start = None
    counter = ReceiverCount(bench)
    taps = None
    if result.link_cycle is not None:
        end = result.link_cycle + TRACK_CYCLES
        await watch_until(bench, result, result.link_cycle + REFERENCE_DELAY,
                          keep_adc=True)
        seq_start = await bench.read_now(regs.addr("SEQ_STATUS"))
        reads = 0
        while bench.cycle < end:
            sets.append((bench.cycle, await bench.live_set()))
            if taps is None:
                taps = PostCursorTaps(bench, sets[0][1].main_pos)
            await watch_until(bench, result, min(end, bench.cycle + READ_PERIOD),
                              stop=taps)
            reads += 1
            if reads % PIECE_READS == 0:
                counter.close()
        sets.append((bench.cycle, await bench.live_set()))
        seq_end = await bench.read_now(regs.addr("SEQ_STATUS"))
        taps.collect()
        counter.close()
    finish_figures(bench, result)

    if result.link_cycle is not None:
        reference_cycle = result.link_cycle + REFERENCE_DELAY

        # sampling phase against the far-end symbols, per ADC word
        relative = np.asarray(bench.relative[reference_cycle + RESET_CYCLES:])
        centre = float(np.mean(relative[:REFERENCE_SPAN]))
        excursion = np.abs(relative - centre)
        worst = int(np.argmax(excursion))
        result.phase_centre = round(centre, 2)
        result.phase_excursion = round(float(excursion[worst]), 2)
        result.phase_range = [round(float(np.min(relative - centre)), 2),
                              round(float(np.max(relative - centre)), 2)]
        if excursion[worst] > PHASE_BOUND:
            failures.append(f"sampling phase within {PHASE_BOUND} PI steps of "
                            f"{centre:.1f}: {relative[worst]:.1f} at cycle "
                            f"{reference_cycle + worst}")

        # coefficient bounds and the sequencer
        for cycle, seen in sets[1:]:
            failures += set_failures(sets[0][1], seen, cycle)
        result.reference_set = str(sets[0][1])
        result.final_set = str(sets[-1][1])
        result.post_cursor_taps = taps.figures() if taps is not None else {}
        moved = {}
        for field in ("ROLLBACKS", "FALLBACKS", "TIMEOUTS"):
            moved[field] = (regs.get("SEQ_STATUS", field, seq_end)
                            - regs.get("SEQ_STATUS", field, seq_start))
        result.sequencer_events = str(moved)
        if any(moved.values()):
            failures.append(f"no rollback, fallback or timeout in tracking: {moved}")
        if preset is not None:
            presets = sorted({regs.get("SEQ_STATUS", "PRESET", word)
                              for cycle, word in bench.polls["SEQ_STATUS"]
                              if cycle >= result.link_cycle})
            result.presets = str(presets)
            if presets != [preset]:
                failures.append(f"SEQ_STATUS.PRESET {preset} in every read from "
                                f"link-up: {presets}")

        # lock and link-up held
        lost = [cycle for cycle, value in bench.field_series("STATUS", "CDR_LOCK")
                if cycle >= result.link_cycle and not value]
        result.lock_lost = lost[0] if lost else None
        if lost:
            failures.append(f"STATUS.CDR_LOCK set in every read from link-up: clear "
                            f"at {lost[:4]}")
        if result.link_rises != 1 or result.link_fall is not None:
            failures.append(f"o_link_up rises once and stays high: {result.link_rises} "
                            f"rises, first fall at {result.link_fall}")
        if bench.cycle - result.link_cycle < TRACK_CYCLES:
            failures.append(f"{TRACK_CYCLES} cycles from link-up: {bench.cycle - result.link_cycle}")

        # window MSE from the settle bound of the class
        v0 = v0_of(bench)
        result.v0 = v0
        band_from = max(reference_cycle, (v0 or 0) + bounds.settle)
        values = np.array([value for cycle, value in bench.mse_windows()
                           if cycle >= band_from], dtype=float)
        result.mse_band_from = band_from
        result.mse_window_values = [int(value) for value in values]
        if v0 is None:
            failures.append("first VGA cycle v0 in the closed lane model: none")
        if len(values) < 2 or values.min() <= 0:
            result.mse_band_db = None
            failures.append(f"MSE windows from cycle {band_from}: {len(values)}")
        else:
            result.mse_band_db = round(float(10 * np.log10(values.max() / values.min())), 3)
            result.mse_band = [int(values.min()), int(values.max())]
            if result.mse_band_db > MSE_BAND_DB:
                failures.append(f"window MSE inside a {MSE_BAND_DB} dB band from cycle "
                                f"{band_from}: {values.min():.0f} to {values.max():.0f}, "
                                f"{result.mse_band_db} dB")

        # host errors against the receiver over the same words
        result.model_errors = None if counter.failed else counter.errors
        result.model_pieces = str(counter.pieces[:24])
        if counter.failed:
            failures.append(f"double-precision receiver aligned on every piece of the "
                            f"checked span: not on {counter.failed[:2]}")
        elif result.errors is not None and result.errors > counter.errors:
            failures.append(f"host errors at most those of the double-precision receiver "
                            f"with {DFE_TAPS} DFE taps over the checked span: "
                            f"{result.errors} against {counter.errors}")
        failures += checker_failures(result, literal=noise == CDR_NOISE)
    else:
        failures.append(f"o_link_up within {link_wait} cycles: none "
                        f"(states {result.states})")
    if result.diverged:
        failures.append(f"divergence guard quiet: set at {result.diverge_cycles}")
    summary = result.summary()
    summary["post_cursor_taps"] = getattr(result, "post_cursor_taps", {})
    summary["phase_range"] = getattr(result, "phase_range", None)
    summary["mse_band"] = getattr(result, "mse_band", None)
    summary["mse_window_values"] = getattr(result, "mse_window_values", [])
    record(RESULTS, name, summary)
    dut._log.info(f"{name}: {summary}")
    if failures:
        bench.fail(f"tracking on the {loss_db:g} dB channel at {ppm:+g} ppm, noise "
                   f"{result.noise} TX units, every coefficient but c(m-1) adapting, "
                   f"h2 included, link-up at {result.link_cycle}",
                   "every criterion", "; ".join(failures[:12]))


# =============================================================================
# Pair rule with a frozen partner
# =============================================================================
class SpanTapReads:
    """LIVE.DFE and c(m+2) read every TAP_PERIOD against the closed lane model.

    Called every cycle, it records the model's live h1, h2 and c(m+2) after
    the cycle, and a read must match the model in some cycle from the one
    before its setup phase to its access phase.
    """

    def __init__(self, bench, main_pos):
        regs = bench.regs
        self.bench = bench
        self.tap = main_pos + 2
        self.addrs = (regs.bank("LIVE", "DFE"), regs.bank("LIVE", "FFE_TAP", self.tap))
        self.model = {}             # cycle: (h1, h2, c(m+2))
        self.pending = []
        self.samples = []           # (setup cycle, h1, h2, c(m+2))
        self.mismatches = []

    def __call__(self):
        bench = self.bench
        self.record()
        if bench.cycle % TAP_PERIOD == 0:
            self.pending.append([bench.post(addr) for addr in self.addrs])
        self.collect()
        return False

    def record(self):
        live = self.bench.lane.adapt.live
        self.model[self.bench.cycle] = (live.h1, live.h2, live.ffe[self.tap])

    def collect(self):
        while self.pending and self.pending[0][-1].done:
            dfe, tap = self.pending.pop(0)
            seen = (signed(dfe.rdata), signed(dfe.rdata >> 16), signed(tap.rdata))
            self.samples.append((dfe.setup_cycle,) + seen)
            for name, transfer, fields in (("LIVE.DFE (h1, h2)", dfe, slice(0, 2)),
                                           ("LIVE c(m+2)", tap, slice(2, 3))):
                wanted = {self.model[cycle][fields]
                          for cycle in range(transfer.setup_cycle - 1,
                                             transfer.access_cycle + 1)
                          if cycle in self.model}
                if seen[fields] not in wanted:
                    self.mismatches.append((transfer.setup_cycle, name, sorted(wanted),
                                            seen[fields]))


async def pair_frozen_run(dut, name, seed):
    """Tracking, then ADAPT_FREEZE.H1 and a commit of the live set with h1 lowered."""
    bounds = CLASS_BOUNDS[25.0]
    link_wait = max(COLD_START_RUN, WRITE_CYCLES + FIRST_VGA + SIGDET_START + bounds.link)
    bench, result = new_watch(dut, name, seed, 0.0,
                              max_cycles=link_wait + PAIR_SETTLE + PAIR_CYCLES + 4000,
                              follow=True)
    regs = bench.regs
    await bring_up(bench, main_en=True, free_h2=True)
    await watch_until(bench, result, link_wait,
                      stop=lambda: result.link_cycle is not None)
    failures = []
    reads = None
    if result.link_cycle is not None:
        await watch_until(bench, result, result.link_cycle + PAIR_SETTLE)
        before = await bench.live_set()
        reads = SpanTapReads(bench, before.main_pos)

        # h1 frozen, then the live set committed with h1 lowered
        freeze = await bench.read_now(regs.addr("ADAPT_FREEZE"))
        bench.post(regs.addr("ADAPT_FREEZE"), regs.put("ADAPT_FREEZE", "H1", 1, freeze))
        committed = replace(before, h1=before.h1 - H1_LOWERED)
        bench.post_set(committed)
        commit = bench.post_commit()
        await watch_until(bench, result, bench.cycle + COMMIT_LIMIT,
                          stop=lambda: reads() or commit.done)
        if not commit.done:
            bench.fail("commit of the live set with h1 lowered", f"within {COMMIT_LIMIT} "
                       "cycles", "not done")
        commit_cycle = commit.access_cycle
        result.commit_cycle = commit_cycle
        await watch_until(bench, result, commit_cycle + PAIR_CYCLES, stop=reads)
        while reads.pending:
            await bench.cycle_once()
            reads.record()
            reads.collect()
    finish_figures(bench, result)

    if reads is not None:
        after = [sample for sample in reads.samples if sample[0] > commit_cycle + 1]
        series = [committed.ffe[reads.tap]] + [sample[3] for sample in after]
        steps = np.diff(series)
        result.span_tap_before = committed.ffe[reads.tap]
        result.span_tap_after = series[-1]
        result.span_tap_down_steps = int(np.count_nonzero(steps < 0))
        result.span_tap_up_steps = int(np.count_nonzero(steps > 0))
        result.h1_committed = committed.h1
        result.h1_reads = str(sorted({sample[1] for sample in after}))
        result.h2_range = str((min(s[2] for s in after), max(s[2] for s in after))
                              if after else None)
        result.live_reads = len(reads.samples)
        if reads.mismatches:
            failures.append(f"LIVE reads of h1, h2 and c(m+2) against the closed lane "
                            f"model: {len(reads.mismatches)} differ, first (setup cycle, "
                            f"read, expected, seen) {reads.mismatches[:3]}")
        if result.span_tap_down_steps < SPAN_DOWN_STEPS:
            failures.append(f"c(m+2) lowered at least {SPAN_DOWN_STEPS} times after the "
                            f"commit: {result.span_tap_down_steps} down steps from "
                            f"{result.span_tap_before} to {result.span_tap_after}")
        if any(sample[1] != committed.h1 for sample in after):
            failures.append(f"frozen h1 at the committed {committed.h1} in every read "
                            f"after the commit: {result.h1_reads}")
        if result.link_rises != 1 or result.link_fall is not None:
            failures.append(f"o_link_up rises once and stays high: {result.link_rises} "
                            f"rises, first fall at {result.link_fall}")
    else:
        failures.append(f"o_link_up within {link_wait} cycles: none "
                        f"(states {result.states})")
    summary = result.summary()
    record(RESULTS, name, summary)
    dut._log.info(f"{name}: {summary}")
    if failures:
        bench.fail(f"tracking on the 25 dB channel at 0 ppm with ADAPT_FREEZE.H1 set "
                   f"and the live set committed with h1 lowered by {H1_LOWERED}, "
                   f"link-up at {result.link_cycle}",
                   "every criterion", "; ".join(failures[:8]))


@cocotb.test()
async def test_tracking_plus_90ppm(dut):
    await tracking_run(dut, "test_tracking_plus_90ppm", SEED, 90.0)


@cocotb.test()
async def test_tracking_minus_90ppm(dut):
    await tracking_run(dut, "test_tracking_minus_90ppm", SEED + 1, -90.0)


@cocotb.test()
async def test_tracking_15db_0ppm(dut):
    await tracking_run(dut, "test_tracking_15db_0ppm", SEED + 2, 0.0, loss_db=15.0,
                       noise=NOISE["dfe"], preset=2)


@cocotb.test()
async def test_tracking_pair_frozen_partner(dut):
    await pair_frozen_run(dut, "test_tracking_pair_frozen_partner", PAIR_SEED)
