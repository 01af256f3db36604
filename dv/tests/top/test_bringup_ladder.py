# =============================================================================
# test_bringup_ladder.py : preset search from a cold start, preset loads
# =============================================================================

from dataclasses import replace
from types import SimpleNamespace

import cocotb
import numpy as np

from nt_ref import PRESET_TARGETS, PRESETS, RESET_SET, CoefSet
from nt_tb import N_SYM
from nt_ref_mon import BankState, bank_cycle
from nt_ref_seq import FIT_ABOVE, FIT_BELOW, PresetLadder
from nt_tb_adapt import freeze_word
from nt_tb_channel import (MSE_WINDOW_CYCLES, RESET_CYCLES, host_bring_up_ctrl,
                           record, watch_until)
from nt_tb_ladder import (ACQUIRING, CLASS_BOUNDS, class_limits, class_run,
                          ladder_figures)
from nt_tb_link import COLD_SEEDS, STATUS_POLL, cold_start_case, new_loss_watch
from nt_tb_loops import STATE_CODE
from nt_tb_mon import (LOCK_NEVER, SNAP_BITS, IrqBench, force_for_cycle,
                       force_handle)

RESULTS = "bringup_ladder.json"
SEED = 1701
FAST = 1
LONG_RUN_20DB = 87040

STATE_IDLE = STATE_CODE["IDLE"]
VGA = STATE_CODE["VGA"]
HOST_SET = replace(RESET_SET, h1=30, a=90, vga=40, ctle=5)
PLAIN_SET = CoefSet(a=77, vga=10, ctle=5)
SIGNAL = 30                     # ADC magnitude between the targets 26 and 33
HOST_TARGET = 20
VGA_STEP = 1 << 30              # VGA code bit of coef_mask_t


def ladder_case(loss_db, ppm, end=None):
    """Cold start with only the bring-up write, judged by the class bounds."""
    bounds = CLASS_BOUNDS[loss_db]

    def figures(bench, result):
        return ladder_figures(bench, result, bounds)
    return cold_start_case(RESULTS, loss_db, ppm, bounds=class_limits(loss_db),
                           end=end or class_run(loss_db), extra=figures)


# =============================================================================
# Cold start with only the bring-up write, 25 dB channel
# =============================================================================
@cocotb.test()
@ladder_case(25.0, 0.0)
async def test_bringup_ladder_25db_0ppm(dut):
    ...


@cocotb.test()
@ladder_case(25.0, 90.0)
async def test_bringup_ladder_25db_plus_90ppm(dut):
    ...


@cocotb.test()
@ladder_case(25.0, -90.0)
async def test_bringup_ladder_25db_minus_90ppm(dut):
    ...


# =============================================================================
# 20 dB channel
# =============================================================================
@cocotb.test()
@ladder_case(20.0, 0.0)
async def test_bringup_ladder_20db_0ppm(dut):
    ...


# A 20 dB lane kept on P0 at 0 ppm made host errors only after 66,000 cycles,
# so one run keeps the lane up for that length.
@cocotb.test()
@ladder_case(20.0, 0.0, end=LONG_RUN_20DB)
async def test_bringup_ladder_20db_0ppm_long(dut):
    ...


@cocotb.test()
@ladder_case(20.0, 90.0)
async def test_bringup_ladder_20db_plus_90ppm(dut):
    ...


@cocotb.test()
@ladder_case(20.0, -90.0)
async def test_bringup_ladder_20db_minus_90ppm(dut):
    ...


# =============================================================================
# 15 dB channel
# =============================================================================
@cocotb.test()
@ladder_case(15.0, 0.0)
async def test_bringup_ladder_15db_0ppm(dut):
    ...


@cocotb.test()
@ladder_case(15.0, 90.0)
async def test_bringup_ladder_15db_plus_90ppm(dut):
    ...


@cocotb.test()
@ladder_case(15.0, -90.0)
async def test_bringup_ladder_15db_minus_90ppm(dut):
    ...


# =============================================================================
# Fit rejections on the 15 dB channel
# =============================================================================
FIT_RUN = 10 * MSE_WINDOW_CYCLES    # two fit rejections and 2,000 cycles on P2


