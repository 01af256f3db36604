# =============================================================================
# nt_tb_ladder.py : preset search figures and class bounds
# =============================================================================

from dataclasses import dataclass

from nt_ref import PRESET_TARGETS, PRESETS
from nt_ref_seq import FIT_ABOVE, FIT_BELOW
from nt_tb_channel import FINAL_WINDOWS, MSE_WINDOW_CYCLES
from nt_tb_link import STATUS_POLL, mean_magnitude
from nt_tb_loops import STATE_CODE

# Hold of one preset, first VGA cycle to the first VGA cycle of the next
ACQUISITION_TRY = 12290         # a fit rejection or a CDR timeout
LONGEST_TRY = 34818             # any failed try

FIRST_VGA = 18                  # CTRL access phase to v0 with signal detect high
SIGDET_START = 256              # signal detect rise after reset, rounded up
WRITE_CYCLES = 8                # reset end to the CTRL access phase, rounded up
VGA_SPAN = 33                   # VGA gain is linear in the code plus one
FIT_MARGIN = 1.0                # codes between a predicted code and a window edge

IDLE = STATE_CODE["IDLE"]
VGA = STATE_CODE["VGA"]
CDR = STATE_CODE["CDR"]
ACQUIRING = {STATE_CODE["RESET"], STATE_CODE["SIGDET"], VGA, CDR}
ADAPTING = {STATE_CODE["STAGE0"], STATE_CODE["STAGE1"], STATE_CODE["TRACK"]}


# =============================================================================
# Bring-up bounds of the classes, in cycles from v0
# =============================================================================
@dataclass(frozen=True)
class ClassBounds:
    first_vga: int
    lock: int
    settle: int
    link: int
    search_end: int


CLASS_BOUNDS = {
    25.0: ClassBounds(0, 20000, 20000, 20000, 24096),
    20.0: ClassBounds(12290, 32290, 32290, 32290, 36386),
    15.0: ClassBounds(24580, 44580, 44580, 44580, 48676),
}


