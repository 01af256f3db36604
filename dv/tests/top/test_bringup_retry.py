# =============================================================================
# test_bringup_retry.py : 25 dB cold start after a failed CDR try
# =============================================================================

import cocotb

from nt_tb_ladder import (ADAPTING, CDR, CLASS_BOUNDS, FIRST_VGA, SIGDET_START,
                          WRITE_CYCLES, cdr_timeouts, ladder_figures, stay_up,
                          vga_starts)
from nt_tb_link import FAST_TIMEOUTS, STATUS_POLL, cold_start_case

RESULTS = "bringup_retry.json"

STEP_PPM = 150.0                # past the 97.7 ppm that the PI code can follow
CDR_TIMEOUT = 256 * FAST_TIMEOUTS["CDR"]
LOCK_WINDOWS = 2 * 256          # two lock windows at CDR_LOCK1.WIN 4
STEP_CYCLES = CDR_TIMEOUT - LOCK_WINDOWS
STAGE_STEP_CYCLES = 8 * LOCK_WINDOWS  # long enough for the loop flag to fall

# The return to P0 is bounded, and lock and link-up after it are not, so the
# run gives them the span of a first try at the class preset and the end of
# the search, then the final windows.
RETURN_BOUND = 59398            # v0 to the first VGA cycle on P0 again
RETRY_RUN = stay_up(WRITE_CYCLES + FIRST_VGA + SIGDET_START + RETURN_BOUND
                    + CLASS_BOUNDS[25.0].search_end)


class FrequencyStep:
    """Far-end clock step in the first try at P0.

    By default the step starts at the first STATUS read in CDR and ends two
    lock windows before the CDR timeout, so that the loop flag cannot rise
    in the first try and the lane sees the channel at its own offset again
    well before it returns to P0. With states set to the stages it starts
    at the first STATUS read in one of them instead, after lock.
    """

    def __init__(self, ppm, states=(CDR,), cycles=STEP_CYCLES):
        self.ppm = ppm
        self.states = states
        self.cycles = cycles
        self.start = None
        self.end = None

    def __call__(self, bench):
        reads = bench.polls["STATUS"]
        if self.start is None:
            if reads and bench.regs.get("STATUS", "SEQ_STATE", reads[-1][1]) in self.states:
                self.start = bench.cycle
                bench.adc.ppm = self.ppm + STEP_PPM
        elif self.end is None and bench.cycle >= self.start + self.cycles:
            self.end = bench.cycle
            bench.adc.ppm = self.ppm


def retry_figures(step):
    """Failure lines of the failed first try and the return to P0."""
    def figures(bench, result):
        failures = ladder_figures(bench, result)
        regs = bench.regs
        reads = bench.polls["SEQ_STATUS"]
        result.step_start = step.start
        result.step_end = step.end
        if step.start is None or step.end is None:
            failures.append(f"frequency step of {STEP_PPM:+g} ppm from the first STATUS "
                            f"read in CDR for {STEP_CYCLES} cycles: start {step.start}, "
                            f"end {step.end}")
            return failures

        def field(word, name):
            return regs.get("SEQ_STATUS", name, word)

        # the first CDR acquisition ends in its timeout, with no stage before it
        timeouts = cdr_timeouts(bench, reads)
        timeout = timeouts[0] if timeouts else None
        stages = [cycle for cycle, value in bench.field_series("STATUS", "SEQ_STATE")
                  if value in ADAPTING]
        result.first_timeout = timeout
        result.first_stage = stages[0] if stages else None
        if timeout is None or (stages and stages[0] < timeout) or timeout < step.end:
            failures.append(f"first CDR acquisition ended by its timeout after the step "
                            f"ended at {step.end}, before any stage: first read with a "
                            f"CDR timeout at {timeout}, first stage read at "
                            f"{result.first_stage}")
        limit = step.start + CDR_TIMEOUT + 2 * STATUS_POLL
        if timeout is not None and timeout > limit:
            failures.append(f"CDR timeout {CDR_TIMEOUT} cycles after CDR acquisition began "
                            f"(step start {step.start}, reads every {STATUS_POLL}): first "
                            f"read with a CDR timeout at {timeout}")

        # P1 and P2 rejected by the fit check, then P0 again by its bound
        starts = vga_starts(bench)
        result.vga_starts = str(starts[:8])
        order = [preset for _, preset in starts[:4]]
        kinds = getattr(result, "hold_list", [])
        if order != [0, 1, 2, 0] or [kind for _, kind in kinds[1:3]] != ["fit", "fit"]:
            failures.append(f"after the failed try, P1 and P2 loaded and each left by a "
                            f"fit rejection, then P0 again: presets in VGA {order}, holds "
                            f"{kinds[:4]}")
        back = starts[3][0] if order == [0, 1, 2, 0] else None
        result.p0_again = back
        limit = result.v0 + RETURN_BOUND + 2 * STATUS_POLL
        if back is None or back > limit:
            failures.append(f"first VGA read on P0 again by v0 + {RETURN_BOUND} (v0 "
                            f"{result.v0}, reads every {STATUS_POLL}): at {back}")

        # lock, settling and link-up after the return have no bound
        v0 = result.v0
        result.lock_from_v0 = None if result.lock_cycle is None else result.lock_cycle - v0
        result.settle_from_v0 = (None if result.settle_cycle is None
                                 else result.settle_cycle - v0)
        result.link_from_v0 = None if result.link_cycle is None else result.link_cycle - v0
        result.search_off_from_v0 = (None if result.search_off is None
                                     else result.search_off - v0)
        if back is not None and result.link_cycle is not None:
            result.lock_from_return = result.lock_cycle - back
            result.link_from_return = result.link_cycle - back
        return failures
    return figures


