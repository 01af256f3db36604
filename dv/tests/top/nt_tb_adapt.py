# =============================================================================
# nt_tb_adapt.py : adaptation and fault-recovery testbench helpers
# =============================================================================

import os
import time
from pathlib import Path

import numpy as np

from nt_adapt_loops import (MSE_MARGIN_DB, TAP_TOLERANCE, fir_response,  # noqa: F401
                            level_unit, mmse_reference, mse_limit)
from dataclasses import replace

from nt_ref import MODE_MLSE, N_SLICE, N_TAPS, RESET_SET, SRC_PRBS31, CoefSet
from nt_tb_channel import (BANK_FFE, BANK_TAP_BITS, CLEAN_WORDS, RESET_CYCLES,
                           SequencerBench, record, results_file,
                           sequencer_start)
from nt_tb_loops import STATE_CODE, LoopBench

# =============================================================================
# Constants
# =============================================================================
NORMAL = 0
FAST = 1
CLEAN_WINDOW = 256
RECOVERY_BOUND = 30000
STATE_NAME = {code: name for name, code in STATE_CODE.items()}


# =============================================================================
# Register words
# =============================================================================
def adapt_word(regs, win, dead_zone, slice_win=0):
    word = regs.put("PROF_ADAPT", "WIN", win)
    word = regs.put("PROF_ADAPT", "DEAD_ZONE", dead_zone, word)
    return regs.put("PROF_ADAPT", "SLICE_WIN", slice_win, word)


def freeze_word(regs, taps=(), h1=False, a=False, levels=False, vga=False,
                h2=False):
    word = sum(1 << tap for tap in taps)
    for name, on in (("H1", h1), ("A", a), ("LEVELS", levels), ("VGA", vga),
                     ("H2", h2)):
        if on:
            word = regs.put("ADAPT_FREEZE", name, 1, word)
    return word


def guard_word(regs, mse_limit, min_spacing=32):
    word = regs.put("GUARD", "MSE_LIMIT", mse_limit)
    return regs.put("GUARD", "MIN_SPACING", min_spacing, word)


def start_set(mode, main_pos, gain, level, h1=0, a=0, h2=0):
    taps = [0] * N_TAPS
    taps[main_pos] = gain
    return CoefSet(mode=mode, main_pos=main_pos, ffe=tuple(taps), h1=h1, a=a,
                   level=tuple(level), h2=h2)


# =============================================================================
# Bench
# =============================================================================
class AdaptBench(LoopBench):
    """External loopback through the ADC port, with noise and faults.

    The ADC word is the model's DAC word times two, plus Gaussian noise,
    rounded and clipped to the ADC range. A fault function, when set,
    rewrites the word.
    """

    def __init__(self, dut, test, seed, max_cycles, sigma=0.0):
        super().__init__(dut, test, seed, max_cycles)
        self.sigma = sigma
        self.scale = 1.0
        self.noise_rng = np.random.default_rng(seed + 0x0DD)
        self.fault = None
        self.adc_source = self.channel_word
        self.tx_source = lambda cycle: self.random_host()
        # adaptation moves the live set, which the lane model does not follow
        self.check_rx = False
        self.check_loops = False

    def channel_word(self, cycle):
        samples = self.scale * self.loop_word(cycle).astype(float)
        if self.sigma:
            samples += self.noise_rng.normal(0.0, self.sigma, len(samples))
        samples = np.clip(np.rint(samples), -128, 127).astype(np.int64)
        if self.fault is not None:
            samples = self.fault(samples)
        return samples

    # -------------------------------------------------------------------------
    # Register shorthands
    # -------------------------------------------------------------------------
    async def live(self):
        return CoefSet.from_bank_words(await self.read_bank("LIVE"))

    async def mse_windows(self, count, window):
        """MSE register once per window, starting one window from now."""
        values = []
        for _ in range(count):
            await self.run(window)
            values.append(await self.read(self.regs.addr("MSE")))
        return values

    async def clean_window(self, cycles=CLEAN_WINDOW):
        """Clear the counters, run, and return (lock, bit errors)."""
        regs = self.regs
        await self.command("CLR_CNT")
        await self.run(cycles)
        lock = regs.get("CHK_STATUS", "LOCK",
                        await self.read(regs.addr("CHK_STATUS")))
        errors = await self.read(regs.addr("CHK_ERR_BITS"))
        return lock, errors

    async def events(self):
        regs = self.regs
        word = await self.read(regs.addr("INT_STATUS"))
        return {name: regs.get("INT_STATUS", name, word)
                for name in ("DIVERGE", "ROLLBACK", "FALLBACK", "LOS", "LOL",
                             "TIMEOUT", "LINK_UP")}

    async def seq_status(self):
        regs = self.regs
        word = await self.read(regs.addr("SEQ_STATUS"))
        return {name: regs.get("SEQ_STATUS", name, word)
                for name in ("STATE", "ROLLBACKS", "FALLBACKS", "TIMEOUTS")}


