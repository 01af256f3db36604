# =============================================================================
# test_bringup_retry.py : 25 dB cold start after a failed CDR try
# =============================================================================

import cocotb

from nt_tb_ladder import (ADAPTING, CDR, FIRST_VGA, LONGEST_TRY, SIGDET_START,
                          WRITE_CYCLES, cdr_timeouts, ladder_figures, stay_up)
from nt_tb_link import FAST_TIMEOUTS, STATUS_POLL, cold_start_case

RESULTS = "bringup_retry.json"

STEP_PPM = 150.0                # past the 97.7 ppm that the PI code can follow
CDR_TIMEOUT = 256 * FAST_TIMEOUTS["CDR"]
LOCK_WINDOWS = 2 * 256          # two lock windows at CDR_LOCK1.WIN 4
STEP_CYCLES = CDR_TIMEOUT - LOCK_WINDOWS

# The second try has no bound of its own, so the run gives the failed first
# try (VGA and CDR timeouts) and one longest try before the final windows.
FIRST_TRY = 256 * (FAST_TIMEOUTS["VGA"] + FAST_TIMEOUTS["CDR"])
RETRY_RUN = stay_up(WRITE_CYCLES + FIRST_VGA + SIGDET_START + FIRST_TRY + LONGEST_TRY)


class FrequencyStep:
    """Far-end clock step during the first CDR acquisition.

    The step starts at the first STATUS read in CDR and ends two lock
    windows before the CDR timeout, so that the loop flag cannot rise in
    the first try and the second try sees the channel at its own offset.
    """

    def __init__(self, ppm):
        self.ppm = ppm
        self.start = None
        self.end = None

    def __call__(self, bench):
        reads = bench.polls["STATUS"]
        if self.start is None:
            if reads and bench.regs.get("STATUS", "SEQ_STATE", reads[-1][1]) == CDR:
                self.start = bench.cycle
                bench.adc.ppm = self.ppm + STEP_PPM
        elif self.end is None and bench.cycle >= self.start + STEP_CYCLES:
            self.end = bench.cycle
            bench.adc.ppm = self.ppm


def retry_figures(step):
    """Failure lines of the failed first try and the second try on P0."""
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

        # the second try comes from a restore on P0, with no load
        after = [word for cycle, word in reads if timeout is not None and cycle >= timeout]
        restored = any(field(word, "ROLLBACKS") for word in after)
        presets = sorted({field(word, "PRESET") for _, word in reads})
        result.restores = field(reads[-1][1], "ROLLBACKS")
        if not restored or presets != [0]:
            failures.append(f"second try at P0 from a restore, with no preset load: "
                            f"ROLLBACKS read after the timeout {restored}, PRESET in the "
                            f"reads {presets}")

        # lock, settling and link-up after the second try have no bound
        v0 = result.v0
        result.lock_from_v0 = None if result.lock_cycle is None else result.lock_cycle - v0
        result.settle_from_v0 = (None if result.settle_cycle is None
                                 else result.settle_cycle - v0)
        result.link_from_v0 = None if result.link_cycle is None else result.link_cycle - v0
        result.search_off_from_v0 = (None if result.search_off is None
                                     else result.search_off - v0)
        return failures
    return figures


def retry_case(ppm):
    step = FrequencyStep(ppm)
    run = RETRY_RUN
    return cold_start_case(RESULTS, 25.0, ppm, bounds=(run, run, None), end=run,
                           extra=retry_figures(step), during=step)


# =============================================================================
# First CDR acquisition on P0 lost to a frequency step
# =============================================================================
@cocotb.test()
@retry_case(0.0)
async def test_bringup_retry_25db_freq_step(dut):
    ...