@cocotb.test()
async def test_ladder_fit_rejection_15db(dut):
    """Reset set on the 15 dB channel: P0 and P1 rejected, then P2.

    The closed lane model runs in lockstep and is compared on every host
    word and every o_vga_code. Its loads give SEQ_STATUS.PRESET, and each
    rejection must come at the first VGA code below the fit window, in VGA
    or CDR acquisition.
    """
    name = "test_ladder_fit_rejection_15db"
    bench = new_loss_watch(dut, name, COLD_SEEDS[0.0], 0.0, 15.0, FIT_RUN + 4000)
    regs = bench.regs
    await bench.start(RESET_CYCLES)
    await bench.write(regs.addr("CTRL"), host_bring_up_ctrl(regs))
    await watch_until(bench, SimpleNamespace(link_cycle=None, check_from=None),
                      FIT_RUN, check_delay=None)

    model = bench.lane
    loads = [cycle for cycle, kind in model.bank_changes if kind == "load"]
    decided = [(cycle, state) for cycle, state, label, _ in model.seq.events
               if label == "load"]
    bench.expect(len(loads) == 2 and all(state == "SIGDET" for _, state in decided),
                 f"preset loads of the model in {FIT_RUN} cycles, each a rollback to "
                 f"SIGDET "
                 f"(decisions (next cycle, state) {decided})", 2, loads)

    reads = bench.polls["SEQ_STATUS"]
    bench.expect(bool(reads), "SEQ_STATUS reads during the run", "every 16 cycles", "none")

    def field(word, name):
        return regs.get("SEQ_STATUS", name, word)

    for cycle, word in reads:
        if any(abs(cycle - load) <= 2 for load in loads):
            continue
        wanted = sum(load <= cycle for load in loads) % len(PRESETS)
        bench.expect(field(word, "PRESET") == wanted, f"SEQ_STATUS.PRESET read at {cycle} "
                     f"against the model's loads at {loads}", wanted, field(word, "PRESET"))
        counts = tuple(field(word, name) for name in ("ROLLBACKS", "FALLBACKS", "TIMEOUTS"))
        bench.expect(counts == (0, 0, 0), f"SEQ_STATUS (ROLLBACKS, FALLBACKS, TIMEOUTS) read "
                     f"at {cycle}, fit rejections only", (0, 0, 0), counts)
        state = field(word, "STATE")
        bench.expect(wanted == 2 or state in ACQUIRING,
                     f"SEQ_STATUS.STATE read at {cycle}, no stage on P0 or P1",
                     "RESET, SIGDET, VGA or CDR", state)

    # every rejection at the first code outside the window
    first = next((cycle for cycle, word in reads if field(word, "STATE") == VGA), None)
    spans = list(zip([first] + loads, loads))
    for index, (start, load) in enumerate(spans):
        if start is None:
            continue
        codes = [vga - PRESETS[index].vga for vga, _ in bench.codes[start:load]]
        span = (min(codes), max(codes)) if codes else None
        bench.expect(span is not None and span[0] == -(FIT_BELOW + 1) and span[1] <= FIT_ABOVE,
                     f"lowest and highest o_vga_code against {PRESETS[index].vga} on "
                     f"P{index}, cycles {start} to the load at {load}",
                     f"({-(FIT_BELOW + 1)}, at most {FIT_ABOVE})", span)

    # P2 in VGA by the bound of the 15 dB class, and kept
    on_p2 = next((cycle for cycle, word in reads if field(word, "STATE") == VGA
                  and field(word, "PRESET") == 2), None)
    bound = CLASS_BOUNDS[15.0].first_vga
    limit = None if first is None else first + bound + 2 * STATUS_POLL
    bench.expect(on_p2 is not None and on_p2 <= limit, f"first VGA read on P2 within "
                 f"{bound} cycles of the first VGA read on P0 at {first} (reads "
                 f"every {STATUS_POLL})", f"by {limit}", on_p2)
    record(RESULTS, name, {"loads": loads, "first_vga": first, "p2_vga": on_p2,
                           "model_words": bench.model_words})