def run_length(cycles):
    """Run of at least cycles, rounded up to whole MSE windows."""
    return -(-cycles // MSE_WINDOW_CYCLES) * MSE_WINDOW_CYCLES


def stay_up(cycles):
    """Run that covers cycles and then the windows of the final MSE."""
    return run_length(cycles + FINAL_WINDOWS * MSE_WINDOW_CYCLES)


def class_run(loss_db):
    """Run to the end of the search at its bound, then the final MSE windows."""
    return stay_up(WRITE_CYCLES + FIRST_VGA + SIGDET_START
                   + CLASS_BOUNDS[loss_db].search_end)


def v0_of(bench):
    """First VGA cycle on P0, from the closed lane model in lockstep.

    Signal detect rises some 240 cycles after the CTRL write on the
    testbench channels, so v0 comes later than the access phase plus 18.
    """
    return next((cycle for cycle, state, _, _ in bench.lane.seq.events
                 if state == "VGA"), None)


def class_limits(loss_db):
    """(lock, settle, link-up) in cycles from reset, from v0 of the run."""
    bounds = CLASS_BOUNDS[loss_db]

    def limits(bench, result):
        v0 = v0_of(bench) or 0
        return (v0 + bounds.lock, v0 + bounds.settle, v0 + bounds.link)
    return limits


# =============================================================================
# Expected preset from the fit windows
# =============================================================================
def expected_preset(bench):
    """First preset in ladder order that the fit check lets through.

    The code a preset reaches is 33 T / M - 1, with M the mean ADC
    magnitude of the bench channel at the preset's VGA and CTLE codes.
    Returns the preset and the predicted codes, or None for the preset
    where a code lies within FIT_MARGIN of a window edge, so that the
    channel cannot tell the outcome.
    """
    codes = []
    expected = None
    for index, preset in enumerate(PRESETS):
        magnitude = mean_magnitude(bench, preset)
        code = VGA_SPAN * PRESET_TARGETS[index] / magnitude - 1
        codes.append(round(code, 2))
        offset = code - preset.vga
        edge = min(abs(offset + FIT_BELOW), abs(offset - FIT_ABOVE))
        if edge < FIT_MARGIN:
            return None, codes
        if expected is None and -FIT_BELOW <= offset <= FIT_ABOVE:
            expected = index
    return expected, codes


# =============================================================================
# Figures of the preset search in a cold start
# =============================================================================
def status_field(bench, word, name):
    return bench.regs.get("SEQ_STATUS", name, word)


def vga_starts(bench):
    """(first VGA read, preset) of every preset held, from the SEQ_STATUS polls."""
    starts = []
    for cycle, word in bench.polls["SEQ_STATUS"]:
        preset = status_field(bench, word, "PRESET")
        if status_field(bench, word, "STATE") == VGA and (not starts or starts[-1][1] != preset):
            starts.append((cycle, preset))
    return starts


def cdr_timeouts(bench, reads):
    """Reads that first show a timeout decided in CDR acquisition.

    A VGA timeout also counts in SEQ_STATUS.TIMEOUTS, but it leads from VGA
    to CDR, so only a rise after a read in CDR is taken.
    """
    seen = []
    for (_, before), (cycle, word) in zip(reads, reads[1:]):
        rise = status_field(bench, word, "TIMEOUTS") - status_field(bench, before, "TIMEOUTS")
        if rise and status_field(bench, before, "STATE") == CDR:
            seen.append(cycle)
    return seen


def ladder_figures(bench, result, bounds=None):
    """Preset found, loads and ladder steps from the SEQ_STATUS polls.

    Returns the failure lines of the search rules that a cold start shows.
    bounds, a ClassBounds, adds the first VGA cycle on the expected preset
    and the end of the search, both from v0. Without it the search must
    only end within the run.
    """
    reads = list(bench.polls["SEQ_STATUS"])
    failures = []
    if not reads:
        return ["SEQ_STATUS polled during the run: no read"]

    def field(word, name):
        return status_field(bench, word, name)

    trace = []
    for cycle, word in reads:
        preset = field(word, "PRESET")
        if not trace or trace[-1][1] != preset:
            trace.append((cycle, preset))
    result.ladder_steps = len(trace) - 1
    result.loads = len(trace) - 1
    result.load_cycles = str([cycle for cycle, _ in trace[1:]][:16])
    result.preset_trace = str(trace[:16])
    result.preset_found = field(reads[-1][1], "PRESET")
    result.v0 = v0_of(bench)
    if result.v0 is None:
        failures.append("a VGA cycle of the closed lane model to count the bounds from: none")
        result.v0 = 0
    link = result.link_cycle
    result.preset_at_link = None
    if link is not None:
        before = [word for cycle, word in reads if cycle <= link]
        result.preset_at_link = field(before[-1], "PRESET") if before else None
    searching = [cycle for cycle, word in reads if field(word, "SEARCH")]
    result.search_last = searching[-1] if searching else None

    bad_step = [(trace[number - 1], trace[number]) for number in range(1, len(trace))
                if trace[number][1] != (trace[number - 1][1] + 1) % len(PRESETS)]
    if bad_step:
        failures.append(f"SEQ_STATUS.PRESET steps by one modulo 3 at each load: "
                        f"{bad_step[:4]}")
    limit = link if link is not None else reads[-1][0]
    idle_off = [cycle for cycle, word in reads
                if cycle < limit and field(word, "STATE") != IDLE
                and not field(word, "SEARCH")]
    if idle_off:
        failures.append(f"SEQ_STATUS.SEARCH set in every read out of IDLE before "
                        f"link-up: clear at {idle_off[:4]}")

    # once settled, the search stays off and the preset found stays
    settled = next((cycle for cycle, word in reads if link is not None and cycle > link
                    and not field(word, "SEARCH")), None)
    result.search_off = settled
    if settled is not None:
        kept = field(dict(reads)[settled], "PRESET")
        late = [(cycle, word) for cycle, word in reads if cycle > settled
                and (field(word, "SEARCH") or field(word, "PRESET") != kept)]
        if late:
            failures.append(f"SEARCH clear and PRESET {kept} in every read after the "
                            f"search ended at {settled}: (cycle, SEQ_STATUS) "
                            f"{[(cycle, hex(word)) for cycle, word in late[:4]]}")
    last = reads[-1][1]
    if field(last, "SEARCH") or not field(last, "PRESET_FLAG"):
        failures.append(f"once the lane has settled, SEQ_STATUS.SEARCH clear and "
                        f"PRESET_FLAG set: last read 0x{last:08x} at {reads[-1][0]}")

    # every preset holds the lane a bounded time, by the way it was left
    starts = vga_starts(bench)
    holds = []
    kinds = []
    for (start, preset), (end, _) in zip(starts, starts[1:]):
        span = [(cycle, word) for cycle, word in reads if start <= cycle <= end]
        states = {field(word, "STATE") for cycle, word in span if cycle < end}
        restores = field(span[-1][1], "ROLLBACKS") - field(span[0][1], "ROLLBACKS")
        timeouts = len(cdr_timeouts(bench, span))
        if states <= ACQUIRING:
            kind, limit = ("cdr" if timeouts else "fit"), ACQUISITION_TRY
        else:
            kind, limit = "stages", LONGEST_TRY
        kinds.append(kind)
        holds.append(end - start)
        if end - start > limit + 2 * STATUS_POLL:
            failures.append(f"first VGA read of preset {preset} at {start} to the first "
                            f"of the next within {limit} cycles (states {sorted(states)}, "
                            f"CDR timeouts {timeouts}, reads every {STATUS_POLL}): "
                            f"{end - start}")
        if restores:
            failures.append(f"every try of the search issues a load, with no restore: "
                            f"{restores} restores on preset {preset} from {start} to {end}")
    result.hold_list = list(zip(holds, kinds))
    result.preset_holds = str(result.hold_list)

    # the preset found is the first that the fit windows let through
    expected, codes = expected_preset(bench)
    result.expected_preset = expected
    result.predicted_vga_codes = str(codes)
    if expected is None:
        failures.append(f"predicted VGA codes {codes} of P0, P1 and P2 at least "
                        f"{FIT_MARGIN} code from the fit window edges (-{FIT_BELOW}, "
                        f"+{FIT_ABOVE}), so that the preset found can be predicted")
        return failures
    if (result.preset_found, result.preset_at_link) != (expected, expected):
        failures.append(f"preset at link-up and preset found P{expected}, the first that "
                        f"the fit window (-{FIT_BELOW}, +{FIT_ABOVE} codes) lets through "
                        f"with the predicted VGA codes {codes}: at link-up "
                        f"{result.preset_at_link}, found {result.preset_found}")

    # every preset ahead left from VGA or CDR acquisition, none from the stages
    visit = next((number for number, (_, preset) in enumerate(starts)
                  if preset == expected), None)
    reached = starts[visit][0] if visit is not None else None
    result.own_preset_vga = reached
    ahead = kinds[:visit] if visit is not None else kinds
    result.fit_rejections = sum(kind == "fit" for kind in ahead)
    result.cdr_timeouts_ahead = sum(kind == "cdr" for kind in ahead)
    if reached is None or any(kind == "stages" for kind in ahead):
        failures.append(f"every preset ahead of P{expected} left from VGA or CDR "
                        f"acquisition, by a fit rejection or a CDR timeout, with no "
                        f"stage: holds {list(zip(holds, kinds))[:4]}, first VGA read "
                        f"on P{expected} at {reached}")
    if bounds is not None and reached is not None:
        limit = result.v0 + bounds.first_vga + 2 * STATUS_POLL
        if reached > limit:
            failures.append(f"first VGA read on P{expected} by v0 + {bounds.first_vga} "
                            f"(v0 {result.v0}, reads every {STATUS_POLL}): at {reached}")
    if bounds is not None:
        limit = result.v0 + bounds.search_end + 2 * STATUS_POLL
        if settled is None or settled > limit:
            failures.append(f"first read with SEQ_STATUS.SEARCH clear after link-up by "
                            f"v0 + {bounds.search_end} (v0 {result.v0}, reads every "
                            f"{STATUS_POLL}): at {settled}")
    return failures
