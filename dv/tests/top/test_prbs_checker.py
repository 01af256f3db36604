# =============================================================================
# test_prbs_checker.py : receive PRBS checker against its model
# =============================================================================

import cocotb

from nt_ref import DFE_DEPTH, LAT_DEC, SRC_PRBS15, SRC_PRBS31
from nt_ref_mon import WINDOW, replay
from nt_tb_loops import LoopBench

SEED = 211
HOST_DELAY = DFE_DEPTH + LAT_DEC   # ADC word to host word, m = 0
POLL_READS = 8
MAX_CYCLES = 1400


# =============================================================================
# Expected register values
# =============================================================================
def controls_of(bench):
    """Checker controls by cycle from the transfers of a run."""
    regs = bench.regs
    ctrl_changes = [(0, 0)]
    limit_changes = [(0, 4)]
    reseeds, clears, lol_clears = set(), set(), set()
    for transfer in bench.transfers:
        if not transfer.done or not transfer.write or transfer.error:
            continue
        cycle = transfer.access_cycle
        if transfer.addr == regs.addr("CTRL"):
            ctrl_changes.append((cycle + 1, transfer.data))
        elif transfer.addr == regs.addr("CHK_CTRL"):
            limit_changes.append((cycle + 1,
                                  regs.get("CHK_CTRL", "LIMIT", transfer.data)))
        elif transfer.addr == regs.addr("CMD"):
            if transfer.data & regs.const("CMD_CHK_RESEED_MASK"):
                reseeds.add(cycle)
            if transfer.data & regs.const("CMD_CLR_CNT_MASK"):
                clears.add(cycle)
        elif transfer.addr == regs.addr("INT_STATUS"):
            if transfer.data & regs.const("INT_CHK_LOL_MASK"):
                lol_clears.add(cycle)

    def latest(changes, cycle):
        value = changes[0][1]
        for start, word in changes:
            if cycle >= start:
                value = word
        return value

    def controls(cycle):
        ctrl = latest(ctrl_changes, cycle)
        return (regs.get("CTRL", "CHK_EN", ctrl), cycle in reseeds,
                regs.get("CTRL", "CHK_PAT", ctrl), latest(limit_changes, cycle),
                cycle in clears, cycle in lol_clears)
    return controls


def model_trace(bench):
    words = {}
    for entry in bench.log:
        out = entry.model
        words[entry.cycle] = out.rx_bits if out.rx_valid else None
    return replay(words, controls_of(bench))


def last_lock(trace):
    previous = 0
    cycle = None
    for current in sorted(trace.lock):
        if trace.lock[current] and not previous:
            cycle = current
        previous = trace.lock[current]
    return cycle


def check_reads(bench):
    """Every checker read of the run against the model at its setup cycle."""
    regs = bench.regs
    trace = model_trace(bench)

    # the planted bits are exactly what the model counts
    for cycle, bits in trace.counted:
        if cycle > bench.pattern_change:
            continue
        planted = bench.planted_bits.get(cycle - HOST_DELAY, 0)
        bench.expect(bits == planted,
                     f"model count of host word at cycle {cycle}",
                     f"{planted} planted bits", bits)

    checked = 0
    for transfer in bench.transfers:
        if transfer.write or not transfer.done:
            continue
        setup = transfer.setup_cycle
        addr = transfer.addr
        if addr == regs.addr("STATUS"):
            what = "STATUS.CHK_LOCK"
            seen = regs.get("STATUS", "CHK_LOCK", transfer.rdata)
            wanted = trace.lock_at(setup)
        elif addr == regs.addr("CHK_STATUS"):
            what = "CHK_STATUS lock"
            seen = transfer.rdata & 1
            wanted = trace.lock_at(setup)
        elif addr == regs.addr("CHK_ERR_BITS"):
            what = "CHK_ERR_BITS"
            seen = transfer.rdata
            wanted = trace.counts_at(setup)[0]
        elif addr == regs.addr("CHK_ERR_WORDS"):
            what = "CHK_ERR_WORDS"
            seen = transfer.rdata
            wanted = trace.counts_at(setup)[1]
        elif addr == regs.addr("INT_STATUS"):
            what = "INT_STATUS.CHK_LOL"
            seen = regs.get("INT_STATUS", "CHK_LOL", transfer.rdata)
            wanted = trace.lol_at(setup)
        else:
            continue
        if seen != wanted:
            bench.fail(f"{what} read with setup in cycle {setup} "
                       f"(lock cycles {locks_near(trace, setup)}, "
                       f"loss-of-lock words {trace.lol[:6]})", wanted, seen)
        checked += 1
    bench.expect(checked > 40, "checker reads compared", "more than 40",
                 checked)
    return trace


def locks_near(trace, setup):
    changes = []
    previous = 0
    for cycle in sorted(trace.lock):
        if trace.lock[cycle] != previous:
            changes.append((cycle, trace.lock[cycle]))
            previous = trace.lock[cycle]
    return [change for change in changes if abs(change[0] - setup) < 40][:4]


# =============================================================================
# Stimulus
# =============================================================================
def post_status_polls(bench, count=POLL_READS):
    regs = bench.regs
    for index in range(count):
        name = "STATUS" if index % 2 == 0 else "CHK_STATUS"
        bench.post(regs.addr(name))


def post_counters(bench):
    regs = bench.regs
    for name in ("CHK_ERR_BITS", "CHK_ERR_WORDS", "STATUS", "INT_STATUS"):
        bench.post(regs.addr(name))


