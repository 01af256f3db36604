# =============================================================================
# nt_sweep_points.py : clock offset sweep points and figure
# =============================================================================

from nt_tb_channel import PI_STEPS, acquire, record

SEED = 851
MAGNITUDES = (20, 40, 60, 80, 90, 95, 97, 100, 120)
SWEEP_WINDOW = 4            # reset CDR_LOCK1.WIN
CHECK_WORDS = 300
SURE_LOCK = 90              # every offset up to here is inside the tracking range


def held(result):
    """Lock reported, kept, and the host words clean and in place."""
    return (result.lock_cycle is not None and not result.lost_lock
            and not result.slips and result.errors == 0
            and result.phase_excursion < PI_STEPS / 2)


class Sweep:
    """Points of one sign of offset and the largest one that holds."""

    def __init__(self, sign):
        self.sign = sign
        self.label = "plus" if sign > 0 else "minus"
        self.results = f"cdr_sweep_{self.label}.json"
        self.outcome = {}

    async def point(self, dut, magnitude):
        ppm = self.sign * magnitude
        name = f"test_sweep_{self.label}_{magnitude:03d}ppm"
        bench, result = await acquire(dut, name, SEED + ppm, float(ppm),
                                      check_words=CHECK_WORDS, require_lock=False,
                                      lock_window=SWEEP_WINDOW)
        self.outcome[magnitude] = held(result)
        summary = dict(result.summary(), held=self.outcome[magnitude],
                       cycles_per_second=round(result.rate, 1))
        record(self.results, name, summary)
        dut._log.info(f"{name}: {summary}")

    def figure(self, dut):
        name = f"test_sweep_{self.label}_figure"
        missing = [m for m in MAGNITUDES if m not in self.outcome]
        assert not missing, (f"{name}: sweep points run: expected "
                             f"{list(MAGNITUDES)}, missing {missing}")
        holding = [m for m in MAGNITUDES if self.outcome[m]]
        largest = self.sign * max(holding) if holding else 0
        record(self.results, "largest_offset_ppm", largest)
        dut._log.info(f"largest offset held at {'+' if self.sign > 0 else '-'} "
                      f"sign: {largest:+d} ppm, outcome {self.outcome}")
        print(f"cdr-sweep: largest offset held at "
              f"{'positive' if self.sign > 0 else 'negative'} sign: {largest:+d} ppm")

        limit = abs(largest)
        gaps = [m for m in MAGNITUDES if m < limit and not self.outcome[m]]
        assert not gaps, (f"{name}: offsets below the largest held "
                          f"({largest:+d} ppm) also held: expected all, failed at "
                          f"{[self.sign * m for m in gaps]}")
        short = [m for m in MAGNITUDES if m <= SURE_LOCK and not self.outcome[m]]
        assert not short, (f"{name}: offsets up to {SURE_LOCK} ppm held: "
                           f"expected all, failed at {[self.sign * m for m in short]}")