# =============================================================================
# Register-level bench
# =============================================================================
def open_bench(dut, name, seed, cycles):
    bench = IrqBench(dut, name, seed, cycles)
    bench.deferred = False
    return bench


def signal_words(bench, magnitude=SIGNAL):
    """ADC words of one magnitude and random signs, which no loop can lock to."""
    rng = np.random.default_rng(bench.seed + 0x1AD)
    bench.adc_source = lambda cycle: magnitude * (2 * rng.integers(0, 2, N_SYM) - 1)


async def fresh_run(bench, seed):
    await bench.rerun(seed)
    bench.timed = {}
    bench.timed_done = []
    # preset loads move the live set, which the lane model follows only on commits
    bench.check_loops = False
    bench.check_rx = False


async def bank_sets(bench):
    return {bank: CoefSet.from_bank_words(await bench.read_bank(bank))
            for bank in ("COMMITTED", "LIVE", "LASTGOOD")}


def timeout_word(sd, vga, cdr, adapt):
    return sd | vga << 8 | cdr << 16 | adapt << 24


def seq_ctrl_word(regs, max_rollback=4, search_en=1, tries=1):
    word = regs.put("SEQ_CTRL", "MAX_ROLLBACK", max_rollback)
    word = regs.put("SEQ_CTRL", "SEARCH_EN", search_en, word)
    return regs.put("SEQ_CTRL", "SEARCH_TRIES", tries, word)


async def start_search(bench, seq_ctrl, vga_timeout=4, cdr_timeout=1,
                       freeze_vga=True, adapt_win=None, host_target=None):
    """Sequencer on a signal that never locks, so every CDR stay times out."""
    regs = bench.regs
    signal_words(bench)
    await bench.write(regs.addr("PROF_TIMEOUT", FAST),
                      timeout_word(64, vga_timeout, cdr_timeout, 64))
    if adapt_win is not None:
        word = await bench.read(regs.addr("PROF_ADAPT", FAST))
        await bench.write(regs.addr("PROF_ADAPT", FAST),
                          regs.put("PROF_ADAPT", "WIN", adapt_win, word))
    await bench.write(regs.addr("CDR_LOCK0"), LOCK_NEVER)
    if seq_ctrl is not None:
        await bench.write(regs.addr("SEQ_CTRL"), seq_ctrl)
    if freeze_vga:
        await bench.write(regs.addr("ADAPT_FREEZE"),
                          freeze_word(regs, vga=True, h2=True))
    if host_target is not None:
        word = await bench.read(regs.addr("ADAPT_CTRL"))
        await bench.write(regs.addr("ADAPT_CTRL"),
                          regs.put("ADAPT_CTRL", "VGA_TARGET", host_target, word))
    await bench.set_ctrl(profile=FAST, seq_en=1)


class SearchWatch:
    """Back-to-back SEQ_STATUS and CDR_INTEG reads, banks read at each load."""

    def __init__(self, bench):
        self.bench = bench
        self.status = []            # (setup cycle, word)
        self.integ = []             # (setup cycle, signed value)
        self.loads = []             # (first read with the new index, index, banks, integ)

    def preset(self, word):
        return self.bench.regs.get("SEQ_STATUS", "PRESET", word)

    async def read_status(self):
        transfer = await self.bench.wait(self.bench.post(self.bench.regs.addr("SEQ_STATUS")))
        self.status.append((transfer.setup_cycle, transfer.rdata))
        return transfer.rdata

    async def read_integ(self):
        transfer = await self.bench.wait(self.bench.post(self.bench.regs.addr("CDR_INTEG")))
        value = transfer.rdata - (1 << 32) if transfer.rdata >> 31 else transfer.rdata
        self.integ.append((transfer.setup_cycle, value))
        return value

    async def run(self, until, loads=None, stop=None):
        """Read until cycle until, or until loads loads or stop(word)."""
        bench = self.bench
        while bench.cycle < until:
            word = await self.read_status()
            await self.read_integ()
            if len(self.status) > 1 and self.preset(word) != self.preset(self.status[-2][1]):
                integ = await self.read_integ()
                banks = await bank_sets(bench)
                self.loads.append((self.status[-1][0], self.preset(word), banks, integ))
                if loads is not None and len(self.loads) >= loads:
                    return True
            if stop is not None and stop(word):
                return True
        return False

    def integ_before(self, cycle):
        values = [value for setup, value in self.integ if setup < cycle]
        return values[-1] if values else None