# =============================================================================
# Sequencer set-up
# =============================================================================
async def configure_sequencer(bench, snap_interval, snap_clean, mse_win,
                              mse_limit_value, adapt_win=0, dead_zone=8,
                              timeouts=(8, 8, 16, 32), max_rollback=4):
    """Fast-acquire profile with short windows, external loopback, PRBS-31."""
    regs = bench.regs
    await bench.write(regs.addr("PROF_ADAPT", FAST),
                      adapt_word(regs, adapt_win, dead_zone))
    sd, vga, cdr, adapt = timeouts
    await bench.write(regs.addr("PROF_TIMEOUT", FAST),
                      sd | vga << 8 | cdr << 16 | adapt << 24)
    await bench.write(regs.addr("PROF_SNAP", FAST),
                      snap_interval | snap_clean << 8)
    await bench.write(regs.addr("SIGDET"), 0 | 16 << 8 | 8 << 16)
    await bench.write(regs.addr("CDR_LOCK1"), 0)
    await bench.write(regs.addr("MON_CTRL"), mse_win | 4 << 8)
    await bench.write(regs.addr("ADAPT_FREEZE"),
                      freeze_word(regs, vga=True, h2=True))
    await bench.write(regs.addr("GUARD"), guard_word(regs, mse_limit_value))
    await bench.write(regs.addr("SEQ_CTRL"), max_rollback)
    await bench.write(regs.addr("INT_STATUS"), 0xFFFFFFFF)
    await bench.set_ctrl(loopback=0, tx_src=SRC_PRBS31, chk_pat=1, chk_en=1,
                         profile=FAST)


async def bring_up(bench, limit, label):
    """Enable the sequencer and wait for TRACK; returns the first TRACK poll."""
    await bench.set_ctrl(seq_en=1)
    sample = await bench.watch(
        limit, stop=lambda sample: sample[1] == STATE_CODE["TRACK"])
    if sample is None or sample[1] != STATE_CODE["TRACK"]:
        bench.fail(f"{label}: TRACK within {limit} cycles of SEQ_EN "
                   f"(state changes as (cycle, state): {state_trace(bench)})",
                   "TRACK", STATE_NAME.get(sample[1]) if sample else None)
    return sample


def state_trace(bench, since=None):
    """(cycle, state name) at every change of the polled state."""
    trace = []
    last = None
    for sample in bench.samples:
        if since is not None and sample[0] < since:
            continue
        if sample[1] != last:
            trace.append((sample[0], STATE_NAME.get(sample[1], sample[1])))
            last = sample[1]
    return trace[-30:]


# =============================================================================
# Faults
# =============================================================================
def signal_loss(samples):
    return np.zeros_like(samples)


def stuck_slice(slice_index, code):
    def fault(samples):
        samples = samples.copy()
        samples[np.arange(len(samples)) % N_SLICE == slice_index] = code
        return samples
    return fault


