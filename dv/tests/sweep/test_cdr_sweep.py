# =============================================================================
# test_cdr_sweep.py : largest clock offset that the CDR loop holds
# =============================================================================

import cocotb

from nt_tb_channel import PI_STEPS, acquire, record

RESULTS = "cdr_sweep.json"
SEED = 851
OFFSETS = (20, 40, 60, 80, 90, 95, 97, 100, 120)
SWEEP_WINDOW = 6            # reset CDR_LOCK1.WIN
CHECK_WORDS = 300
SURE_LOCK = 90              # every offset up to here is inside the tracking range
OUTCOME = {}


def held(result):
    """Lock reported, kept, and the host words clean and in place."""
    return (result.lock_cycle is not None and not result.lost_lock
            and not result.slips and result.errors == 0
            and result.phase_excursion < PI_STEPS / 2)


async def sweep_point(dut, ppm):
    name = f"test_sweep_{ppm:03d}ppm"
    bench, result = await acquire(dut, name, SEED + ppm, float(ppm),
                                  check_words=CHECK_WORDS, require_lock=False,
                                  lock_window=SWEEP_WINDOW)
    OUTCOME[ppm] = held(result)
    summary = dict(result.summary(), held=OUTCOME[ppm],
                   cycles_per_second=round(result.rate, 1))
    record(RESULTS, name, summary)
    dut._log.info(f"{name}: {summary}")


@cocotb.test()
async def test_sweep_020ppm(dut):
    await sweep_point(dut, 20)


@cocotb.test()
async def test_sweep_040ppm(dut):
    await sweep_point(dut, 40)


@cocotb.test()
async def test_sweep_060ppm(dut):
    await sweep_point(dut, 60)


@cocotb.test()
async def test_sweep_080ppm(dut):
    await sweep_point(dut, 80)


@cocotb.test()
async def test_sweep_090ppm(dut):
    await sweep_point(dut, 90)


@cocotb.test()
async def test_sweep_095ppm(dut):
    await sweep_point(dut, 95)


@cocotb.test()
async def test_sweep_097ppm(dut):
    await sweep_point(dut, 97)


@cocotb.test()
async def test_sweep_100ppm(dut):
    await sweep_point(dut, 100)


@cocotb.test()
async def test_sweep_120ppm(dut):
    await sweep_point(dut, 120)


@cocotb.test()
async def test_sweep_figure(dut):
    missing = [ppm for ppm in OFFSETS if ppm not in OUTCOME]
    assert not missing, (f"test_sweep_figure: sweep points run: expected "
                         f"{list(OFFSETS)}, missing {missing}")
    holding = [ppm for ppm in OFFSETS if OUTCOME[ppm]]
    largest = max(holding) if holding else 0
    record(RESULTS, "largest_offset_ppm", largest)
    dut._log.info(f"largest offset held: {largest} ppm, outcome {OUTCOME}")

    gaps = [ppm for ppm in OFFSETS if ppm < largest and not OUTCOME[ppm]]
    assert not gaps, (f"test_sweep_figure: offsets below the largest held "
                      f"({largest} ppm) also held: expected all, failed at {gaps}")
    short = [ppm for ppm in OFFSETS if ppm <= SURE_LOCK and not OUTCOME[ppm]]
    assert not short, (f"test_sweep_figure: offsets up to {SURE_LOCK} ppm held: "
                       f"expected all, failed at {short}")