def check_load_banks(bench, watch):
    """Every bank read after a load against the model's preset."""
    for cycle, index, banks, integ in watch.loads:
        wanted = PRESETS[index]
        for name, seen in banks.items():
            bench.expect(seen == wanted, f"{name} bank read after the load to preset "
                         f"{index} seen from cycle {cycle}", wanted, seen)
        bench.expect(integ == 0, f"CDR_INTEG read in SIGDET or VGA after the load to "
                     f"preset {index} (read before it: {watch.integ_before(cycle)})",
                     0, integ)


def check_against_search(bench, watch, ladder, what):
    """SEQ_STATUS after each CDR timeout against the sequencer model.

    Every timeout of the run must be a CDR timeout. The last read before
    the next timeout is compared, so that every field has settled.
    """
    regs = bench.regs
    inputs = ladder.inputs
    groups = {}
    for cycle, word in watch.status:
        groups[regs.get("SEQ_STATUS", "TIMEOUTS", word)] = (cycle, word)
    for count in sorted(groups):
        cycle, word = groups[count]
        while ladder.timeouts < count:
            ladder.cdr_timeout()
        state = regs.get("SEQ_STATUS", "STATE", word)
        wanted = ladder.status(state)
        bench.expect(word == wanted, f"{what}: SEQ_STATUS read at {cycle} after "
                     f"{count} CDR timeouts against the sequencer model "
                     f"(SEARCH_TRIES {inputs.search_tries}, MAX_ROLLBACK "
                     f"{inputs.max_rollback}, SEARCH_EN {inputs.search_en})",
                     f"0x{wanted:08x}", f"0x{word:08x}")
    return groups


# =============================================================================
# Reset values
# =============================================================================
@cocotb.test()
async def test_ladder_reset_values(dut):
    """Reset values of the search fields, the banks and the preset flag."""
    bench = open_bench(dut, "test_ladder_reset_values", SEED, 1500)
    await bench.start()
    await fresh_run(bench, SEED)
    regs = bench.regs
    for name, wanted in (("SEQ_CTRL", 0x114), ("SEQ_STATUS", 0x80), ("ADAPT_CTRL", 0x1A00)):
        seen = await bench.read(regs.addr(name))
        bench.expect(seen == wanted, f"{name} after reset", hex(wanted), hex(seen))
    for name, seen in (await bank_sets(bench)).items():
        bench.expect(seen == PRESETS[0], f"{name} bank after reset", PRESETS[0], seen)

    # fields and their mask, and SEQ_STATUS is left alone by the writes
    for data in (0xFFFFFFFF, 0, 0x114):
        await bench.write(regs.addr("SEQ_CTRL"), data)
        seen = await bench.read(regs.addr("SEQ_CTRL"))
        bench.expect(seen == data & 0x31F, f"SEQ_CTRL after writing 0x{data:08x}",
                     hex(data & 0x31F), hex(seen))
    seen = await bench.read(regs.addr("SEQ_STATUS"))
    bench.expect(seen == 0x80, "SEQ_STATUS after SEQ_CTRL writes", "0x80", hex(seen))


# =============================================================================
# Ladder steps on CDR timeouts
# =============================================================================
@cocotb.test()
async def test_ladder_steps(dut):
    """One try per preset: four loads P1, P2, P0, P1, banks read after each."""
    bench = open_bench(dut, "test_ladder_steps", SEED + 1, 6000)
    await bench.start()
    await fresh_run(bench, SEED + 1)
    await start_search(bench, None)
    watch = SearchWatch(bench)
    done = await watch.run(5500, loads=4)
    indices = [index for _, index, _, _ in watch.loads]
    bench.expect(done and indices == [1, 2, 0, 1],
                 "SEQ_STATUS.PRESET after each CDR timeout", [1, 2, 0, 1], indices)
    check_load_banks(bench, watch)
    check_against_search(bench, watch, PresetLadder(), "one try per preset")

    # o_ctle_code carries the CTLE code of the preset in force
    for cycle, index, _, _ in watch.loads:
        seen = bench.ctle_log[cycle]
        bench.expect(seen == PRESETS[index].ctle, f"o_ctle_code in cycle {cycle} with "
                     f"preset {index}", PRESETS[index].ctle, seen)


