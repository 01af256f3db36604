# =============================================================================
# test_rate.py : rate changes under traffic, commits, resets and APB
# =============================================================================

from dataclasses import replace

import cocotb
import numpy as np

from cocotb.handle import Force, Release

from nt_ref import LOOPBACK_SET, PRESET_LADDERS, RESET_SETS, SRC_HOST, CoefSet
from nt_tb import (PORT_SYM, RATE_NAMES, RATE_R106, RATE_R212, TX_LATENCY,
                   Bench, active_symbols, uint, unpack)
from nt_tb_channel import ChannelBench

SEED = 2601
FIR_MAIN = 21
LEVELS = np.array([-3, -1, 1, 3], dtype=np.int64)
# Gray b1 b0 of each level index: 00, 01, 11, 10
GRAY_BITS = ((0, 0), (0, 1), (1, 1), (1, 0))

# A set that differs from both reset sets in every field the banks read back
OTHER_SET = replace(CoefSet().with_main(2), h1=12, h2=-4, vga=40, ctle=5)


class RateBench(Bench):
    """Bench that keeps every DAC word and every host word taken, by reset
    and cycle, with the rate in force beside them."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.dac_words = []
        self.taken = {}
        self.forces = {}
        self.forced = []
        self.force_seen = []
        self.pi_codes = {}

    def before_drive(self):
        """Test access nets forced in their cycle and released after it."""
        for handle in self.forced:
            handle.value = Release()
        self.forced = []
        for handle, value in self.forces.pop(self.cycle, ()):
            handle.value = Force(value)
            self.forced.append(handle)

    def compare(self, out, live):
        super().compare(out, live)
        for handle in self.forced:
            self.force_seen.append((self.cycle, uint(handle)))
        key = (self.resets, self.cycle)
        self.pi_codes[key] = self.port("o_pi_code")
        self.dac_words.append((key, self.line_rate, self.port("o_dac_data")))
        if self.cycle in self.tx_taken:
            self.taken[key] = self.tx_taken[self.cycle]


async def open_bench(dut, name, seed, max_cycles, loopback=True):
    bench = RateBench(dut, name, seed, max_cycles)
    await bench.start()
    await bench.set_fir(main=FIR_MAIN)
    if loopback:
        await bench.commit_loopback_set()
        await bench.set_ctrl(loopback=1, tx_src=SRC_HOST)
    return bench


def host_bits_of_dac(word, count):
    """Host bits of a DAC word sent with the main FIR tap alone, no precoding."""
    codes = unpack(word, 7, count, signed=True)
    level = codes // FIR_MAIN
    if np.any(codes != FIR_MAIN * level) or np.any(np.abs(level) > 3) or np.any(level % 2 == 0):
        return None
    index = (level + 3) // 2
    bits = np.zeros(2 * count, dtype=np.uint8)
    for value, (b1, b0) in enumerate(GRAY_BITS):
        bits[0::2][index == value] = b0
        bits[1::2][index == value] = b1
    return bits


def check_words_once(bench):
    """Every host word taken leaves the DAC once, in order, in its own rate,
    TX_LATENCY cycles after it was taken."""
    rate_at = {key: rate for key, rate, _ in bench.dac_words}
    dac_at = {key: word for key, _, word in bench.dac_words}
    for (reset, cycle), bits in sorted(bench.taken.items()):
        shown = (reset, cycle + TX_LATENCY)
        if shown not in dac_at:
            continue
        rate = rate_at[(reset, cycle)]
        count = active_symbols(rate)
        bench.expect(rate_at[shown] == rate,
                     f"rate of the DAC word of the host word taken in cycle {cycle} "
                     f"after reset {reset}", RATE_NAMES[rate], RATE_NAMES[rate_at[shown]])
        seen = host_bits_of_dac(dac_at[shown], count)
        bench.expect(seen is not None and np.array_equal(seen, bits[:2 * count]),
                     f"DAC word in cycle {shown[1]} of the host word taken in cycle "
                     f"{cycle} after reset {reset}", "the host word", "another word")

    # no host word appears a second time on the DAC
    sent = {}
    for key, bits in bench.taken.items():
        sent.setdefault(bits.tobytes(), []).append(key)
    for (reset, cycle), rate, word in bench.dac_words:
        bits = host_bits_of_dac(word, active_symbols(rate))
        if bits is None:
            continue
        copies = [key for key in sent.get(bits.tobytes(), [])
                  if key != (reset, cycle - TX_LATENCY)]
        bench.expect(not copies, f"DAC word in cycle {cycle} after reset {reset}",
                     "no copy of an earlier host word", f"the word taken in {copies}")


# =============================================================================
# Changes under traffic
# =============================================================================
@cocotb.test()
async def test_rate_change_traffic(dut):
    """R106 to R212 and back twice in loopback under host traffic."""
    bench = await open_bench(dut, "test_rate_change_traffic", SEED, 2000)
    await bench.run(40)
    for rate in (RATE_R212, RATE_R106, RATE_R212, RATE_R106):
        change = await bench.set_rate(rate)
        bench.expect(change.old != rate, "rate before the change",
                     RATE_NAMES[1 - rate], RATE_NAMES[change.old])
        await bench.commit_loopback_set()
        await bench.run(int(bench.rng.integers(40, 90)))
    check_words_once(bench)
    bench.finish()


async def write_rate_at(bench, rate, delay):
    """A CTRL.RATE write with its access phase delay cycles after that of the
    last CTRL write; returns the transfer."""
    last = bench.cycle
    if delay > 2:
        await bench.run(delay - 2)
    transfer = await bench.wait(bench.post(
        bench.regs.addr("CTRL"), bench.regs.put("CTRL", "RATE", rate, bench.ctrl_word)))
    bench.expect(transfer.access_cycle >= last + delay, "access phase of the "
                 "second CTRL write", f"cycle {last + delay} or later",
                 transfer.access_cycle)
    return transfer


@cocotb.test()
async def test_rate_change_rewritten(dut):
    """CTRL.RATE written back in DRAIN (s + 1, s + 3) and in the lane reset
    cycle (s + 4): a restart in the old rate, or a second change at once."""
    bench = await open_bench(dut, "test_rate_change_rewritten", SEED + 1, 3000)
    await bench.run(20)
    # (access phase of the second write after the first, changes, rate of the first)
    for delay, count, first_rate in ((2, 1, RATE_R106), (4, 2, RATE_R212),
                                     (5, 2, RATE_R212)):
        since = len(bench.changes)
        await bench.set_ctrl(rate=RATE_R212)
        await write_rate_at(bench, RATE_R106, delay)
        await bench.wait_rate(RATE_R106, since, limit=96)
        changes = bench.changes[since:]
        bench.expect((len(changes), changes[0].new) == (count, first_rate),
                     f"(changes, rate after the first) with CTRL.RATE written "
                     f"back {delay} cycles after the first write",
                     (count, RATE_NAMES[first_rate]),
                     (len(changes), RATE_NAMES[changes[0].new]))
        await bench.commit_loopback_set()
        await bench.run(40)
    check_words_once(bench)
    bench.finish()


# =============================================================================
# Status and APB around a change
# =============================================================================
@cocotb.test()
async def test_rate_status_each_cycle(dut):
    """STATUS.RATE, STATUS.RATE_CHANGE and CTRL.RATE read in every cycle
    from the write to the cycle after the change, both ways."""
    bench = await open_bench(dut, "test_rate_status_each_cycle", SEED + 2, 3000,
                             loopback=False)
    regs = bench.regs
    for rate in (RATE_R212, RATE_R106, RATE_R212, RATE_R106):
        for skew in (0, 1):
            since = len(bench.changes)
            await bench.set_ctrl(rate=rate)
            reads = []
            if skew:
                await bench.step()
            for _ in range(6):
                reads.append(bench.post(regs.addr("STATUS")))
            await bench.idle_apb()
            change = await bench.wait_rate(rate, since)
            for transfer in reads:
                # read data is captured in the cycle before the access phase ends
                cycle = transfer.access_cycle - 1
                wanted_rate = change.new if cycle >= change.restart else change.old
                changing = int(change.start <= cycle <= change.first)
                seen_rate = regs.get("STATUS", "RATE", transfer.rdata)
                seen_change = regs.get("STATUS", "RATE_CHANGE", transfer.rdata)
                bench.expect(seen_rate == wanted_rate,
                             f"STATUS.RATE in cycle {cycle} (change from {change.start}, "
                             f"RESTART {change.restart})", wanted_rate, seen_rate)
                bench.expect(seen_change == changing,
                             f"STATUS.RATE_CHANGE in cycle {cycle} (change from "
                             f"{change.start} to {change.first})", changing, seen_change)
            seen = regs.get("CTRL", "RATE", await bench.read(regs.addr("CTRL")))
            bench.expect(seen == rate, "CTRL.RATE after the change", rate, seen)
            # back to the other rate for the second skew
            if not skew:
                await bench.set_rate(1 - rate)
    bench.finish()


@cocotb.test()
async def test_rate_apb_after_change(dut):
    """A SHADOW write with its access phase in the lane reset cycle (it waits
    one cycle) and in the first cycle after a change, both ways, and the reset
    set of the new rate in the live, committed and last-good banks."""
    bench = await open_bench(dut, "test_rate_apb_after_change", SEED + 3, 3000,
                             loopback=False)
    regs = bench.regs
    dfe_addr = regs.bank("SHADOW", "DFE")
    for rate in (RATE_R212, RATE_R106, RATE_R212, RATE_R106):
        since = len(bench.changes)
        await bench.set_ctrl(rate=rate)
        lane_reset = len(bench.changes) % 2 == 1
        while bench.change is None or bench.cycle < (
                bench.change.restart - 2 if lane_reset else bench.change.first - 1):
            await bench.step()
        value = int(bench.rng.integers(0, 1 << 10))
        write = bench.post(dfe_addr, value)
        await bench.wait(write)
        change = await bench.wait_rate(rate, since)
        wanted = change.first if lane_reset else change.first + 1
        bench.expect(write.access_cycle == wanted, "end of the access phase of "
                     f"the write (lane reset {change.restart})", wanted,
                     write.access_cycle)
        seen = await bench.read(dfe_addr)
        bench.expect(seen == value, f"SHADOW.DFE written in cycle {wanted}",
                     hex(value), hex(seen))
        reset_words = bench.banks.live_at(bench.cycle).bank_words()
        for bank in ("LIVE", "COMMITTED", "LASTGOOD"):
            words = await bench.read_bank(bank)
            bench.expect(words[:len(reset_words)] == list(reset_words),
                         f"{bank} bank after the change to {RATE_NAMES[rate]}",
                         "the reset set of the rate", "another set")
    bench.finish()


# =============================================================================
# Commits that meet the change
# =============================================================================
async def check_committed(bench, label):
    """The commit applied once: a later SHADOW write without a commit stays
    in the shadow bank, and no commit is pending."""
    regs = bench.regs
    await bench.run(8)
    bench.post_set(LOOPBACK_SET)
    await bench.idle_apb()
    await bench.run(8)
    status = await bench.read(regs.addr("STATUS"))
    pending = regs.get("STATUS", "COMMIT_PEND", status)
    bench.expect(pending == 0, f"STATUS.COMMIT_PEND after {label}", 0, pending)
    words = await bench.read_bank("COMMITTED")
    wanted = list(OTHER_SET.bank_words())
    bench.expect(words[:len(wanted)] == wanted, f"COMMITTED after {label}",
                 "the set committed once", "another set")


@cocotb.test()
async def test_rate_commit_each_cycle(dut):
    """A commit with its access phase in every cycle from s + 1 to s + 6,
    both ways, and in cycle s of a change that follows another at once. The
    commit is held, applied once after the change, and stays."""
    bench = await open_bench(dut, "test_rate_commit_each_cycle", SEED + 4, 12000,
                             loopback=False)
    regs = bench.regs
    for rate in (RATE_R212, RATE_R106):
        for delay in range(2, 2 + TX_LATENCY + 3):
            await bench.reset(int(bench.rng.integers(1, 4)))
            await bench.set_fir(main=FIR_MAIN)
            if rate == RATE_R106:
                await bench.set_rate(RATE_R212)
            await bench.set_ctrl(loopback=1)
            bench.post_set(OTHER_SET)
            await bench.idle_apb()

            since = len(bench.changes)
            write = await bench.wait(bench.post(regs.addr("CTRL"),
                                                regs.put("CTRL", "RATE", rate,
                                                         bench.ctrl_word)))
            await bench.run(delay - 2)
            commit = await bench.wait(bench.post_commit())
            change = await bench.wait_rate(rate, since)
            label = (f"a commit {delay} cycles after the CTRL write of cycle "
                     f"{write.access_cycle} (change {change.start} to {change.first}, "
                     f"commit access phase ended in {commit.access_cycle})")
            await check_committed(bench, label)

        # CTRL.RATE written back in s + 3 starts the next change from s + 5,
        # and a commit follows in the cycle s of that change
        await bench.reset(int(bench.rng.integers(1, 4)))
        if rate == RATE_R106:
            await bench.set_rate(RATE_R212)
        await bench.set_ctrl(loopback=1)
        bench.post_set(OTHER_SET)
        await bench.idle_apb()
        since = len(bench.changes)
        await bench.set_ctrl(rate=rate)
        await write_rate_at(bench, 1 - rate, 4)
        commit = await bench.wait(bench.post_commit())
        await bench.wait_rate(1 - rate, since, limit=96)
        second = bench.changes[since + 1]
        bench.expect(commit.access_cycle == second.start - 1,
                     "commit access phase in cycle s of the second change",
                     second.start - 1, commit.access_cycle)
        await check_committed(bench, f"a commit in cycle s ({commit.access_cycle}) "
                              f"of a change that follows another")
    bench.finish()


@cocotb.test()
async def test_rate_underrun(dut):
    """Host words offered in every cycle through changes both ways: the DRAIN
    cycles leave TX_UNDERRUN_CNT at zero after the lane reset and set no
    INT_STATUS.TX_UNDERRUN; an underrun after the change counts as usual."""
    bench = await open_bench(dut, "test_rate_underrun", SEED + 10, 2000)
    regs = bench.regs
    underrun = regs.mask("INT_STATUS", "TX_UNDERRUN")
    await bench.run(20)
    await bench.write(regs.addr("INT_STATUS"), 0xFFFFFFFF)
    for rate in (RATE_R212, RATE_R106):
        await bench.set_rate(rate)
        await bench.run(10)
        count = await bench.read(regs.addr("TX_UNDERRUN_CNT"))
        status = await bench.read(regs.addr("INT_STATUS"))
        bench.expect((count, status & underrun) == (0, 0),
                     f"(TX_UNDERRUN_CNT, INT_STATUS.TX_UNDERRUN) after the change to "
                     f"{RATE_NAMES[rate]}", (0, 0), (count, hex(status & underrun)))

    # one cycle without a word
    await bench.step(offer=False)
    await bench.run(4)
    count = await bench.read(regs.addr("TX_UNDERRUN_CNT"))
    bench.expect(count == 1, "TX_UNDERRUN_CNT after one cycle without a word", 1, count)
    bench.finish()


# =============================================================================
# Restore, fallback and preset load that meet the change
# =============================================================================
SNAP_RESTORE = 2
SNAP_FALLBACK = 1


@cocotb.test()
async def test_rate_meetings(dut):
    """A forced restore, fallback or preset load in every cycle from s + 1 to
    s + 5, both ways, after a host commit in the old rate: the banks hold the
    reset set of the new rate, or P1 of its ladder after a load in s + 5, and
    a request in the lane reset cycle sets no INT_STATUS bit."""
    bench = await open_bench(dut, "test_rate_meetings", SEED + 7, 12000,
                             loopback=False)
    regs = bench.regs
    # forced requests move the banks away from the bench's mirror
    bench.check_rx = False
    bench.check_loops = False
    events = regs.mask("INT_STATUS", "ROLLBACK") | regs.mask("INT_STATUS", "FALLBACK")
    for rate in (RATE_R212, RATE_R106):
        for request in ("restore", "fallback", "preset_load"):
            for offset in range(1, 6):
                await bench.reset(2)
                if rate == RATE_R106:
                    await bench.set_rate(RATE_R212)
                await bench.commit(OTHER_SET)
                await bench.run(8)
                await bench.write(regs.addr("INT_STATUS"), 0xFFFFFFFF)

                since = len(bench.changes)
                write = await bench.wait(bench.post(regs.addr("CTRL"), regs.put(
                    "CTRL", "RATE", rate, bench.ctrl_word)))
                cycle = write.access_cycle + 1 + offset
                if request == "preset_load":
                    bench.forces[cycle] = [(dut.preset_load, 1)]
                else:
                    bench.forces[cycle] = [(dut.snap, SNAP_RESTORE if request == "restore"
                                            else SNAP_FALLBACK)]
                await bench.wait_rate(rate, since)
                await bench.run(10)

                label = (f"{request} forced in s + {offset} (cycle {cycle}) of a change "
                         f"to {RATE_NAMES[rate]}")
                loaded = request == "preset_load" and offset == 5
                wanted = (PRESET_LADDERS[rate][1] if loaded else RESET_SETS[rate]).bank_words()
                for bank in ("LIVE", "COMMITTED", "LASTGOOD"):
                    words = await bench.read_bank(bank)
                    bench.expect(words[:len(wanted)] == list(wanted), f"{bank} after {label}",
                                 "P1 of the new rate" if loaded else "the reset set of the new rate",
                                 "another set")
                if offset == 4:
                    status = await bench.read(regs.addr("INT_STATUS"))
                    bench.expect(status & events == 0, f"INT_STATUS.ROLLBACK and FALLBACK "
                                 f"after {label}", 0, hex(status & events))
    missed = [(cycle, seen) for cycle, seen in bench.force_seen if seen == 0]
    bench.expect(bench.force_seen and not missed, "forced requests seen on their nets",
                 "every one", missed)
    bench.finish()


# =============================================================================
# Reset in the middle of a change
# =============================================================================
@cocotb.test()
async def test_rate_reset_mid_change(dut):
    """i_rst_n in every cycle of the change, both ways: the lane is in R106
    at reset values, and the first APB access after the reset works."""
    bench = await open_bench(dut, "test_rate_reset_mid_change", SEED + 5, 9000)
    regs = bench.regs
    for rate in (RATE_R212, RATE_R106):
        for offset in range(TX_LATENCY + 2):
            if rate == RATE_R106:
                await bench.set_rate(RATE_R212)
                await bench.commit_loopback_set()
            await bench.run(int(bench.rng.integers(5, 20)))
            await bench.set_ctrl(rate=rate)
            while bench.change is None or bench.cycle < bench.change.start + offset:
                await bench.step()
            await bench.reset(int(bench.rng.integers(1, 4)))

            # access phase in the first cycle after the reset
            status = bench.post(regs.addr("STATUS"))
            ctrl = bench.post(regs.addr("CTRL"))
            await bench.wait(ctrl)
            bench.expect(status.access_cycle == 1, "access phase after the reset",
                         1, status.access_cycle)
            seen = regs.get("STATUS", "RATE", status.rdata)
            bench.expect(seen == RATE_R106, "STATUS.RATE after a reset in a change",
                         RATE_R106, seen)
            seen = regs.get("STATUS", "RATE_CHANGE", status.rdata)
            bench.expect(seen == 0, "STATUS.RATE_CHANGE after a reset", 0, seen)
            bench.expect(ctrl.rdata == 0, "CTRL after a reset in a change", 0,
                         hex(ctrl.rdata))
            await bench.set_fir(main=FIR_MAIN)
            await bench.commit_loopback_set()
            await bench.set_ctrl(loopback=1)
            await bench.run(30)
    check_words_once(bench)
    bench.finish()


# =============================================================================
# Idle half
# =============================================================================
@cocotb.test()
async def test_rate_idle_half(dut):
    """In R106 the upper half of the inputs has no effect and the upper half
    of the outputs is zero, with the idle half of the ADC and host words at
    random, at the rails and at zero, before and after a change."""
    bench = await open_bench(dut, "test_rate_idle_half", SEED + 6, 2000)
    drawn = (list(bench.idle.adc), list(bench.idle.tx))
    half = PORT_SYM // 2
    rails = int.from_bytes(bytes([0x7F, 0x80] * (half // 2)), "little") << (8 * half)
    ones = ((1 << PORT_SYM) - 1) << PORT_SYM
    for adc, tx in ((rails, ones), (0, 0), drawn):
        if isinstance(adc, list):
            bench.idle.adc, bench.idle.tx = adc, tx
        else:
            bench.idle.adc = [adc] * len(drawn[0])
            bench.idle.tx = [tx] * len(drawn[1])
        await bench.run(60)
        await bench.set_rate(RATE_R212)
        await bench.commit_loopback_set()
        await bench.run(30)
        await bench.set_rate(RATE_R106)
        await bench.commit_loopback_set()
        await bench.run(60)
    check_words_once(bench)
    bench.finish()


# =============================================================================
# Interpolator code through changes
# =============================================================================
PI_CODES = 128
PI_AWAY = 8                 # distance from code 0, modulo 128
PI_WAIT = 30000


def pi_distance(code):
    return min(code, PI_CODES - code)


def check_pi_steps(bench, codes):
    """At most one step, modulo 128, between any two cycles out of reset."""
    for (reset, cycle), code in sorted(codes.items()):
        before = codes.get((reset, cycle - 1))
        if before is None:
            continue
        step = (code - before + PI_CODES // 2) % PI_CODES - PI_CODES // 2
        bench.expect(abs(step) <= 1, f"o_pi_code from cycle {cycle - 1} to {cycle} "
                     f"after reset {reset}", "-1, 0 or +1", f"{before} to {code}")


def lane_reset_codes(bench, change):
    """o_pi_code in the lane reset cycle of a change and in the cycle after."""
    codes = bench.pi_codes
    return (codes[(bench.resets, change.restart)],
            codes[(bench.resets, change.restart + 1)])


@cocotb.test()
async def test_rate_pi_step(dut):
    """The CDR loop in tracking on random full-range ADC words, then changes
    to R212 and back with the code away from 0: o_pi_code moves at most one
    step per cycle in every cycle out of reset, and shows its lane reset
    value in the cycle after the lane reset."""
    bench = await open_bench(dut, "test_rate_pi_step", SEED + 11, 2 * PI_WAIT + 2000,
                             loopback=False)
    bench.check_loops = False
    bench.adc_source = lambda cycle: bench.random_adc()
    await bench.set_ctrl(cdr_en=1, cdr_track=1)
    for rate in (RATE_R212, RATE_R106):
        start = bench.cycle
        while pi_distance(bench.port("o_pi_code")) < PI_AWAY:
            bench.expect(bench.cycle - start < PI_WAIT, "o_pi_code away from 0 before "
                         f"the change to {RATE_NAMES[rate]}",
                         f"{PI_AWAY} steps within {PI_WAIT} cycles", bench.port("o_pi_code"))
            await bench.step()
        change = await bench.set_rate(rate)
        await bench.run(40)
        check_pi_steps(bench, bench.pi_codes)
        held, after = lane_reset_codes(bench, change)
        bench.expect(after == held, f"o_pi_code in s + 5 of the change to "
                     f"{RATE_NAMES[rate]} (cycle {change.first})", held, after)
        dut._log.info(f"change to {RATE_NAMES[rate]}: o_pi_code {held} in the lane "
                      f"reset cycle {change.restart}")
    bench.finish()


@cocotb.test()
async def test_rate_cdr_closed_model(dut):
    """The CDR loop enabled on the channel models, sampled away from code 0,
    and the closed lane model compared in every cycle through changes to
    R212 and back: the phase is kept through each lane reset."""
    # sampled 1.1 UI from code 0, so that the acquiring loop walks away from it
    bench = ChannelBench(dut, "test_rate_cdr_closed_model", SEED + 12, 8000,
                         follow=True, phase=1.1)
    await bench.start()
    committed = bench.committed_set()
    await bench.commit_set(committed)
    await bench.set_ctrl(cdr_en=1)
    for rate in (RATE_R212, RATE_R106):
        start = bench.cycle
        while pi_distance(bench.pi_codes[-1]) < PI_AWAY:
            bench.expect(bench.cycle - start < 3000, "o_pi_code away from 0 before "
                         f"the change to {RATE_NAMES[rate]}",
                         f"{PI_AWAY} steps within 3000 cycles", bench.pi_codes[-1])
            await bench.step()
        await bench.set_rate(rate)
        await bench.commit_set(committed)
        await bench.run(300)
    codes = {(0, cycle): code for cycle, code in enumerate(bench.pi_codes)}
    check_pi_steps(bench, codes)
    bench.expect(bench.model_words > 600, "host words compared with the closed lane "
                 "model", "more than 600", bench.model_words)
    bench.finish()


# =============================================================================
# Closed lane model through changes
# =============================================================================
@cocotb.test()
async def test_rate_closed_model(dut):
    """A fixed set on the channel models, the closed lane model compared in
    every cycle through changes to R212 and back, the ADC model following
    o_rate, the set committed again after each change."""
    bench = ChannelBench(dut, "test_rate_closed_model", SEED + 9, 3000, follow=True,
                         rate=RATE_R212)
    await bench.start()
    regs = bench.regs
    committed = bench.committed_set()
    await bench.commit_set(committed)
    await bench.run(200)
    for rate in (RATE_R212, RATE_R106, RATE_R212):
        await bench.set_rate(rate)
        await bench.commit_set(committed)
        await bench.run(300)
    bench.expect(bench.model_words > 600, "host words compared with the closed lane "
                 "model", "more than 600", bench.model_words)
    seen = regs.get("STATUS", "RATE", await bench.read(regs.addr("STATUS")))
    bench.expect(seen == RATE_R212, "STATUS.RATE at the end", RATE_R212, seen)
    bench.finish()