def plant(bench, first, symbols_by_offset):
    """Plant symbol errors at ADC cycles first + offset."""
    for offset, moves in symbols_by_offset.items():
        bench.plants[first + offset] = moves


async def checker_run(dut, name, seed, tx_src, pattern):
    bench = LoopBench(dut, name, seed, max_cycles=MAX_CYCLES)
    bench.adc_source = bench.loop_word
    bench.tx_source = lambda cycle: bench.random_host()
    await bench.start()
    await bench.commit_loopback_set()
    regs = bench.regs

    # lock in near-end loopback, both read parities
    await bench.set_ctrl(loopback=1, tx_src=tx_src, chk_pat=pattern)
    await bench.run(24)
    await bench.set_ctrl(chk_en=1)
    post_status_polls(bench)
    await bench.idle_apb()
    await bench.run(3)
    await bench.command("CHK_RESEED")
    await bench.run(1)
    post_status_polls(bench)
    await bench.idle_apb()

    # same stream from the ADC port, then single planted errors
    await bench.set_ctrl(loopback=0)
    await bench.run(20)
    post_counters(bench)
    await bench.idle_apb()
    base = bench.cycle
    plant(bench, base, {5: [(10, 1)],
                        9: [(3, 1), (50, 2), (100, 3), (159, 1)],
                        12: [(70, 2)],
                        13: [(0, 3), (1, 1)]})
    await bench.run(34)
    post_counters(bench)
    await bench.idle_apb()

    # errors in the two words either side of a counter clear
    base = bench.cycle
    plant(bench, base, {2: [(20, 1)], 3: [(30, 2)]})
    await bench.run(2 + HOST_DELAY)
    cleared = bench.post(regs.addr("CMD"), regs.const("CMD_CLR_CNT_MASK"))
    await bench.wait(cleared)
    bench.expect(cleared.access_cycle == base + 2 + HOST_DELAY + 2,
                 "CMD.CLR_CNT access cycle", base + 2 + HOST_DELAY + 2,
                 cleared.access_cycle)
    post_counters(bench)
    await bench.idle_apb()
    await bench.run(4)
    post_counters(bench)
    await bench.idle_apb()

    # five erroneous words across a window boundary keep the lock
    lock = last_lock(model_trace(bench))
    boundary = lock + WINDOW
    while boundary - 3 - HOST_DELAY < bench.cycle + 2:
        boundary += WINDOW
    before = boundary - 3 - HOST_DELAY
    after = boundary + 2 * WINDOW - HOST_DELAY
    plant(bench, before, {offset: [(90, 1)] for offset in range(5)})
    plant(bench, after, {offset: [(91, 2)] for offset in range(5)})
    await bench.run(after - bench.cycle + HOST_DELAY + 8)
    post_counters(bench)
    await bench.idle_apb()

    # twelve erroneous words in a row cross the limit of 4
    base = bench.cycle
    plant(bench, base, {offset: [(40 + offset, 1)] for offset in range(2, 14)})
    await bench.run(HOST_DELAY + 6)
    post_counters(bench)
    await bench.idle_apb()
    for _ in range(12):
        post_status_polls(bench, 2)
        await bench.idle_apb()
        await bench.run(1)
    post_counters(bench)
    await bench.idle_apb()
    await bench.write(regs.addr("INT_STATUS"), regs.const("INT_CHK_LOL_MASK"))
    post_counters(bench)
    await bench.idle_apb()

    # errors in the seeding bits while the checker relocks
    base = bench.cycle
    plant(bench, base, {2: [(155, 1)], 5: [(150, 2)]})
    await bench.run(12)
    await bench.command("CHK_RESEED")
    for _ in range(12):
        post_status_polls(bench, 2)
        await bench.idle_apb()
        await bench.run(1)

    # limit 15: fifteen bad words of a window keep the lock
    await bench.write(regs.addr("CHK_CTRL"), 15)
    await bench.run(HOST_DELAY)
    base = bench.cycle
    plant(bench, base, {offset: [(60, 1)] for offset in range(1, 16)})
    await bench.run(HOST_DELAY + 20)
    post_counters(bench)
    await bench.idle_apb()
    await bench.write(regs.addr("CHK_CTRL"), 4)

    # the other pattern never locks on this stream
    bench.pattern_change = bench.cycle
    await bench.set_ctrl(chk_pat=1 - pattern)
    await bench.run(30)
    post_counters(bench)
    post_status_polls(bench, 4)
    await bench.idle_apb()

    # disable keeps the counts and clears the lock
    await bench.set_ctrl(chk_en=0, chk_pat=pattern)
    await bench.run(4)
    post_counters(bench)
    await bench.idle_apb()

    trace = check_reads(bench)
    bench.expect(len(trace.lol) >= 2, "loss-of-lock words in the model",
                 "at least 2", len(trace.lol))
    bench.dut._log.info(f"{name}: {len(trace.counted)} counted words, "
                        f"{len(trace.lol)} losses of lock, "
                        f"{bench.time} cycles")


@cocotb.test()
async def test_prbs15_checker(dut):
    """PRBS-15 lock, planted errors, clear, loss of lock and relock."""
    await checker_run(dut, "test_prbs15_checker", SEED, SRC_PRBS15, 0)


@cocotb.test()
async def test_prbs31_checker(dut):
    """PRBS-31 lock, planted errors, clear, loss of lock and relock."""
    await checker_run(dut, "test_prbs31_checker", SEED + 1, SRC_PRBS31, 1)