@cocotb.test()
async def test_ladder_tries(dut):
    """SEARCH_TRIES 3 with one restore allowed, 2 with four, 1 with none."""
    bench = open_bench(dut, "test_ladder_tries", SEED + 2, 24000)
    await bench.start()
    regs = bench.regs
    for max_rollback, tries in ((1, 3), (4, 2), (0, 1)):
        await fresh_run(bench, SEED + 2)
        await start_search(bench, seq_ctrl_word(regs, max_rollback, 1, tries))
        watch = SearchWatch(bench)
        done = await watch.run(bench.cycle + 6000, loads=3)
        indices = [index for _, index, _, _ in watch.loads]
        bench.expect(done and indices == [1, 2, 0],
                     f"SEQ_STATUS.PRESET after each load with SEARCH_TRIES {tries}, "
                     f"MAX_ROLLBACK {max_rollback}", [1, 2, 0], indices)
        check_load_banks(bench, watch)
        check_against_search(bench, watch, PresetLadder(max_rollback=max_rollback,
                                                        search_tries=tries),
                             f"SEARCH_TRIES {tries}")


@cocotb.test()
async def test_ladder_search_off(dut):
    """SEARCH_EN clear: P0 stays, CDR timeouts restore and fall back."""
    bench = open_bench(dut, "test_ladder_search_off", SEED + 3, 6000)
    await bench.start()
    await fresh_run(bench, SEED + 3)
    regs = bench.regs
    await start_search(bench, seq_ctrl_word(regs, 4, 0, 1))
    watch = SearchWatch(bench)

    def fell_back(word):
        return regs.get("SEQ_STATUS", "FALLBACKS", word) >= 1

    done = await watch.run(5000, stop=fell_back)
    bench.expect(done, "a fallback within 5,000 cycles with SEARCH_EN clear",
                 "FALLBACKS 1", f"0x{watch.status[-1][1]:08x}")
    bench.expect(not watch.loads, "SEQ_STATUS.PRESET with SEARCH_EN clear", "0 throughout",
                 [(cycle, index) for cycle, index, _, _ in watch.loads])
    check_against_search(bench, watch, PresetLadder(search_en=0), "SEARCH_EN clear")
    await bench.run(40)
    for name, seen in (await bank_sets(bench)).items():
        bench.expect(seen == PRESETS[0], f"{name} bank after the fallback", PRESETS[0], seen)


# =============================================================================
# Host commit during the search, and the VGA target in force
# =============================================================================
def vga_steps(bench, first, last):
    """(cycle, +1 or -1) of every one-code move of o_vga_code in a span."""
    steps = []
    for cycle in range(first + 1, last + 1):
        if cycle in bench.vga_log and cycle - 1 in bench.vga_log:
            move = bench.vga_log[cycle] - bench.vga_log[cycle - 1]
            if abs(move) == 1:
                steps.append((cycle, move))
    return steps