def stage_figures(step):
    """Failure lines of a first try at P0 lost in a stage, and the return to P0."""
    def figures(bench, result):
        failures = ladder_figures(bench, result)
        result.step_start = step.start
        result.step_end = step.end
        if step.start is None or step.end is None:
            failures.append(f"frequency step of {STEP_PPM:+g} ppm from the first STATUS "
                            f"read in a stage for {step.cycles} cycles: start {step.start}, "
                            f"end {step.end}")
            return failures

        # the first try fails after a stage, then P1 and P2 by the fit check
        starts = vga_starts(bench)
        result.vga_starts = str(starts[:8])
        order = [preset for _, preset in starts[:4]]
        kinds = [kind for _, kind in getattr(result, "hold_list", [])]
        if order != [0, 1, 2, 0] or kinds[:3] != ["stages", "fit", "fit"]:
            failures.append(f"a first try at P0 that fails after a stage, then P1 and P2 "
                            f"each left by a fit rejection, then P0 again: presets in VGA "
                            f"{order}, holds {kinds[:4]}")
        back = starts[3][0] if order == [0, 1, 2, 0] else None
        result.p0_again = back
        limit = result.v0 + RETURN_BOUND + 2 * STATUS_POLL
        if back is None or back > limit:
            failures.append(f"first VGA read on P0 again by v0 + {RETURN_BOUND} (v0 "
                            f"{result.v0}, reads every {STATUS_POLL}): at {back}")
        if back is not None and result.link_cycle is not None:
            result.lock_from_return = result.lock_cycle - back
            result.link_from_return = result.link_cycle - back
        return failures
    return figures


def retry_case(ppm):
    step = FrequencyStep(ppm)
    run = RETRY_RUN
    return cold_start_case(RESULTS, 25.0, ppm, bounds=(run, run, None), end=run,
                           extra=retry_figures(step), during=step)


def stage_case(ppm):
    step = FrequencyStep(ppm, states=ADAPTING, cycles=STAGE_STEP_CYCLES)
    run = RETRY_RUN
    return cold_start_case(RESULTS, 25.0, ppm, bounds=(run, run, None), end=run,
                           extra=stage_figures(step), during=step)


# =============================================================================
# First CDR acquisition on P0 lost to a frequency step
# =============================================================================
@cocotb.test()
@retry_case(0.0)
async def test_bringup_retry_25db_freq_step(dut):
    ...


# =============================================================================
# First try at P0 lost after lock, in a stage
# =============================================================================
@cocotb.test()
@stage_case(0.0)
async def test_bringup_retry_25db_stage_step(dut):
    ...