def amplitude_drop(samples):
    """A quarter of the signal, so every error and the window MSE explode."""
    return samples // 4


async def recover(bench, start, label, bound=RECOVERY_BOUND):
    """Wait for TRACK and then a clean checker window.

    Returns (TRACK poll cycle, cycle of the clean window's start). Fails if
    either does not come within bound cycles of start.
    """
    track = None
    while bench.cycle - start < bound:
        if track is None:
            left = bound - (bench.cycle - start)
            sample = await bench.watch(
                min(left, 2000),
                stop=lambda sample: sample[1] == STATE_CODE["TRACK"])
            if sample is not None and sample[1] == STATE_CODE["TRACK"]:
                track = sample[0]
            continue
        window_start = bench.cycle
        lock, errors = await bench.clean_window()
        state = (await bench.seq_status())["STATE"]
        if lock and errors == 0 and state == STATE_CODE["TRACK"]:
            return track, window_start
        if state != STATE_CODE["TRACK"]:
            track = None
    bench.fail(f"{label}: TRACK and a {CLEAN_WINDOW}-cycle error-free PRBS "
               f"window within {bound} cycles of cycle {start} (state "
               f"changes: {state_trace(bench, since=start)})",
               "recovery", f"TRACK at {track}, none clean")


# =============================================================================
# Fault campaign on the channel
# =============================================================================
CAMPAIGN_LIST = "fault_campaign.txt"
CAMPAIGN_RESULTS = "fault_campaign.json"
CAMPAIGN_MSE_LIMIT = 512
COLD_START_LIMIT = 40000
SETTLE_CYCLES = 1024        # clean cycles after the window before the next fault
LATE_WAIT = 30000           # extra wait for a missed recovery, to go on
SETTLED_LIMIT = 20000       # link up to SEQ_STATUS.SEARCH clear
UNIFORM_NOISE = 4.0         # LSB either side, runs from the reset set


def campaign_rows(run):
    """Injections of one run from the committed list, in order."""
    path = Path(os.environ.get("NT_ROOT", Path(__file__).resolve().parents[3]))
    path = path / "dv" / "tests" / "cases" / CAMPAIGN_LIST
    rows = []
    for line in path.read_text().splitlines():
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = line.split()
        if len(fields) != 10:
            raise ValueError(f"{CAMPAIGN_LIST}: unparsed line: {line!r}")
        (name, number, ppm, mode, start, kind, anchor, cycle, length,
         target) = fields
        if mode not in ("dfe", "mlse") or start not in ("commit", "reset"):
            raise ValueError(f"{CAMPAIGN_LIST}: unparsed line: {line!r}")
        if name != run:
            continue
        values = {}
        if target != "-":
            values = {key: int(value) for key, value in
                      (item.split("=") for item in target.split(","))}
        rows.append({"run": name, "number": int(number), "ppm": int(ppm),
                     "mode": mode, "start": start, "kind": kind, "anchor": anchor, "cycle": int(cycle),
                     "length": int(length), "target": values})
    if not rows:
        raise ValueError(f"{CAMPAIGN_LIST}: no injections for run {run}")
    return rows


def injection_name(row):
    target = ",".join(f"{key}={value}" for key, value in row["target"].items())
    return (f"{row['run']}{row['number']} {row['kind']} {row['anchor']}+"
            f"{row['cycle']} for {row['length']}" + (f" ({target})" if target
                                                     else ""))