@cocotb.test()
async def test_ladder_host_commit(dut):
    """VGA target of each preset, then a host commit that ends the search.

    The ADC magnitude of 30 lies below the targets of P1 and P2 and above
    that of P0 and the host target of 20, so the direction of every VGA step
    tells which target is in force.
    """
    bench = open_bench(dut, "test_ladder_host_commit", SEED + 4, 9000)
    await bench.start()
    await fresh_run(bench, SEED + 4)
    regs = bench.regs
    await start_search(bench, None, vga_timeout=2, freeze_vga=False, adapt_win=2,
                       host_target=HOST_TARGET)
    watch = SearchWatch(bench)
    done = await watch.run(4000, loads=2)
    bench.expect(done, "two loads before the host commit", 2, len(watch.loads))

    # host commit in the search, once P2 has had its own VGA steps
    await watch.run(watch.loads[-1][0] + 450)
    bench.post_set(HOST_SET)
    commit = await bench.wait(bench.post_commit())
    applied = commit.access_cycle + 1
    rollbacks = regs.get("SEQ_STATUS", "ROLLBACKS", watch.status[-1][1])

    def two_restores(word):
        return regs.get("SEQ_STATUS", "ROLLBACKS", word) >= rollbacks + 2

    done = await watch.run(bench.cycle + 3000, stop=two_restores)
    bench.expect(done, "CDR timeouts restore after the host commit", "two restores",
                 f"0x{watch.status[-1][1]:08x}")
    after = [word for cycle, word in watch.status if cycle > applied + 2]
    wanted = regs.put("SEQ_STATUS", "PRESET", 2)
    for word in after:
        seen = word & 0xF0
        bench.expect(seen == wanted, f"SEQ_STATUS bits 7:4 after the host commit applied "
                     f"in cycle {applied} (PRESET 2, SEARCH 0, PRESET_FLAG 0)",
                     hex(wanted), hex(seen))
    bench.expect(len(watch.loads) == 2, "preset loads after the host commit", "none",
                 [(cycle, index) for cycle, index, _, _ in watch.loads[2:]])
    await bench.set_ctrl(seq_en=0)
    for name, seen in (await bank_sets(bench)).items():
        if name == "LIVE":
            seen = replace(seen, vga=HOST_SET.vga)
        bench.expect(seen == HOST_SET, f"{name} bank after the host commit and its "
                     f"restores (LIVE without its VGA code)", HOST_SET, seen)

    # every VGA step against the target in force, away from bank changes
    changes = [cycle for cycle, _, _, _ in watch.loads] + [applied]
    restores = []
    for (first, word_a), (_, word_b) in zip(watch.status, watch.status[1:]):
        if regs.get("SEQ_STATUS", "ROLLBACKS", word_b) != regs.get("SEQ_STATUS", "ROLLBACKS", word_a):
            restores.append(first)
    quiet = 64 * 2 + 40        # one VGA window of 2^(WIN+4) words and the pipeline
    counts = {}
    for cycle, move in vga_steps(bench, 0, applied + 2400):
        if any(change - 8 <= cycle <= change + quiet for change in changes + restores):
            continue
        if cycle < applied:
            index = 0
            for start, number, _, _ in watch.loads:
                if cycle >= start:
                    index = number
            target = PRESET_TARGETS[index]
        else:
            target = HOST_TARGET
        wanted = 1 if target > SIGNAL else -1
        counts[target] = counts.get(target, 0) + 1
        bench.expect(move == wanted, f"o_vga_code step in cycle {cycle}, VGA target in "
                     f"force {target} against an ADC magnitude of {SIGNAL}",
                     wanted, move)
    for target in (PRESET_TARGETS[0], PRESET_TARGETS[1], PRESET_TARGETS[2], HOST_TARGET):
        bench.expect(counts.get(target, 0) >= 2, f"VGA steps seen with target {target} in "
                     "force", "at least 2", counts.get(target, 0))


