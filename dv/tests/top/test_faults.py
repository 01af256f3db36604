# =============================================================================
# test_faults.py : snapshot promotion under a fault and a fault campaign
# =============================================================================

import cocotb

from nt_ref import CoefSet
from nt_tb_adapt import (AdaptBench, amplitude_drop, bring_up,
                         configure_sequencer, recover, signal_loss,
                         state_trace, stuck_slice)
from nt_tb_loops import STATE_CODE

SEED = 907
# the ADC phase does not follow the PI code here, so the channel has no ISI
# and the CDR votes balance
FIR = {"pre": 0, "main": 21, "post1": 0, "post2": 0}
START_LEVELS = (-480, -160, 160, 480)
DRIFT = 0.95
MSE_LIMIT = 1024
SNAP_INTERVAL = 4           # 1024 cycles
SNAP_CLEAN = 1              # 256 cycles, above 2^(2 + 5) + 32
INTERVAL_CYCLES = 1024
CLEAN_CYCLES = 256
MSE_WIN = 2
LEAD = 8                    # fault start before the predicted capture
FAULT_CYCLES = 2000
CAMPAIGN = 3


# =============================================================================
# Divergence that begins just before a capture
# =============================================================================
@cocotb.test()
async def test_fault_before_capture(dut):
    """A candidate captured after the fault began is never promoted."""
    bench = AdaptBench(dut, "test_fault_before_capture", SEED,
                       max_cycles=14000)
    await bench.start()
    regs = bench.regs
    await bench.set_fir(**FIR)
    await configure_sequencer(bench, SNAP_INTERVAL, SNAP_CLEAN, MSE_WIN,
                              MSE_LIMIT)
    await bench.commit(CoefSet(level=START_LEVELS))
    track = (await bring_up(bench, 5000, "start-up"))[0]

    # first capture and promotion, then a gain drift that moves the levels
    await bench.run(track + INTERVAL_CYCLES + CLEAN_CYCLES + 40 - bench.cycle)
    committed = await bench.read_bank("COMMITTED")
    lastgood = await bench.read_bank("LASTGOOD")
    live = CoefSet.from_bank_words(await bench.read_bank("LIVE"))
    bench.expect(lastgood != committed,
                 f"LASTGOOD after the first promotion (TRACK polled at "
                 f"{track}, committed levels {START_LEVELS}, live levels "
                 f"{live.level} at cycle {bench.cycle}, states "
                 f"{state_trace(bench)})", "different from COMMITTED",
                 "equal")
    bench.scale = DRIFT
    status = await bench.seq_status()

    # fault starts LEAD cycles before the second capture, which the
    # detectors can see only after the pipeline
    capture = track + 2 * INTERVAL_CYCLES
    bench.expect(bench.cycle < capture - LEAD - 2,
                 "time left before the second capture", f"< {capture}",
                 bench.cycle)
    await bench.run(capture - LEAD - bench.cycle)
    fault_start = bench.cycle + 1
    bench.fault = amplitude_drop
    await bench.watch(400)
    bench.fault = None
    bench.scale = 1.0
    fault_end = bench.cycle

    stimulus = (f"signal cut to a quarter in cycles {fault_start} to "
                f"{fault_end}, second capture expected near {capture}")
    after = await bench.seq_status()
    bench.expect(after["ROLLBACKS"] + after["FALLBACKS"]
                 > status["ROLLBACKS"] + status["FALLBACKS"],
                 f"{stimulus}: rollback (state changes "
                 f"{state_trace(bench, since=fault_start - 10)})",
                 f"more than {status['ROLLBACKS']} rollbacks",
                 f"{after['ROLLBACKS']} rollbacks, {after['FALLBACKS']} "
                 f"fallbacks")
    seen = await bench.read_bank("LASTGOOD")
    bench.expect(seen == lastgood or after["FALLBACKS"] > status["FALLBACKS"],
                 f"{stimulus}: LASTGOOD after the rollback",
                 "the set promoted before the fault",
                 [index for index in range(32) if seen[index] != lastgood[index]])

    # back to TRACK, the promoted set unchanged until the next capture
    track_again, clean = await recover(bench, fault_start, stimulus)
    seen = await bench.read_bank("LASTGOOD")
    if bench.cycle < track_again + INTERVAL_CYCLES:
        bench.expect(seen == lastgood or after["FALLBACKS"]
                     > status["FALLBACKS"],
                     f"{stimulus}: LASTGOOD back in TRACK (polled at "
                     f"{track_again})", "the set promoted before the fault",
                     [index for index in range(32)
                      if seen[index] != lastgood[index]])
    dut._log.info(f"{stimulus}: TRACK at {track_again}, error-free from "
                  f"{clean}, {clean - fault_start} cycles after the fault")


# =============================================================================
# Fault campaign
# =============================================================================
@cocotb.test()
async def test_fault_campaign(dut):
    """Signal loss, a stuck slice and a forced divergence, in random order."""
    bench = AdaptBench(dut, "test_fault_campaign", SEED + 1,
                       max_cycles=40000)
    await bench.start()
    await bench.commit_loopback_set()
    await bench.set_fir(**FIR)
    await configure_sequencer(bench, SNAP_INTERVAL, SNAP_CLEAN, MSE_WIN,
                              MSE_LIMIT)
    await bring_up(bench, 5000, "start-up")
    await bench.run(600)

    kinds = ["signal loss", "stuck slice", "forced divergence"]
    order = [kinds[index] for index in bench.rng.permutation(len(kinds))]
    results = []
    for number, kind in enumerate(order[:CAMPAIGN]):
        if kind == "signal loss":
            fault = signal_loss
        elif kind == "stuck slice":
            slice_index = int(bench.rng.integers(0, 32))
            code = int(bench.rng.integers(-128, 128))
            kind = f"slice {slice_index} stuck at {code}"
            fault = stuck_slice(slice_index, code)
        else:
            fault = amplitude_drop
        start = bench.cycle + 1
        bench.fault = fault
        await bench.watch(FAULT_CYCLES)
        bench.fault = None
        label = (f"injection {number} ({kind}, cycles {start} to "
                 f"{bench.cycle})")
        track, clean = await recover(bench, start, label)
        results.append((kind, start, track, clean, clean - start))
        dut._log.info(f"{label}: TRACK polled at {track}, error-free window "
                      f"from {clean}, {clean - start} cycles after the start")
        await bench.run(200)

    status = await bench.seq_status()
    dut._log.info(f"campaign {results}, final {status}")
    bench.expect(status["STATE"] == STATE_CODE["TRACK"],
                 "state after the campaign", "TRACK", status)