class FaultPlan:
    """One injection planted through the ADC model or the step request."""

    def __init__(self, bench, row):
        self.bench = bench
        self.row = row
        self.start = None
        self.end = None
        self.bad_words = 0
        self.forced = 0
        self.reached = False

    def begin(self):
        bench, row = self.bench, self.row
        kind, target = row["kind"], row["target"]
        if kind == "loss":
            bench.adc.signal_on = False
        elif kind == "stuck":
            bench.adc.stuck[target["slice"]] = target["code"]
        elif kind == "tap" and "step" in target:
            # the first forced cycle is the cycle of the start
            bench.forces["tap"] = self.step_tap
            self.step_tap(bench)
        elif kind == "tap":
            bench.forces["tap"] = self.hold_tap
        self.start = bench.time

    def step_tap(self, bench):
        """Force one step of the tap in every cycle of the fault."""
        from cocotb.handle import Force
        tap, step = self.row["target"]["tap"], self.row["target"]["step"]
        up = 1 << tap if step > 0 else 0
        down = 1 << tap if step < 0 else 0
        adapt = bench.dut.u_adapt
        for handle, word in zip((adapt.step_valid, adapt.step_up,
                                 adapt.step_down), (1, up, down)):
            handle.value = Force(word)
        bench.forced_step = ({tap} if up else set(), {tap} if down else set())
        self.forced += 1

    def hold_tap(self, bench):
        """Step the tap toward its value through the forced step request.

        The request enters the live bank of nt_adapt, so the divergence guard
        sees the tap as it would see an adaptation step. The engine's own
        request is replaced in the cycles in which the tap is off its value.
        """
        from cocotb.handle import Force, Release
        tap, value = self.row["target"]["tap"], self.row["target"]["value"]
        low = BANK_FFE + tap * BANK_TAP_BITS
        field = bench.live_handle.value.to_unsigned() >> low
        field &= (1 << BANK_TAP_BITS) - 1
        if field >> (BANK_TAP_BITS - 1):
            field -= 1 << BANK_TAP_BITS
        adapt = bench.dut.u_adapt
        handles = (adapt.step_valid, adapt.step_up, adapt.step_down)
        if field == value:
            self.reached = True
            for handle in handles:
                handle.value = Release()
            return
        up = 1 << tap if field < value else 0
        down = 1 << tap if field > value else 0
        for handle, word in zip(handles, (1, up, down)):
            handle.value = Force(word)
        bench.forced_step = ({tap} if up else set(), {tap} if down else set())
        self.forced += 1

    def finish(self):
        bench, row = self.bench, self.row
        if row["kind"] == "loss":
            bench.adc.signal_on = True
        elif row["kind"] == "stuck":
            bench.adc.stuck.pop(row["target"]["slice"], None)
        else:
            from cocotb.handle import Release
            bench.forces.pop("tap", None)
            adapt = bench.dut.u_adapt
            for handle in (adapt.step_valid, adapt.step_up, adapt.step_down):
                handle.value = Release()
            # the force of this cycle ran before the release, so the lane
            # sees no step in it
            if bench.forced_step is not None:
                bench.forced_step = None
                self.forced -= 1
        self.end = bench.time


async def await_recovery(bench, since, bound):
    """Wait for link up and error-free words that last.

    Returns the time of the first cycle of the lasting good stretch, or None
    if no stretch of CLEAN_WORDS + SETTLE_CYCLES good cycles started within
    bound cycles of since.
    """
    needed = CLEAN_WORDS + SETTLE_CYCLES
    while bench.time - since <= bound + needed:
        await bench.step()
        if bench.good_run >= needed and bench.good_start >= since:
            return bench.good_start
        if bench.good_run == 0 and bench.time - since > bound:
            return None
    return None


async def reset_start(bench, mode):
    """Reset set, one CTRL write; MLSE mode first commits it in that mode."""
    regs = bench.regs
    await bench.start(RESET_CYCLES)
    if mode == "mlse":
        await bench.commit_set(replace(RESET_SET, mode=MODE_MLSE))
    ctrl = 0
    for name in ("SEQ_EN", "PROFILE", "CHK_EN", "CHK_PAT"):
        ctrl = regs.put("CTRL", name, 1, ctrl)
    transfer = await bench.write(regs.addr("CTRL"), ctrl)
    return transfer.access_cycle + 1