# =============================================================================
# Forced preset loads against the other bank requests
# =============================================================================
async def forced_meeting(dut, name, seed, events):
    """Forced loads, snapshot commands and commits at chosen cycles.

    events maps a cycle offset to the requests that meet there, among
    load, commit, restore, fallback, capture and promote. A commit is
    requested in the cycle after its CMD.COMMIT access phase. The banks,
    SEQ_STATUS and COMMIT_DONE are then compared with the bank model.
    """
    bench = open_bench(dut, name, seed, 2000)
    await bench.start()
    await fresh_run(bench, seed)
    regs = bench.regs
    load_net = force_handle(bench, "preset_load")
    snap_net = force_handle(bench, "snap")
    adapt = bench.dut.u_adapt
    bench.post_set(PLAIN_SET)
    await bench.idle_apb()
    base = bench.cycle + 12
    timed = {}
    for offset, names in events.items():
        cycle = base + offset
        if "load" in names:
            cocotb.start_soon(force_for_cycle(bench, load_net, 1, cycle))
        snap = sum(SNAP_BITS[name] for name in names if name in SNAP_BITS)
        if snap:
            cocotb.start_soon(force_for_cycle(bench, snap_net, snap, cycle))
        if "step" in names:
            cocotb.start_soon(force_for_cycle(bench, adapt.step_valid, 1, cycle))
            cocotb.start_soon(force_for_cycle(bench, adapt.step_up, VGA_STEP, cycle))
        if "commit" in names:
            timed[cycle - 2] = (regs.addr("CMD"), regs.const("CMD_COMMIT_MASK"), 0xF)
    bench.timed = timed
    last = base + max(events) + 4
    await bench.run(last - bench.cycle)
    bench.expect(not bench.force_misses, "forced requests seen on their nets "
                 "(cycle, forced, seen)", "every one", bench.force_misses)
    commits = [transfer.access_cycle + 1 for transfer in bench.timed_done]
    bench.expect(commits == [base + offset for offset, names in sorted(events.items())
                             if "commit" in names],
                 "cycles of the commit requests", "as planned", commits)

    state = BankState(RESET_SET, RESET_SET, RESET_SET, RESET_SET)
    committed_any = False
    codes = {}
    for cycle in range(base - 2, last):
        names = events.get(cycle - base, ())
        step = replace(state.live, vga=state.live.vga + 1) if "step" in names else None
        state, applied = bank_cycle(state, commit=PLAIN_SET if "commit" in names else None,
                                    restore="restore" in names, fallback="fallback" in names,
                                    capture="capture" in names, promote="promote" in names,
                                    step=step, load="load" in names)
        committed_any |= applied["commit"]
        codes[cycle + 1] = (state.live.vga, state.live.ctle)

    # o_vga_code and o_ctle_code show the live codes from the cycle after each change
    for cycle, wanted in sorted(codes.items()):
        seen = (bench.vga_log.get(cycle), bench.ctle_log.get(cycle))
        bench.expect(seen == wanted, f"(o_vga_code, o_ctle_code) in cycle {cycle} "
                     f"(requests from cycle {base}: {events})", wanted, seen)
    status = await bench.read(regs.addr("SEQ_STATUS"))
    wanted = regs.put("SEQ_STATUS", "PRESET", state.preset_index)
    wanted = regs.put("SEQ_STATUS", "PRESET_FLAG", int(state.preset_flag), wanted)
    bench.expect(status == wanted, f"SEQ_STATUS after {events}", hex(wanted), hex(status))
    int_status = await bench.read(regs.addr("INT_STATUS"))
    done = regs.get("INT_STATUS", "COMMIT_DONE", int_status)
    bench.expect(done == int(committed_any), f"INT_STATUS.COMMIT_DONE after {events}",
                 int(committed_any), done)
    banks = await bank_sets(bench)
    for bank, model in (("COMMITTED", state.committed), ("LIVE", state.live),
                        ("LASTGOOD", state.lastgood)):
        bench.expect(banks[bank] == model, f"{bank} bank after {events}", model, banks[bank])
    return bench


@cocotb.test()
async def test_ladder_load_alone(dut):
    """Two forced loads: P1, then P2 with its CTLE code from the next cycle."""
    await forced_meeting(dut, "test_ladder_load_alone", SEED + 10,
                         {0: ("load",), 5: ("load",)})


@cocotb.test()
async def test_ladder_load_and_commit(dut):
    """A load in the cycle of a host commit: commit applied, load dropped."""
    await forced_meeting(dut, "test_ladder_load_and_commit", SEED + 11,
                         {0: ("load", "commit"), 4: ("load",)})


@cocotb.test()
async def test_ladder_load_around_commit(dut):
    """A load one cycle before a host commit, and one cycle after another."""
    await forced_meeting(dut, "test_ladder_load_before_commit", SEED + 12,
                         {0: ("load",), 1: ("commit",)})
    await forced_meeting(dut, "test_ladder_load_after_commit", SEED + 13,
                         {0: ("commit",), 1: ("load",)})


@cocotb.test()
async def test_ladder_load_and_held_commit(dut):
    """A load in the cycle that applies a commit held behind a restore."""
    await forced_meeting(dut, "test_ladder_load_and_held_commit", SEED + 14,
                         {0: ("load",), 4: ("restore", "commit"), 5: ("load",)})


@cocotb.test()
async def test_ladder_load_and_restore(dut):
    """A load with a restore: restore applied, load dropped."""
    await forced_meeting(dut, "test_ladder_load_and_restore", SEED + 15,
                         {0: ("load",), 4: ("load", "restore")})


@cocotb.test()
async def test_ladder_load_and_fallback(dut):
    """A load with a fallback: both applied, every bank takes the next preset."""
    await forced_meeting(dut, "test_ladder_load_and_fallback", SEED + 16,
                         {0: ("load", "fallback"), 4: ("load", "fallback")})


@cocotb.test()
async def test_ladder_load_and_step(dut):
    """A forced VGA step alone, then with a load: load applied, step dropped."""
    await forced_meeting(dut, "test_ladder_load_and_step", SEED + 18,
                         {0: ("step",), 3: ("load", "step"), 6: ("step",)})


@cocotb.test()
async def test_ladder_load_and_snapshots(dut):
    """A load with a promote, then with a capture: the load takes the banks."""
    await forced_meeting(dut, "test_ladder_load_and_snapshots", SEED + 17,
                         {0: ("capture",), 2: ("load", "promote"), 4: ("load", "capture"),
                          6: ("promote",)})


# =============================================================================
# Restart and disable against a load decision
# =============================================================================
async def load_run(bench, seed, timed=None, cycles=1800):
    """Search with one try per preset; returns the first cycle with CTLE 7."""
    await fresh_run(bench, seed)
    bench.timed = dict(timed or {})
    await start_search(bench, None)
    await bench.run(cycles - bench.cycle)
    return next((cycle for cycle in sorted(bench.ctle_log)
                 if bench.ctle_log[cycle] == PRESETS[2].ctle), None)


@cocotb.test()
async def test_ladder_restart_and_load(dut):
    """CMD.SEQ_RESTART and a fall of SEQ_EN in the load decision cycle and after.

    The load to P2 is the first to change o_ctle_code, from the cycle after
    the one that applies it, so a reference run gives the decision cycle d.
    """
    bench = open_bench(dut, "test_ladder_restart_and_load", SEED + 5, 9000)
    await bench.start()
    regs = bench.regs
    seed = SEED + 5
    seen = await load_run(bench, seed)
    bench.expect(seen is not None, "o_ctle_code of P2 in the reference run", "7", "never")
    decision = seen - 2
    restart = (regs.addr("CMD"), regs.const("CMD_SEQ_RESTART_MASK"), 0xF)
    ctrl = regs.put("CTRL", "PROFILE", FAST)
    disable = (regs.addr("CTRL"), ctrl, 0xF)

    # the access phase of each write: the restart pulse acts in its own cycle,
    # and SEQ_EN from the cycle after the access phase
    cases = (("CMD.SEQ_RESTART in the decision cycle", {decision - 1: restart}, False,
              STATE_CODE["RESET"]),
             ("CMD.SEQ_RESTART in the cycle that applies the load", {decision: restart},
              True, STATE_CODE["RESET"]),
             ("CTRL.SEQ_EN low in the decision cycle", {decision - 2: disable}, False,
              STATE_IDLE))
    for what, timed, loaded, state in cases:
        await load_run(bench, seed, timed, cycles=decision + 12)
        word = await bench.read(regs.addr("SEQ_STATUS"))
        first = next((cycle for cycle in sorted(bench.ctle_log)
                      if bench.ctle_log[cycle] == PRESETS[2].ctle), None)
        wanted = seen if loaded else None
        bench.expect(first == wanted, f"{what} (load decided in cycle {decision}): first "
                     f"cycle of o_ctle_code 7", wanted, first)
        wanted = (state, 2 if loaded else 1)
        fields = (regs.get("SEQ_STATUS", "STATE", word), regs.get("SEQ_STATUS", "PRESET", word))
        bench.expect(fields == wanted, f"{what}: SEQ_STATUS (STATE, PRESET) read in cycle "
                     f"{decision + 13}", wanted, fields)