async def run_campaign(dut, run, seed):
    """Cold start, then the injections of one run; records every outcome."""
    rows = campaign_rows(run)
    results_file(CAMPAIGN_RESULTS).unlink(missing_ok=True)
    ppm, mode, start = rows[0]["ppm"], rows[0]["mode"], rows[0]["start"]
    needed = CLEAN_WORDS + SETTLE_CYCLES
    budget = COLD_START_LIMIT + sum(row["cycle"] + row["length"]
                                    + RECOVERY_BOUND + needed + 2000
                                    for row in rows)
    if start == "reset":
        budget += len(rows) * (SETTLED_LIMIT + LATE_WAIT)
    test = f"test_fault_campaign_{run}"
    if start == "reset":
        bench = SequencerBench(dut, test, seed, budget, ppm=ppm, noise=0.0,
                               follow=True, mode=mode)
        bench.adc.uniform = UNIFORM_NOISE
    else:
        bench = SequencerBench(dut, test, seed, budget, ppm=ppm, follow=True,
                               mode=mode)
    bench.find_live("live_bank")
    regs = bench.regs
    wall = time.monotonic()
    results = []

    async def status():
        word = await bench.read(regs.addr("SEQ_STATUS"))
        return {name: regs.get("SEQ_STATUS", name, word)
                for name in ("ROLLBACKS", "FALLBACKS", "TIMEOUTS")}

    # cold start, with a fault during acquisition where the list asks
    if start == "reset":
        enable = await reset_start(bench, mode)
    else:
        enable = await sequencer_start(bench, CAMPAIGN_MSE_LIMIT,
                                       lock_window=None)
    first = rows[0]
    if not first["anchor"].startswith("acquire"):
        ready = await await_recovery(bench, bench.time, COLD_START_LIMIT)
        if ready is None:
            record(CAMPAIGN_RESULTS, f"{run}_cold_start",
                   {"ppm": ppm, "recovered": None,
                    "states": bench.state_trace()})
            bench.fail(f"cold start at {ppm:+d} ppm: link up and "
                       f"{needed} error-free cycles within "
                       f"{COLD_START_LIMIT} cycles of SEQ_EN (cycle {enable})",
                       "recovery", f"none (states {bench.state_trace()})")
        record(CAMPAIGN_RESULTS, f"{run}_cold_start",
               {"ppm": ppm, "recovered": ready})

    misses = []
    previous_before = None
    for row in rows:
        name = injection_name(row)
        plan = FaultPlan(bench, row)
        anchor = row["anchor"]

        # anchor
        if anchor.startswith("acquire"):
            state = STATE_CODE[anchor.split(":")[1]]
            if await bench.wait_state({state}, COLD_START_LIMIT) is None:
                misses.append(f"{name}: state {anchor} never reached")
                break
            await bench.run(row["cycle"])
        elif anchor == "rollback":
            rollbacks = previous_before["ROLLBACKS"]
            reached = await bench.wait_for(
                lambda bench: any(sample[2] > rollbacks
                                  for sample in bench.samples[-2:]),
                RECOVERY_BOUND)
            if reached is None:
                misses.append(f"{name}: no rollback after the previous fault")
                break
            await bench.run(row["cycle"])
        elif anchor == "commit":
            await bench.run(CLEAN_WORDS)
        elif anchor == "settled":
            settled = await bench.wait_for(
                lambda bench: (bench.link_now and bench.search_now == 0
                               and bench.samples[-1][1] == STATE_CODE["TRACK"]),
                SETTLED_LIMIT)
            if settled is None:
                misses.append(f"{name}: link up with SEQ_STATUS.SEARCH clear "
                              f"within {SETTLED_LIMIT} cycles")
                break
            await bench.run(row["cycle"])
        else:
            await bench.run(row["cycle"])

        # fault, from the access phase of the commit where the list asks
        start_at = [None if anchor == "commit" else 0]

        def begin(bench, plan=plan, start_at=start_at):
            commit = getattr(plan, "commit", None)
            if start_at[0] is None and commit.phase == "setup":
                start_at[0] = bench.time + plan.row["cycle"]
            if start_at[0] is not None and bench.time >= start_at[0]:
                bench.forces.pop("begin")
                plan.begin()

        before = await status()
        if anchor == "commit":
            plan.commit = bench.post(regs.addr("CMD"),
                                     regs.const("CMD_COMMIT_MASK"))
        bench.forces["begin"] = begin
        while plan.start is None:
            await bench.step()
        errors_before = bench.stream_bad
        held_end = plan.start + row["length"]
        await bench.wait_for(lambda bench: bench.time >= held_end - 1,
                             row["length"] + 1)
        bench.forces["end"] = lambda bench: (bench.forces.pop("end"),
                                             plan.finish())
        await bench.step()
        plan.bad_words = bench.stream_bad - errors_before
        during = await status()

        # recovery, or straight on when the next fault lands in its rollback
        follows = (row is not rows[-1]
                   and rows[rows.index(row) + 1]["anchor"] == "rollback")
        recovered = late = None
        if not follows:
            recovered = await await_recovery(bench, plan.end, RECOVERY_BOUND)
            if recovered is None:
                late = await await_recovery(bench, bench.time, LATE_WAIT)
        after = await status()
        if anchor == "commit":
            word = await bench.read(regs.addr("INT_STATUS"))
            if not regs.get("INT_STATUS", "COMMIT_DONE", word):
                misses.append(f"{name}: INT_STATUS.COMMIT_DONE after the "
                              f"commit at cycle {plan.commit.access_cycle} "
                              f"under the fault: expected 1, seen 0")
        outcome = {
            "kind": row["kind"], "anchor": anchor, "cycle": row["cycle"],
            "length": row["length"], "target": row["target"], "ppm": ppm,
            "mode": mode, "start": start,
            "start": plan.start, "end": plan.end,
            "bad_words_during_fault": plan.bad_words,
            "forced_steps": plan.forced,
            "tap_reached": (plan.reached if row["kind"] == "tap"
                            and "value" in row["target"] else None),
            "rollbacks": after["ROLLBACKS"] - before["ROLLBACKS"],
            "fallbacks": after["FALLBACKS"] - before["FALLBACKS"],
            "timeouts": after["TIMEOUTS"] - before["TIMEOUTS"],
            "rollbacks_while_held": during["ROLLBACKS"] - before["ROLLBACKS"],
            "fallbacks_while_held": during["FALLBACKS"] - before["FALLBACKS"],
            "recovered": "with the next injection" if follows else recovered,
            "recovery_cycles": (recovered - plan.end) if recovered else None,
            "late_recovery": late,
            "late_recovery_cycles": (late - plan.end) if late else None,
            "slips": len(bench.stream.slips),
            "states": [(time_, STATE_NAME.get(state, state)) for time_, state
                       in bench.state_trace(plan.start - 64)],
        }
        results.append(outcome)
        record(CAMPAIGN_RESULTS, f"{run}{row['number']}", outcome)
        dut._log.info(f"{name}: {outcome}")
        if recovered is None and not follows:
            misses.append(f"{name}: link up and {needed} error-free cycles "
                          f"within {RECOVERY_BOUND} cycles of the fault end at "
                          f"{plan.end} (states {outcome['states']})")
            if late is None:
                break
        previous_before = before

    seconds = time.monotonic() - wall
    record(CAMPAIGN_RESULTS, f"{run}_run",
           {"injections": len(results), "wall_seconds": round(seconds, 1),
            "cycles": bench.time,
            "cycles_per_second": round(bench.time / seconds, 1),
            "model_words": bench.model_words})
    bench.expect(bench.model_words > 0, f"run {run}: host words compared with the "
                 "closed lane model", "at least one", 0)
    bench.expect(len(results) == len(rows) and not misses,
                 f"run {run} at {ppm:+d} ppm in {mode.upper()} mode: "
                 f"{len(results)} of {len(rows)} "
                 f"injections ran", "every injection recovered",
                 "; ".join(misses) or "not all ran")
    return results
