.. ============================================================================
.. verification.rst : test plan and reference model
.. ============================================================================

=====================================
Nitre-DSP Verification Plan
=====================================

.. sectnum::

Reference model
===============

The lane is checked against one bit-accurate transaction model written in
Python with NumPy from the Lane Interface Specification. The model works word
by word. It holds every loop state of the specification (FFE tail, DFE seed,
MLSE previous block, decoder and precoder carries, PRBS state, FIR history and
the CDR vote carry and loop filter), and each state starts from its reset value
and changes only with valid words.

The model is organised as follows.

.. table:: Model parts

   ==================  ===============================================================
   Part                Content
   ==================  ===============================================================
   ``nt_ref``          arithmetic, coefficient sets and banks, transmitter, slice
                       correction, FFE, serial DFE, decoder, cycle-stepped lane
   ``nt_ref_mlse``     branch metrics, (min, +) block tree, windows and trace-back
   ``nt_ref_cdr``      Mueller-Muller votes, loop filter, lock detector
   ``nt_ref_slice``    slice banks (live, host, candidate, last-good), SLICE writes,
                       slice adaptation windows, steps, clamps and gain re-centering
   ``nt_regmap``       register addresses and fields read from the C register header
   ``nt_adapt_loops``  sign-sign adaptation loops of both DFE taps with the window,
                       group visits, term delay, window restart, host commit and
                       pending switch to MLSE mode of the Adaptation Unit document,
                       and the double-precision MMSE reference of the adaptation
                       tests
   ``nt_ref_seq``      sequencer states and controls, state timer, timeouts, rollback
                       streak and counts, MSE and steady flags, guard arming,
                       candidate rules, snapshot commands, and the preset search
                       with its tries, loads and fit check; its preset ladder
                       drives the same sequencer one decision at a time and keeps
                       the preset index for the SEQ_STATUS word
   ``nt_ref_closed``   the lane with every loop closed: register mirror, two-tap word
                       DFE, clock recovery stages with slip and lock detectors,
                       signal detect,
                       MSE estimator, adaptation windows, engine visits, bank core
                       with the pending switch to MLSE mode while h2 drains,
                       divergence guard and VGA settled flag, all driven by
                       ``nt_ref_seq``
   ==================  ===============================================================

The DFE reference is the serial one-symbol-at-a-time two-tap DFE of the
specification, computed with exact integers. It carries the seed pair (the
last two decisions of the previous valid word) from word to word. The word form
used by the lane model builds, once per set, the next state of every FFE output
value for each of the 16 previous pairs, so a word costs one table lookup per
symbol. The detector depths of the model follow the specification: the error
depth is the decision depth plus one, and the seam length is the MLSE depth
less the decision depth. The sequence detector follows the numbered steps
of the specification, including the tree order and the lowest-index argmin on
ties.

The closed lane takes only the ADC word and the APB transfer of each cycle
(and a step request forced on the live bank, section Test access of the
specification). Its sequencer model issues the CDR, VGA, slice and coefficient
enables, the adaptation stage and the snapshot commands, and every bank owner
of the model obeys them: the live, candidate and last-good coefficient banks,
the slice copies and the integrator copies. Each unit reads its inputs at the
pipeline position given in its unit document (error stage at t + 14, adaptation
terms at t + 17, VGA terms at t + 5 and signal detect at t + 3 for the ADC word
of cycle t), and each flag that the sequencer reads is the registered value of
the cycle. Every position behind the DFE is computed from the detector depths
of ``nt_ref`` (front end 3, FFE 6 and DFE error stage 5 cycles), as are the
term delay of ``nt_adapt_loops`` and the detection depth H = 21 of
``nt_ref_seq``, below which the sequencer model refuses its pipeline allowance
``PIPE_DEPTH`` of 32, so a change of the DFE stage count moves them together.
A vector DFE over the word runs slower in NumPy than the serial loop of 160
symbols, so the closed lane keeps a serial chain of its own. It compares
every symbol against the thresholds of all 16 states (d(n-1), d(n-2)) at once
and leaves one table lookup per symbol in the chain, with the seed pair of
each word taken from the last two decisions of the word before.

The cycle-stepped lane counts cycle 0 as the last cycle before the first
rising edge with ``i_rst_n`` high, so the ADC word presented in cycle t is
receive word t. Reset, the first valid words, the DAC start, the commit timing,
the timing of register writes, the PRBS generators, the seam rule and the CDR
update follow the Lane Interface Specification (sections Clock and reset,
Banks, Register map, Transmit path, Detector mode change and Loop filter), and
the model adds no convention of its own.

Model self-checks
=================

The model is checked by pytest against independent implementations and exact
arithmetic. The checks run with ``python -m pytest dv/tests/model`` and take
about a minute. Every random stimulus comes from a NumPy generator with the
seed given below.

.. table:: Model self-checks

   ===============================  =====================================================  ==========  ==========================
   Check                            What it compares                                       Seed        Covers
   ===============================  =====================================================  ==========  ==========================
   test_ref_arith                   rnd() against exact half-away rounding, saturation,    11 to 14    number formats
                                    word packing, Gray map, precoder prefix against a
                                    serial loop, decoder inverting the precoder
   test_ref_tx                      PRBS-15 and PRBS-31 against a bit-serial generator,    21          transmit path
                                    PRBS-15 period and weight, FIR with history and next
                                    word against a per-symbol sum, sources and underrun
   test_ref_ffe                     slice correction and the FFE with its tail against     31, 32      front end, FFE
                                    exact rational sums over a stream of words
   test_ref_dfe                     serial DFE against a loop-break formulation            41 to 45    DFE equality, DR-12,
                                    (saturated doubled thresholds, sub-chains, overlap                 seed across words
                                    maps, look-ahead word map, pre-cell, post-cell) at
                                    160-way with 8-symbol segments and 16-way with
                                    4-symbol segments, both modes, maximum taps,
                                    threshold edges, every seed, the rail case and
                                    12-bit error saturation
   test_ref_dfe_two_tap             serial two-tap DFE against a 16-state loop-break       4101 to     DFE equality, DR-31,
                                    formulation (sub-chains reduced by d(n-2) and picked   4181        seed pair across words
                                    by d(n-1), pair maps of the last two decisions,
                                    look-ahead tree, pre-cell, post-cell) at 160-way with
                                    8- and 2-symbol segments and 16-way with 4-symbol
                                    segments, both modes. The word form against the
                                    serial form on random sets and at h1, h2 = 511 and
                                    -512 from every seed pair, threshold edges of all 16
                                    pairs, h2 = 0 against the one-tap loop break, h2
                                    ignored in MLSE mode, F(3, 3) = 2,133 of h1 = 511 and
                                    h2 = 200 with y = 200 giving decision 0 and error
                                    -1,703, errors of -4,095 to +4,095 exact before the
                                    12-bit saturation, the seed pair across 40 words and
                                    in the lane records, and the latency constants
   test_ref_mlse                    every decided block lies on an optimal path of its     51 to 57    sequence detector, DR-8
                                    48-symbol window found by a serial search, clean
                                    target recovered, ties to the lowest state, zero
                                    warm-up on the first word, windows across two sets
   test_ref_lane                    transmitter through loopback to host bits for host,    61, 62      build order, DR-10,
                                    PRBS-15 and PRBS-31 with precoding and polarity on                 DR-11, commit under
                                    and off, mode switch seams in both directions,                     traffic, latency,
                                    mode changes 4 words apart (MLSE from word s, DFE                  mode change
                                    from s + 4, MLSE from s + 8: valid words up to
                                    s - 1, s + 5, and from s + 9 on),
                                    commits under traffic in both modes, reset, and
                                    per-symbol latency at m = 0 and 7
   test_ref_cdr                     votes against the per-symbol formula, code step of     71 to 74    DR-4, DR-5, one-step
                                    at most one, integrator hold in the clamp, latency                 property
                                    of three cycles, lock hysteresis, integrator
                                    movement over the whole window, slip steps against
                                    slips each way at 0.1 to 2 steps a cycle, no step
                                    from noise at the lock point, slip step dropped in
                                    the clamp, the +/-200 ppm integrator values
   test_ref_slice                   a SLICE write correcting the word of its access        --          slice registers,
                                    cycle, strobes merged with the live value into every               slice adaptation
                                    copy, an offset step four cycles after the window
                                    closes, gain steps with the mean deviation taken one
                                    cycle and re-centering two cycles later, a gain write
                                    in a step cycle replacing that field only, a gain
                                    written in the mean cycle moved by the mean of the
                                    gains before the write, a write in the re-centering
                                    cycle winning, a restore, fallback, hold, gain freeze
                                    or low enable in either cycle dropping the
                                    re-centering, a capture in the re-centering cycle
                                    taking the gains before it, gains held at and outside
                                    their clamps, a window discarded by a low enable
                                    after it closed, and both freeze bits
   test_ref_seq                     sequencer model: drain of 16 cycles, restart in        --          sequencer rules,
                                    RESET, IDLE controls, timeout at T x 256, restores                 preset search
                                    up to the rollback limit then a fallback, the held
                                    cycle of a restore, LOS held and restored into VGA,
                                    guard armed after the pipeline and two windows,
                                    TRACK gated by lock, MSE and steady flags, capture
                                    and promote one clean period apart, discard on an
                                    MSE fault, clean period formula, a CDR timeout
                                    that loads the next preset, restores before the
                                    last try, no load with the search off, a fallback
                                    with a load, a loss of lock in TRACK before the
                                    lane settles as a try, the rollback after a
                                    loss of signal as no try, codes 5 below and 7
                                    above the committed VGA code kept and 6 below and
                                    8 above rejected, a fit rejection in CDR ahead of
                                    the loop flag, the fit check off after one round
                                    of three loads, and a fit rejection that restores
                                    before the last try. STAGE1 with the eye closed,
                                    the guard armed and the steady flag set stalls at
                                    exactly its stall limit as a timeout with a
                                    restore into STAGE0, or a load while searching,
                                    with the MSE above its limit too, and the limit
                                    is that of the profile of the cycle before. It
                                    does not stall with the MSE falling by an eighth
                                    or more, with the guard disarmed, behind a loss
                                    of the loop flag, a divergence or a loss of
                                    signal, or with the eye open. The detection
                                    depth is 21 from the detector depths, and an
                                    allowance below it is refused. The link-up output
                                    of the loop controls is high in TRACK only, as
                                    o_link_up
   test_ref_closed                  closed lane with its loops off against the open lane,  2201        closed lane model
                                    cold start on the channel and ADC models through
                                    every state to TRACK with no rollback, signal loss
                                    held in LOS with the PI code frozen, restore into
                                    VGA and return to TRACK, and at +200 ppm a CDR
                                    timeout that loads P1 into the banks and its codes
                                    and zeroes the integrator. The two-tap word DFE
                                    equals a serial DFE written out per symbol at
                                    random sets and at h1 = 511, h2 = 200 of both
                                    signs with levels at the rails, in both modes,
                                    and the one-tap DFE with h2 = 0. The h1 and h2
                                    terms equal a per-symbol sum (every symbol with
                                    e(n) in DFE mode, every eighth with e2(n) in
                                    MLSE mode), and the target term uses the one-tap
                                    error. h2 is taken on a restore by its freeze
                                    bit, stepped and clamped at -512 and 511 in the
                                    last group, allowed in stages 1 and 2 only,
                                    counted by the guard at its clamps only when free
                                    and the window MSE is above half the limit, and
                                    its step restarts the window. The seed pair is
                                    carried between words, and the pipeline
                                    positions follow the detector depths. A set committed
                                    in MLSE mode with h2 = 2 runs in DFE mode, h2 steps
                                    one LSB toward zero at its visits against terms that
                                    would raise it, and the step that reaches zero brings
                                    MLSE mode, after which h2 follows its terms. A frozen
                                    h2 holds the switch, a DFE set or one with h2 = 0
                                    ends it, and a restore or a fallback of such a set
                                    enters it. With the DFE span rule active (DFE mode,
                                    no switch pending) and o_link_up high the dead zone
                                    is DEAD_ZONE in both gears, and with o_link_up low
                                    (manual adaptation) that of the plain tracking gear.
                                    While h2 may step, T = c(m + 3) steps toward zero for
                                    A' >= -2D, holds for -4D <= A' < -2D and steps away
                                    below -4D, at both signs of T, in stages 1 and 2 and
                                    with the link up or down, and T = 0 holds up to
                                    abs(A) = 4D and steps at 4D + 1. With h2 frozen or in
                                    stage 0 T steps by its own sum, and a frozen T does
                                    not step. With the link up c(m + 2) is held against a
                                    due, allowed h1 and c(m + 3) against h2, each way,
                                    with the partner due beyond D, not by a frozen
                                    partner, and the pair part withholds a transfer step
                                    of T. With the link up a request against the recorded
                                    direction of an FFE tap, h1, a or a level is dropped
                                    for abs(A) = 4D and taken for 4D + 1, only the
                                    allowed request is recorded, and T and the VGA code
                                    record nothing. In stage 1 and in manual adaptation
                                    neither part acts and nothing is recorded. The
                                    directions are cleared by a commit, by one cycle with
                                    the link down (stage 0, 1 or 2, or LOS), by MLSE mode
                                    and by a pending switch, and kept while the loops do
                                    not run with the link up. In the cold start no
                                    direction is left at the end of a cycle with
                                    o_link_up low, and tracking records some. The rule
                                    follows m at 0, 3 and 7, has no tap past c(23) at m =
                                    21 to 23, is off with the bound of TRK_DZ in MLSE
                                    mode and during a drain, and a round from the reset
                                    set steps the bank by it, with c(m + 2) held and the
                                    directions recorded with the link up and neither with
                                    the link down. ADAPT_FREEZE resets to 0 in the closed
                                    lane
   test_ref_regmap                  header addresses and fields, bank layout round trip,   --          register map
                                    shadow strobes and commit timing, register table
                                    with access types, reset values and field masks, and
                                    the reset words against the field rows of the
                                    Nitre-DSP Lane Interface Specification, with
                                    ADAPT_FREEZE at 0
   test_ref_ladder                  the preset table against its derivation (MMSE set at   --          presets, preset load,
                                    the CTLE code of best SNR, VGA target from 2,000                   preset search
                                    PRBS-31 words of a separate ADC model), the search
                                    fields in the header, preset loads on the banks
                                    alone and with a commit, a held commit, a restore,
                                    a fallback, a step and the snapshot commands, the
                                    VGA target in force, and the search decisions of
                                    the sequencer model for 1 to 3 tries, with the
                                    search off, after a host commit, after settling
                                    and after a restart, the VGA codes of the fit
                                    table against 33 T / M - 1, the fit rejections
                                    that bring each class to its own preset, the fit
                                    check off after one round, and a fit rejection
                                    that restores with two tries
   test_adapt_loops                 adaptation from a random set on the TX FIR (-1, 14,    81 to 87,   adaptation rules
                                    3, 1) channel with 2 LSB noise at m = 0, 3, 7 in DFE   900 to 907
                                    mode and m = 0, 3 in MLSE mode: the MSE of the last
                                    768 words within the limit of the adaptation tests,
                                    h1 and a within 0.02 level units of the first
                                    post-cursor of the adapted FFE. At m = 3 also with
                                    ``MAIN_EN`` from c(m) = 144 (L(3) unchanged, c(m)
                                    moved, MSE within the limit) and with stage 1 up to
                                    cycle 1,500 and the tracking gear (64 words) after.
                                    On zero input, 16-word windows close every 16
                                    words when nothing steps, every 16 + 25 words
                                    when group 6 is the last to move the set (taps
                                    clamped, h2 frozen) and every 16 + 26 words when
                                    h2 steps in group 7, and a clamped step moves
                                    nothing. The two-tap detector against a serial
                                    DFE at random sets and at h1 = 511, h2 = 200. On
                                    the TX FIR (-1, 13, 3, 3) with the FFE frozen at
                                    c(m) = 160, h1 and h2 within 0.02 level units of
                                    the first and second post-cursors in DFE mode
                                    and in MLSE mode, where both are inactive taps
                                    (seeds 91, 92). A commit in MLSE mode with h2 =
                                    -3 on zero input drains h2 in DFE mode through
                                    -2 and -1 to 0 and then runs in MLSE mode, and
                                    stays in DFE mode with h2 frozen. The MSE cases run
                                    in stage 2, as manual adaptation does, with h2 free
                                    as it resets and with h2 frozen, with o_link_up low,
                                    so the DFE span rule acts through its transfer part
                                    only, and all of them meet the limit. The case with
                                    the tracking gear runs with the link down and with it
                                    up from the tracking gear on. On a constant input on
                                    which every tap is due down and h1 and h2 due up, c(m
                                    + 2) and c(m + 3) hold with the link up while c(m +
                                    1) and c(m + 4) fall at m = 0, 3 and 7. All four fall
                                    with the link down in stage 1 and in stage 2, in MLSE
                                    mode and during the drain of a set committed in MLSE
                                    mode with h2 = 4, c(m + 2) falls with h1 frozen and
                                    c(m + 3) with h2 frozen. T = 0 holds up to abs(A) =
                                    4D and steps at 4D + 1, T = 5 and -5 follow the
                                    transfer bounds with the link up and down, and with
                                    h2 frozen T steps by its own sum. Directions recorded
                                    with the link up are cleared by the first cycle with
                                    it down. At m = 21 to 23 the span ends at c(23). With
                                    the rule active and the link up the bound is
                                    DEAD_ZONE, with the link down or in MLSE mode that of
                                    the gear. The steps and recorded directions of 96
                                    windows in runs of eight (random sums, T, m, freeze
                                    bits, stage, link, mode and drain, TRK_DZ 1) equal
                                    the visits of the closed lane
   test_floatrx                     the one- and two-tap MMSE solutions against a          2 to 11,    double-precision
                                    stacked least-squares solution at m = 1 and 3 on the   16 S + W    receiver
                                    echo channel, the second tap raising the SNR there by
                                    more than 1 dB, the two-tap DFE against a written
                                    loop and with a zero second tap against the one-tap
                                    DFE, noise-free detection with both, the quantized
                                    two-tap set (h2 from the rounded taps, h2 = 0 for a
                                    one-tap setting), the fixed-point FFE, one- and
                                    two-tap DFE and block Viterbi of the sweep against
                                    the written algorithm and the lane model
   ===============================  =====================================================  ==========  ==========================

Top-level tests
===============

The top-level tests drive ``nt_top`` under cocotb on Verilator with
assertions on. Every test case runs as its own simulation, and every test
draws its stimulus from a NumPy generator with a fixed seed. Two builds run
them: the full-size top of 320 symbols (configuration ``top``) and a reduced
top of 64 symbols (``top64``), in which both rates are legal and whose R106
half is the 32-symbol top of release 1.0. A full-size cycle costs about twice
a 64-symbol one, so CI runs on the full-size top only the modules that
measure a figure and the cases whose limits were set on 160-symbol words
(``FULL_SIZE`` in ``dv/run.py``), and every other top-level case on the
64-symbol top. Naming a configuration (``dv/run.py top``), ``--whole-top`` or
``make test WHOLE_TOP=1`` runs every case on that build.

Testbench
---------

The shared testbench drives inputs at the falling edge and samples outputs
after the design has settled, so cycle numbers match the specification. It
holds the lane model and a mirror of CTRL, TX_FIR, INT_ENABLE, SLICE_CTRL,
both PROF_ADAPT registers and the shadow bank, which is updated by every
completed APB write from the cycle after its access phase. A SLICE write is
applied to the model's slice banks in its access phase, so it corrects the ADC
word of that cycle (Lane Interface Specification, section Slice registers). In every cycle after reset it compares the following ports with
the model:

- ``o_tx_ready``, ``o_dac_data`` and ``o_rx_valid`` in every cycle;
- ``o_rx_data`` in every cycle with ``o_rx_valid`` high;
- ``o_vga_code`` and ``o_ctle_code`` against the live set, ``o_pi_code`` and
  ``o_link_up`` at zero, because the tests keep the loops and the sequencer off;
- ``o_irq`` low while INT_ENABLE is zero;
- ``o_pready`` high and ``o_pslverr`` as the register map gives it in every
  access phase, with ``i_pprot`` drawn at random for every transfer.

Every output must hold its reset value of the port table from the second reset
cycle up to and including cycle 0, the last cycle before the edge at which
reset ends.

The ports are the full word of the build (``N_SYM``), and a test works on
the active word of the rate in force, 160 symbols of the full-size top in
R106 and 320 in R212 (32 and 64 of the 64-symbol top). The testbench packs
the active word into the lower part of ``i_adc_data`` and ``i_tx_data``. In
R106 it fills their upper half from a generator of its own, so the draws of a
test are those of the one-rate testbench (``NT_IDLE_FILL=zero`` drives
zeros instead), and it requires the upper half of ``o_dac_data`` and
``o_rx_data`` to be zero in every cycle. ``o_rate`` must show the rate in
force, R106 from reset. The model word is the active word of the rate, and a
lane model is made per rate (``new_lane``).

A ``CTRL.RATE`` write starts a rate change in the testbench as the section
Rate change of the Lane Interface Specification gives it: with s the cycle
after the access phase, ``o_tx_ready`` is low from s + 1 to s + 5, the rate
in force takes ``CTRL.RATE`` as it stands in s + 3 and shows on ``o_rate``
from s + 4, ``o_dac_data`` is zero and ``o_pready``, ``o_rx_valid`` and
``o_link_up`` are low in s + 4, and from s + 5 the model is a lane just
reset in the new rate with the live, committed and last-good sets of that
rate. An access phase in s + 4 waits one cycle. A commit with its access
phase from s to s + 3 is held and applied in s + 6 with the shadow bank of
that cycle, and a ``CTRL.RATE`` value left different from the new rate
starts the next change at once. A reset ends a change. The closed lane model
restarts in s + 5 the same way. The channel benches follow ``o_rate``: the
ADC model is made for the rate shown, on the channel of that rate, so the
interpolator code counts 64 steps per UI in R106 and 32 in R212. Every failure names the test, the seed, the cycle, the
expected value and the value seen, with the first mismatching word and symbol.
A cycle watchdog ends every test that runs past its budget.

While ``CTRL.SEQ_EN`` is clear the model also runs the slice adaptation with
the controls of the sequencer's idle state: the enable is
``CTRL.SLICE_ADAPT_EN`` from the cycle after its access phase, no hold, the
window exponent of the tracking gear of the profile selected by
``CTRL.PROFILE``, and the freeze bits of SLICE_CTRL. So ``o_rx_data`` is
compared through slice writes and slice steps alike, in the slice adaptation
tests as well. With ``CTRL.SEQ_EN`` set the model leaves the slices alone, and
the tests that run the sequencer do not compare ``o_rx_data``. The read-back
test also writes random CTRL values, which start the loops and the sequencer,
so it compares neither ``o_rx_data`` nor the loop outputs.

The reset set is the long-reach preset, which does not fit the loopback. A test
that checks the loopback stream against the sent bits, or runs the sequencer or
adaptation on it from the reset set, commits the loopback set of the Lane
Interface Specification (section Banks) right after reset, as a host does at
bring-up in loopback.

Tests
-----

The test modules are listed below.

.. table:: Top-level tests

   ==================  ========  =============================================================
   Module              Seeds     Content
   ==================  ========  =============================================================
   test_loopback       101, 102  host, PRBS-15 and PRBS-31 through loopback with precoding and
                                 polarity on and off, error-free against the sent bits, host
                                 gaps, random TX FIR taps and the DAC rails
   test_random_ffe     201-204   random ADC words through random committed sets at main-cursor
                                 positions 0 to 7 in DFE mode, levels in and out of order, then
                                 the same with a random h2, positive at even and negative at
                                 odd positions, and small taps of both signs on ADC words
                                 within +/-90, where all 16 seed pairs must be carried into
                                 some word of the model
   test_commit         301-305   commits at random cycles under loopback traffic with sets that
                                 decide differently, commits two cycles apart, two-tap sets on
                                 a FIR with two post-cursor taps (h2 of 0, 12 and 24 and a
                                 mirrored set), random sets with random h2 back to back with
                                 an H2-only SHADOW write between two commits and h1 and h2 at
                                 -512 and 511, and h2 moved by host commits while the lane
                                 adapts in tracking (section `Two-tap DFE tests`_)
   test_max_tap        401-406   h1 = 511 and -512 with precoding on and off, in loopback and on
                                 random words, and the rail case with the FFE output at +511
                                 after a +3 and at -512 after a 0 decision. Then h2 = 511 and
                                 -512 with h1 = 0, 511 and -512, in loopback (bursts end after
                                 a clean set) and on random words, with precoding on and off.
                                 Last, four commits whose first symbol meets a seed pair with
                                 F past the 12-bit range (F = 2,133, 2,136, -3,072 and 3,069,
                                 among them the case of DR-31), each after a clean set that
                                 left that pair, with the model's seed, y, decision and error
                                 of that symbol checked. The sequencer is off, and
                                 ``SEQ_STATUS.ROLLBACKS`` must read 0 at the end
   test_reset          501-503   seven resets at random cycles and of random length under
                                 traffic, an APB access in the first cycle after each (ID,
                                 SHADOW.DFE with h1 and with h2, CTRL read and write, LIVE.DFE,
                                 ADAPT_FREEZE with H2 opposite to its reset value), a reset in the
                                 cycle after a commit write, ports held in a long reset, and
                                 resets across an APB write or read (setup phase before the
                                 reset or in its first or last cycle, access phase dropped at
                                 the end of the reset or kept until it completes) with the five
                                 gated outputs low from the first reset cycle, ``o_prdata`` and
                                 ``o_pslverr`` at reset from the second, a kept access phase
                                 completing in the first cycle after reset with an error and
                                 no write, a setup in the last reset cycle completing normally,
                                 and the register read back after each
   test_latency        601       marker symbols at m = 0 and 7 in both modes and in DFE mode
                                 with h1 = h2 = 20, latency exactly as the receive latency
                                 table gives it from the depths of the model (``LAT_RXFE``,
                                 ``LAT_FFE``, ``LAT_DFE``, ``LAT_MLSE``, ``LAT_DEC``), within
                                 16 and 22 cycles, the same after three resets
   test_apb            701-708   reset values, RW read-back, RO writes, unmapped and unaligned
                                 accesses, every PSTRB pattern, W1C, CMD.CLR_CNT, COMMIT_DONE
                                 timing and ``o_irq``, and the bank register DFE: header fields,
                                 reset value in the four banks, every PSTRB pattern on
                                 SHADOW.DFE, h1 and h2 at -512 and 511 read back from SHADOW,
                                 LIVE, COMMITTED and LASTGOOD, a random set in all four banks,
                                 ``ADAPT_FREEZE.H2`` alone and through byte lane 3
   test_mlse           801-841   MLSE mode through loopback and on random words with precoding on
                                 and off, commits under traffic, mode switches both ways with the
                                 exact seam, and with the loops off an MLSE set with h2 = 8 held
                                 in DFE mode (no seam, LIVE in DFE and COMMITTED in MLSE mode),
                                 then the exact seams of an MLSE set with h2 = 0 and of a DFE
                                 set with h2 = 8
   ==================  ========  =============================================================

Results
-------

Unless a table names another run, the results of this plan are those of one
``bash .ci/run`` of a clean clone of f255035, whose RTL and tests differ from
the present ones only in comments. That run took every case of the modules
above on the 64-symbol top, except ``test_latency`` and
``test_apb::test_apb_int_status``, which ran on the full-size top. Cycles and
seconds are those that ``dv/run.py`` reports from the results file of a case,
that is, simulated cycles and wall time on a machine shared with two layouts
and other simulations. Every case of the modules above passed, as listed
below.

.. table:: Top-level results (f255035)

   ==================  =====  ===========  ======  ==============================================
   Module              Cases  Build        Result  Figures
   ==================  =====  ===========  ======  ==============================================
   test_loopback       2      64           pass    --
   test_random_ffe     4      64           pass    --
   test_commit         4      64           pass    ``test_commit_h2_adapting`` in section
                                                   `Two-tap DFE tests`_
   test_max_tap        6      64           pass    --
   test_reset          3      64           pass    --
   test_latency        1      full-size    pass    worst symbol 15 cycles in DFE mode and 21 in
                                                   MLSE mode, the same after three resets
   test_apb            8      64, one      pass    --
                              full-size
   test_mlse           5      64           pass    --
   ==================  =====  ===========  ======  ==============================================

The maximum-tap and random-set cases were also run on the one-tap RTL of
release 1.0 (159ab63), on its full-size top with ``python3 dv/run.py top -k
<module> -j 2``. Both runs are compared below.

.. table:: Results of the maximum-tap and random-set cases

   ================================  ========  ======  =============
   Test                              f255035   Cycles  One-tap RTL
                                                       (159ab63)
   ================================  ========  ======  =============
   test_max_tap_loopback             pass      342     pass
   test_max_tap_random               pass      710     pass
   test_max_tap_rails                pass      132     pass
   test_max_tap_h2_loopback          pass      904     fail
   test_max_tap_h2_random            pass      1,828   fail
   test_max_tap_wide_feedback        pass      492     pass
   test_random_ffe_dfe               pass      844     pass
   test_random_ffe_small_signals     pass      324     pass
   test_random_ffe_h2                pass      848     fail
   test_random_ffe_h2_seed_pairs     pass      642     fail
   ================================  ========  ======  =============

On the one-tap RTL the h2 cases fail at the first word after the commit of a
set with h2 not zero, because that lane ignores h2.
``test_max_tap_wide_feedback`` passes there too, because with h1 at its limit
the decisions alternate between the outer levels whatever h2 is. A lane that
wrapped F to 12 bits would decide 3 instead of 0 (or 0 instead of 3) on the
first symbol of each of its four cases, which the case would report. This
was worked out on the model and not run against a faulty RTL. A lane that
saturates F decides as the exact one, and its wrong errors are not visible at
the ports of ``nt_top``, so that fault is left to the unit testbench of
``nt_lbdfe`` and the model checks.

Loop and monitor tests
======================

The loop and monitor tests drive the PRBS checker, the sequencer and the slice
registers of ``nt_top`` through the register map. They use the shared
testbench with a loop extension that records every APB transfer and can drive
the ADC port with the lane model's own DAC word times two. That word is the
near-end loopback word, so with ``CTRL.LOOPBACK`` clear the receive path sees
the loopback stream, and chosen symbols can be moved to other levels to plant
errors of a known number of bits.

PRBS checker model
------------------

``nt_ref_mon`` implements the PRBS checker rules of the Lane Interface
Specification (section Monitors) word by word. It is replayed after a run over
the model's host words, with the checker controls taken from the recorded
register writes. A write of CTRL or CHK_CTRL acts from the cycle after its
access phase, and ``CMD.CHK_RESEED``, ``CMD.CLR_CNT`` and the write-one-to-clear
of ``INT_STATUS.CHK_LOL`` act in their access phase. Every checker read is then
compared with the model at the cycle of its setup phase. A read sees the lock
and the loss-of-lock event of the words up to the cycle before its setup phase
and the counts of the words up to three cycles before it. A word is taken to be
presented to the checker in the cycle in which it is on ``o_rx_data``.

Tests
-----

The loop and monitor test modules are listed below.

.. table:: Loop and monitor tests

   ===================  ========  =============================================================
   Module               Seeds     Content
   ===================  ========  =============================================================
   test_prbs_checker    211, 212  PRBS-15 and PRBS-31 in loopback, lock polled in both cycle
                                  parities after an enable and a reseed, planted errors of 1 to
                                  4 symbols per word counted against the planted bit count,
                                  errors in the words either side of ``CMD.CLR_CNT``, five
                                  erroneous words across a window boundary in both alignments,
                                  twelve erroneous words for a loss of lock and the relock,
                                  ``INT_STATUS.CHK_LOL`` set and cleared, errors in the seeding
                                  bits while unlocked, limit 15, the other pattern, disable
   test_seq             307-314   ``CMD.SEQ_RESTART`` in STAGE0 with reads through RESET,
                                  registers and the shadow, committed and last-good banks
                                  unchanged, a host commit after a promotion followed by a loss
                                  of signal and rollback, and a timeout in each of SIGDET, LOS,
                                  VGA, CDR, STAGE0 and STAGE1 timed against its profile field.
                                  Then, probing the command and bank nets of ``nt_top``: signal
                                  loss soon after each tracking entry with every rollback
                                  checked against the streak rule (one settled run, then
                                  ``SEQ_CTRL.MAX_ROLLBACK`` + 1 losses, the last a fallback), a
                                  restart in each state from VGA to TRACK and a reset in STAGE1,
                                  faults inside the clean period and just before a capture, and
                                  after a promotion a forced divergence (levels 1 and 2 stepped
                                  together through ``u_adapt.step_up`` and ``step_down``) in
                                  STAGE0 and in STAGE1 and a signal loss in STAGE1, each restore
                                  checked against the restore merge of the model and the
                                  ``SEQ_STATUS`` counts. Last, the guard's level test alone
                                  (``GUARD.MIN_SPACING`` raised above the level spacing between
                                  two MSE window ends, restore within 16 cycles) and its clamp
                                  test alone (``GUARD.MSE_LIMIT`` set so that every window MSE
                                  lies above half of it and none above it, a forced to 255 in
                                  DFE mode, restore exactly two cycles after the first window
                                  end that finds a at 255)
   test_slice           401, 402  random SLICE offsets and gains with every strobe pattern under
                                  random traffic, host bits bit-exact against the model and
                                  SLICE and SLICE_LG read back, then slice adaptation with slice
                                  5 stuck at -3 and a SLICE write read back in the next cycle at
                                  every window phase
   test_slice_fields    441       slice 2 offset walking up one code per 16-cycle window under a
                                  DC of +3 LSB, gain-only SLICE writes (PSTRB 0b1100) in every
                                  other cycle for three windows, twice with the two cycle
                                  parities. Each pass must read back the written gain and show
                                  three offset steps (one either way for the window phase)
   test_slice_traffic   451, 452  random SLICE writes under traffic on a committed random set,
                                  words of a per-slice offset and gain mismatch, every PSTRB
                                  pattern including none, values outside the clamps, single and
                                  back to back. First with 16-word slice windows running and
                                  both SLICE_CTRL freeze bits set, then with the adaptation off
                                  and on again. Then with the steps and re-centering running,
                                  40 writes placed on the step, mean or re-centering cycle that
                                  the model predicts, and rounds with only the offsets, only the
                                  gains and nothing frozen. Every host word and every SLICE
                                  read is compared with the model, at least 1,500 host words
                                  after the first write, and the model must have stepped at
                                  least 40 windows and re-centered 20
   test_slice_recenter  461-464   16-word slice windows on the traffic of test_slice_traffic,
                                  with each request placed by the step cycle s of a window that
                                  the model predicts, in every cycle from s - 1 to s + 3 (step
                                  s, mean s + 1, re-centering s + 2). Three SLICE writes in each
                                  of these cycles, after a gain written to a clamp at s - 4 so
                                  that the shift is not zero. Two forced captures (each followed
                                  by a promote and a SLICE_LG read), restores and fallbacks in
                                  each cycle, also applied to the model's slice controls, with
                                  the copy that a restore or fallback loads apart from the live
                                  one. GAIN_FREEZE, OFFSET_FREEZE and a low
                                  ``CTRL.SLICE_ADAPT_EN`` for two cycles, starting in each
                                  cycle from s to s + 4, three times each. Last, slice 11 held
                                  at code 5 with its gain at the upper clamp, slices 20 and 27
                                  written above and below the clamps, and timed writes of
                                  clamp values. Every host word and the 32 SLICE reads after
                                  each request are compared with the model. Each case requires
                                  its requests to meet re-centerings as the model predicts, and
                                  the clamp case at least 10 re-centerings with the stuck slice
                                  held at 576 against a negative shift
   test_slice_offset    431       slice adaptation with the gains frozen on words with a DC of
                                  +3, -2 and +1.5 LSB on slices 2, 7 and 20. The offset of
                                  slice 2 must climb one code per window, every offset must
                                  settle within one code of four times the DC of its slice
                                  (0 for the others) with every gain at 512, and with the DC of
                                  slice 2 removed its offset must step back one code per window
   test_sigdet          1901 to   signal detect with the reset ``SIGDET.WIN`` of 4, windows of
                        1904      256 words from the first valid word, sums exactly at, just
                                  under and just over the set and clear thresholds, then WIN 0
                                  and 1 with their own thresholds, hysteresis and LOS, the flag
                                  read within the latency that the specification allows.
                                  ``ADC_SAT_CNT`` counted exactly over bursts of rail samples,
                                  ``INT_STATUS.ADC_SAT`` set, and ``CMD.CLR_CNT``
   ===================  ========  =============================================================

Limits of the loop and monitor tests
------------------------------------

The specification gives no tolerance for the slice gains under a stuck slice.
The test requires every healthy gain within 26 codes (5 %) of 512 and the mean
of the 32 gains within one code of 512, which follows from the removal of the
mean deviation after every gain update. It also requires the stuck slice to
have moved, so that a slice adaptation that never runs cannot pass.

A SEQ_STATUS read is taken to show the sequencer state of the cycle
of its setup phase.

Each sequencer dwell is checked between the two polls that bracket its start
and its end. A timeout must fall exactly at the profile field times 256
cycles, and a dwell that ends another way must not be longer.

Results
-------

Every case of these modules passed in the run of f255035, as listed below.

.. table:: Loop and monitor results (f255035)

   ===================  =====  ===========  ======  ==========================================
   Module               Cases  Build        Result  Figures
   ===================  =====  ===========  ======  ==========================================
   test_prbs_checker    2      full-size    pass    --
   test_seq             8      64, one      pass    level test of the guard restoring 4 cycles
                               full-size            after the ``GUARD`` write, four restores
                                                    and then the fallback of the streak rule
   test_slice           2      full-size    pass    stuck slice at gain 576 and offset -12 in
                               and 64               its four reads from cycle 1,567 on
   test_slice_fields    1      full-size    pass    offset 0 to 3 and 4 to 7 under the
                                                    gain-only writes
   test_slice_offset    1      full-size    pass    offsets 12, -8 and 6 on slices 2, 7 and
                                                    20, every other offset 0
   test_sigdet          4      full-size    pass    --
   test_slice_traffic   2      64           pass    1,721 host words, 109 windows, 92
                                                    re-centerings and 70 timed writes running,
                                                    1,576 host words in 92 windows frozen
   test_slice_recenter  4      64           pass    176 re-centerings in the clamp case, 33 of
                                                    them with the stuck slice at 576 and a
                                                    negative shift
   ===================  =====  ===========  ======  ==========================================

Adaptation and fault tests
==========================

These tests drive the lane through an external loopback. The ADC word is the
model's DAC word times two, with Gaussian noise from a seeded generator where
stated, rounded and clipped to the ADC range. Because the testbench does not
move the sampling phase with ``o_pi_code``, the sequencer tests use a channel
without ISI, so that the Mueller-Muller votes balance and the CDR can lock.
The adaptation tests run with the sequencer disabled and ``CTRL.ADAPT_EN``
set, so the stage is 2 and the CDR loop is open.

.. table:: Adaptation and fault tests

   ============================  =====  ==============================================================
   Test                          Seed   Stimulus and checks
   ============================  =====  ==============================================================
   test_adapt_converge_m0        811    DFE mode, m = 0, TX FIR (-1, 14, 3, 1), noise 2 LSB, committed
                                        set drawn from the seed with c(m) = 160, every other tap in
                                        -8 .. 8, h1 in 0 .. 32, a in 0 .. 64 and levels (-L, -L/3, L/3,
                                        L) with L in 360 .. 460, h2 adapting, 3,000 cycles of
                                        adaptation, then three 256-cycle MSE windows against the limit
                                        below and a 300-cycle PRBS-31 checker window with no bit error
   test_adapt_converge_m3        812    as above at m = 3. The DFE span rule fixes no split on this
                                        channel (section `Limits of the adaptation and fault tests`_), so
                                        the MSE is judged and not h1 against the MMSE first
                                        post-cursor
   test_adapt_converge_m7        816    as above at m = 7
   test_adapt_converge_mlse_m0   817    as above in MLSE mode at m = 0
   test_adapt_converge_mlse      813    as above at m = 3 in MLSE mode, also a (active) and h1
                                        (inactive)
   test_adapt_guard_acquire      815    DFE mode, m = 3, committed set drawn as above but with levels
                                        (-330, -110, 110, 330), ``GUARD.MSE_LIMIT`` at twice the limit
                                        below for the nominal level unit. Over 3,000 cycles of
                                        acquisition ``STATUS.DIVERGED`` is polled and must stay low, an
                                        MSE reading must lie above ``GUARD.MSE_LIMIT`` and the last one
                                        at or below it. The signal is then cut to a quarter, and
                                        ``STATUS.DIVERGED`` must rise within four MSE windows
   test_adapt_commit_visit       818    DFE mode, m = 3, ``ADAPT_CTRL.VGA_TARGET`` 255 and the VGA code
                                        adapting with h2 frozen, so that every window
                                        visit carries a VGA step. Pairs
                                        of commits 30 to 51 cycles apart put the second commit in every
                                        cycle of the visit of the window that follows the first.
                                        ``o_vga_code`` must show the committed code 32 from 3 to 32
                                        cycles after the second commit
   test_adapt_max_tap_guard      814    committed h1 = 511 with ``ADAPT_FREEZE.H1`` set, no adaptation
                                        window closing, ``GUARD.MSE_LIMIT`` placed between the measured
                                        MSE and twice it, so that only the clamp test is armed. For
                                        eight MSE windows ``STATUS.DIVERGED`` stays low and no
                                        divergence or rollback is recorded. With ``ADAPT_FREEZE.H1``
                                        then cleared the flag must rise within three windows
   test_adapt_h2_echo            831    the channel model with an echo of 0.25 two UI behind the
                                        direct path and 0.042 TX units RMS of noise, sampled at the
                                        phase of the accuracy operating point of the DFE mode. The
                                        reset set with the FFE taps and the VGA code frozen and
                                        ``ADAPT_FREEZE.H2`` cleared, manual
                                        adaptation with 64-word windows for 5,000 cycles, and the
                                        closed-lane model following every cycle. h1 and h2 must lie
                                        within 0.02 level units plus one LSB of the first and second
                                        post-cursors of the FFE output on that channel
   test_adapt_h2_converge_mlse   832    MLSE mode, m = 3, TX FIR (-1, 13, 3, 3), noise 2 LSB, set drawn
                                        as for the convergence tests with c(m+2) = 0 frozen and h2 = 0,
                                        ``ADAPT_FREEZE.H2`` cleared, 3,000 cycles. h1 and h2, both
                                        inactive taps, must lie within 0.02 level units of the first
                                        and second post-cursors of the live taps
   test_adapt_h2_clamps          833    steps of h2 forced on the live bank (section Test access of
                                        the specification) with ``ADAPT_FREEZE.H2`` cleared, from
                                        committed values 509 and -511, three
                                        toward the clamp and one back. LIVE h2 must read 510, 511,
                                        511, 510 and -512, -512, -512, -511, with every other LIVE
                                        field as committed
   test_adapt_h2_max_guard       834    as ``test_adapt_max_tap_guard`` with a committed h2 = 511 and
                                        ``ADAPT_FREEZE.H2``, then with ``ADAPT_FREEZE.H2`` cleared
   test_adapt_h2_min_guard       835    as above with h2 = -512
   test_adapt_gear_window        1901   only the VGA code free, ``VGA_TARGET`` 255, so every window
                                        steps it. With (``WIN``, ``TRK_WIN``) = (0, 2), (1, 0) and
                                        (0, 3) in stage 2 the five gaps between VGA steps must each be
                                        2^(min(``WIN`` + ``TRK_WIN``, 15) + 4) cycles
   test_adapt_gear_vga_zone      1902   as above with ``WIN`` 0 and ``TRK_DZ`` 1. ``DEAD_ZONE`` 16 gives
                                        no VGA step in 12 windows, because the VGA keeps ``DEAD_ZONE``,
                                        and ``DEAD_ZONE`` 15 gives three steps in six windows
   test_adapt_main_en_anchor     1903   DFE mode, m = 3, TX FIR and noise as above, ``MAIN_EN`` set,
                                        c(m) = 144 and levels (-430, -143, 143, 430) committed, h2
                                        adapting, 3,000 cycles of adaptation: L(3) unchanged, c(m) above
                                        144 and three 256-cycle MSE windows within the limit below
   test_adapt_gear_slice_window  1904   manual slice adaptation with the gains frozen, ``SLICE_WIN`` 0
                                        and ``TRK_SLICE`` 2 in the normal profile, slice 2 carrying a
                                        DC of +3 LSB. At least five gaps between its offset steps must
                                        each be 2^(min(``SLICE_WIN`` + ``TRK_SLICE``, 15) + 4) cycles
                                        within the period of the SLICE reads
   test_fault_before_capture     907    on the channel, section `Fault recovery tests`_
   test_fault_campaign           908    three injections in seeded random order, each 2,000 cycles: no
                                        signal, one slice stuck at a random code, and the signal cut
                                        to a quarter. Each must be followed by TRACK and a 256-cycle
                                        error-free checker window within 30,000 cycles of its start
   ============================  =====  ==============================================================

Limits of the adaptation and fault tests
----------------------------------------

The MSE limit is derived from the double-precision MMSE solution of the
FFE and one-tap DFE for the same channel and noise (the noise autocorrelation
includes 1/12 LSB squared of ADC rounding). Its unbiased error, in level units,
is scaled by the lane's own level unit (L(3) - L(0)) / 6 from the LIVE bank.
The limit is that value raised by 1.5 dB, for sign-sign misadjustment and the
dead zone, plus 1/12 LSB squared of output rounding and the rounding of all 24
taps to their codes (24 E[x^2] (4/128)^2 / 12). Every one of the three MSE
windows must be at or below it.

The h2 cases judge the taps against the post-cursors of the FFE output that
the live taps leave, because c(m+2) and h2 share the second post-cursor. On
the echo channel the FFE is frozen so that the reflection reaches h2, and in
MLSE mode only c(m+2) is frozen. The extra LSB of the echo case covers the
rounding of the taps in force. h2 is not checked in MLSE mode on the echo
channel, because the tentative one-tap decisions leave the second post-cursor
in the error and bias both inactive taps (the loop model settles at h2 = 11
against a post-cursor of 19).

In every convergence test h1 and a must lie within 0.02 level units of the
first post-cursor of the FFE output formed by the live taps on the test
channel, sum over k of c(k) r(m - k + 1) / 32 with r the looped-back response
in ADC LSB per level unit (h1 in FFE output LSB, a times 256 over the level
unit). In MLSE mode at m = 3 they must also lie within 0.02 level units of
the first post-cursor of the MMSE solution. The DFE cases judge the MSE and
not the split. The DFE span rule fixes the split only through T = c(m + 3),
which it holds at zero, and on this channel c(m) is the largest tap, so T
lies on a third post-cursor that the channel does not have and the receiver
solved with T = 0 is the MMSE receiver itself. Neither h1 nor h2 is fixed by
the rule there. A residual post-cursor of
0.02 level units adds 5 x 0.02^2 of a level unit squared to the MSE, which is
inside the 1.5 dB margin at this noise.

``test_fault_campaign`` has three injections on the external loopback. The
twenty of the requirements run on the channel (section `Fault recovery
tests`_). The recovery bound is the 30,000 cycles of the requirements, counted
here from the start of the injection.

Results
-------

The results of the run of f255035 are listed below. The MSE figures are the
three window MSE values against the limit of section `Limits of the
adaptation and fault tests`_, in FFE output LSB squared.

.. table:: Adaptation and fault results (f255035)

   ============================  =========  ======  ======  ==========================================
   Test                          Build      Result  Cycles  Figures
   ============================  =========  ======  ======  ==========================================
   test_adapt_converge_m0        full-size  pass    4,218   MSE 586, 591 and 595 against 814.4
   test_adapt_converge_m3        full-size  pass    4,222   MSE 129, 128 and 131 against 151.1
   test_adapt_converge_m7        full-size  pass    4,222   MSE 115, 120 and 119 against 154.9
   test_adapt_converge_mlse_m0   full-size  pass    4,218   MSE 579, 575 and 584 against 835.9
   test_adapt_converge_mlse      full-size  fail    3,916   MSE 111, 111 and 109 against 154.9, a
                                                            30 against 35.4 +/- 5.1
   test_adapt_guard_acquire      full-size  pass    3,866   MSE from 9,403 down to 104 in
                                                            acquisition against a limit of 296 with
                                                            the guard quiet, flag 280 cycles after
                                                            the cut
   test_adapt_commit_visit       64         pass    3,279   --
   test_adapt_max_tap_guard      64         pass    2,272   --
   test_adapt_h2_echo            full-size  pass    5,076   cursors of the frozen FFE 76.5, 51.6 and
                                                            19.4, live h1 52 and h2 19, MSE 1,198
   test_adapt_h2_converge_mlse   full-size  pass    3,142   post-cursors of the live taps 0.4 and
                                                            22.0, live h1 1 and h2 21
   test_adapt_h2_clamps          64         pass    288     LIVE h2 as listed above
   test_adapt_h2_max_guard       64         pass    2,270   --
   test_adapt_h2_min_guard       64         pass    2,270   --
   test_adapt_gear_window        64         pass    1,476   --
   test_adapt_gear_vga_zone      64         pass    332     --
   test_adapt_main_en_anchor     full-size  pass    3,918   --
   test_adapt_gear_slice_window  full-size  pass    520     --
   test_fault_campaign           64         pass    10,114  error-free windows 2,001, 2,349 and 2,527
                                                            cycles after the start of the stuck
                                                            slice, the signal loss and the cut
   ============================  =========  ======  ======  ==========================================

``test_adapt_converge_mlse`` fails its check of a against the first
post-cursor of the MMSE solution, which it passed on the one-tap RTL of
release 1.0. Its MSE and its check against the post-cursor of the live taps
pass. h2 is a coefficient of the set in MLSE mode too, so its steps restart
the windows and move the path of the other loops, and the check depends on
the split of the first post-cursor between c(m+1) and a. The result of
``test_fault_before_capture`` is in section `Fault recovery tests`_.

Closed-loop and accuracy tests
==============================

These tests close the lane on the testbench models of the Channel and Receiver
Models document. In every cycle the testbench reads ``o_pi_code``,
``o_vga_code`` and ``o_ctle_code``, steps the ADC model with them and presents
the returned word on ``i_adc_data``. The far-end transmitter sends PRBS-31
without precoding through the 25 dB channel.

The cold-start, bring-up, tracking, link-slip and fault campaign tests run the
closed lane model beside the lane. In every cycle the model takes the ADC word
and the APB transfer of the cycle, and every host word (``o_rx_valid`` and
``o_rx_data``), ``o_pi_code``, ``o_vga_code``, ``o_ctle_code`` and ``o_link_up``
is compared with it. A mismatch fails the test with the cycle, the word and the
symbol, and the message holds the model's last sequencer changes beside the
polled state of the lane. The ADC model samples with the codes that the lane
drove, because they close the physical loop, and the model's own codes are
compared with them in the same cycle. The clock recovery, accuracy and wrap
tests judge the lane by its host bits alone.

Host words are compared symbol by symbol with the far-end stream. The first
checked word is aligned by a search within 2,048 symbols of its expected
position and must match with at most 40 symbol errors. A later word with more
than 40 errors is searched again within 128 symbols, and a new offset found
there is counted as a cycle slip. The helpers are in ``nt_tb_channel.py``.

Clock recovery tests
--------------------

Each clock recovery test commits the quantized DFE set of the accuracy
operating point (CTLE code 8, VGA code 32, m = 1), sets ``CDR_LOCK1.WIN`` to 2
(64-cycle windows), selects the fast-acquire profile at its reset gains and
sets ``CTRL.CDR_EN`` with the sequencer off. The noise is 0.02 TX units RMS,
well below the accuracy operating point, so a locked lane must be error-free.
The ADC phase is chosen so that code 0 starts 16 PI steps from the optimum
phase of the double-precision receiver, and 32 steps in the wrap test.

The lock budget is 17,952 cycles from the cycle in which ``CTRL.CDR_EN`` takes
effect. The cold-start use case allows 20,000 cycles for lock and MSE settling,
and settling needs two closed MSE windows of 1,024 cycles at the reset
``MON_CTRL.MSE_WIN`` after lock. Lock is read from ``CDR_STATUS``, polled in
every other cycle. After the first read with lock set, 1,000 further cycles
of host words are checked, and the following must hold:

- the sampling phase relative to the far-end symbols stays within 32 PI steps
  of its value at lock;
- the first host word aligns and every later word keeps that alignment;
- no PRBS symbol error;
- the lock flag stays set in every poll;
- with a clock offset, no PI step against the drift and at least one wrap of
  the code between 127 and 0.

The clock recovery test cases are listed below.

.. table:: Clock recovery tests (``test_cdr_loop``, seeds 811 to 818)

   ==========================  =========  ===========  =================================
   Test                        Offset     Start error  Expected outcome
   ==========================  =========  ===========  =================================
   test_lock_0ppm              0          16           pass
   test_lock_plus_50ppm        +50 ppm    16           pass
   test_lock_minus_50ppm       -50 ppm    16           pass
   test_lock_plus_90ppm        +90 ppm    16           pass
   test_lock_minus_90ppm       -90 ppm    16           pass
   test_wrap_start_90ppm       +90 ppm    32           pass, across the 127 to 0 wrap
   test_lock_plus_200ppm       +200 ppm   16           fail (one-step limit, 97.7 ppm)
   test_lock_minus_200ppm      -200 ppm   16           fail (one-step limit, 97.7 ppm)
   ==========================  =========  ===========  =================================

The offset sweep is the pair of modules ``test_cdr_sweep_plus`` and
``test_cdr_sweep_minus`` (seed 851 plus the offset), run by ``make cdr-sweep``
outside CI in about seven minutes with two jobs. Each runs 20, 40, 60, 80, 90,
95, 97, 100 and 120 ppm at its sign with the reset lock window of 256 cycles
and 300 checked words. An offset is held when lock is reported within the
budget and the checks above pass. The figure test of each sign records the
largest offset held, and ``make cdr-sweep`` prints both. It fails if an offset
below the largest held, or any offset up to 90 ppm, is not held.

The unit testbench of ``nt_cdr`` (``dv/tests/unit/cdr``) checks every output in
every cycle against a cycle model built from ``nt_ref_cdr``. Its clock recovery
cases are listed below. The word votes are built symbol by symbol, and a slip
is a sequence of word votes that follows a coarse S-curve of the reference
channel (+40 early of the lock point, -50 late of it and -10 across half a UI).

.. table:: Clock recovery cases of the unit testbench (``test_cdr``, seeds 3108 to 3117)

   ============================  ==============================================================
   Test                          Case
   ============================  ==============================================================
   test_slipping_loop            slips each way at 0.2 to 1.5 steps a cycle step the
                                 integrator against the slip only, and none with ``FD_STEP`` 0
                                 or the track gains
   test_acquisition_handover     slip steps while acquiring, then lock with no step and no
                                 jump of phase or integrator, then a slip while locked takes
                                 no step until lock is lost, at both signs
   test_false_lock               a slip of one UI in 64 cycles sums to about zero over a
                                 window but never locks, with 16- and 64-cycle windows
   test_integrator_200ppm        the four words of the specification bring ``o_integ``
                                 (``CDR_INTEG``) to -34,359,738 and +34,359,738
   test_random_slips             random slips, gains, holds, gaps, track changes and
                                 detector fields, with steps dropped in the clamp
   test_eye_lock_and_loss        an open eye locks, a wide share of about 1/2 clears lock with
                                 a pulse and keeps the loop flag, 1/5 neither sets nor clears,
                                 a saturated share and ``CDR_EYE.THR`` 0 lock
   test_closed_eye_never_locks   balanced votes with 45 % wide errors at the track gains set
                                 the loop flag and never lock over 40 windows
   test_slip_closes_eye          a locked loop slipping one UI in 512 cycles, with balance
                                 and movement unable to unlock, loses lock once by the eye
   test_random_eye               open and closed spells with random eye thresholds, lock and
                                 unlock shares and windows, at least 5 locks and 3 losses
   test_lane_reset_keeps_phase   lane resets with the code away from 0 and a clamped step in
                                 the update stage (R106 to R212, a restart in R212, back to
                                 R106, two in a row): ``o_pi_code`` the same in the lane reset
                                 cycle and the cycle after it, the integrator, its copies and
                                 the lock cleared, and the loop running on in the new rate
   ============================  ==============================================================

Accuracy test
-------------

``test_ser`` runs the use-case accuracy target. The quantized set of each case
is committed, the CDR is off and the ADC phase is fixed at the optimum of the
double-precision receiver (PI code 38), so ``o_pi_code`` must stay at 0. After
48 settling cycles, 2,000,000 host symbols are compared with the far-end
stream. The double-precision receiver with the lane's tap counts decodes the
same ADC samples, and its errors are counted over the same far-end symbols.
The hardware SER must be at most 1.2 times the model SER, and a model count of
zero fails the test. The cases are listed below, with the operating points of
the Channel and Receiver Models document.

.. table:: Accuracy cases (``test_ser``)

   ====================  ====  =====  ===============  ==========================================
   Test                  Seed  Mode   Channel, noise   Committed set and reference receiver
   ====================  ====  =====  ===============  ==========================================
   test_ser_dfe          907   DFE    25 dB, 0.045     two-tap set, 24 FFE and two DFE taps
   test_ser_dfe_one_tap  907   DFE    25 dB, 0.042     set with h2 = 0, 24 FFE taps and one DFE
                                                       tap
   test_ser_mlse         908   MLSE   25 dB, 0.0485    MLSE set, 24 FFE taps and the 1+aD Viterbi
                                                       detector
   test_ser_echo_dfe     910   DFE    echo, 0.040      two-tap set, 24 FFE and two DFE taps
   ====================  ====  =====  ===============  ==========================================

On the echo channel the hardware must also make fewer errors than the
one-tap double-precision receiver, solved for 24 FFE taps and one DFE tap at
the same sampling phase and run on the same samples. This shows that the
second tap does work that the FFE cannot do at the same cost.

Results
-------

The results below are those of the run of f255035, which took
``test_lock_0ppm`` on the 64-symbol top and the other clock recovery and
accuracy cases on the full-size top. The lock cycle is counted from
``CTRL.CDR_EN``.

.. table:: Clock recovery results (``test_cdr_loop``, f255035)

   ==========================  ======  ==========  ============  ====================================
   Test                        Result  Lock cycle  Integrator    Failure case
   ==========================  ======  ==========  ============  ====================================
   test_lock_0ppm              pass    962         314,944       --
   test_lock_plus_50ppm        pass    1,218       -8,534,400    --
   test_lock_minus_50ppm       pass    1,538       8,586,240     --
   test_lock_plus_90ppm        pass    2,434       -15,491,072   --
   test_lock_minus_90ppm       pass    1,474       15,456,576    --
   test_wrap_start_90ppm       pass    2,434       -15,455,040   --
   test_lock_plus_200ppm       fail    none        -19,556,736   no lock, one-step limit
   test_lock_minus_200ppm      fail    none        18,981,696    no lock, one-step limit
   ==========================  ======  ==========  ============  ====================================

Every passing run checked 1,001 words without a symbol error, slip or PI step
against the drift. The phase stayed within 1.12 PI steps of its value at lock
on the full-size top and within 2.0 steps at 0 ppm on the 64-symbol top.
Lock cycles move by a few hundred cycles between builds of the same design,
because the register start values drawn by the simulator change the first
words. At +/-200 ppm the integrator is read at the end of the budget, held
near one step by the clamp.

``make cdr-sweep`` runs outside CI and was not part of that run. Its last run,
on 7db54ca with the lock detector requiring an open eye, held +90 ppm and
-95 ppm as the largest offsets. On 45729cb, before lock required an open eye,
it held +95 ppm and -95 ppm, with lock cycles at +/-20, 40, 60, 80, 90 and
95 ppm of 2,306, 2,050, 2,562, 3,586, 2,818 and 7,682 at the positive sign
and 1,282, 2,306, 2,306, 2,562, 3,330 and 5,890 at the negative sign. In both
runs no lock was reported within the budget from 97 ppm on, because the
one-step limit of 97.7 ppm leaves no margin for the proportional path.

The unit testbench of ``nt_cdr`` ran 33 cases in the run of f255035: every
case of the table above in R106 and, except ``test_lane_reset_keeps_phase``,
in R212, and the clamp, code wrap, hold, random word, reset and snapshot
cases in both rates. 31 passed, among them ``test_lane_reset_keeps_phase``.
``test_acquisition_handover_r212`` and ``test_random_slips_r212`` failed, as
the known issues of the Nitre-DSP README list.

In the run of f255035 every ``test_ser`` case passed on the full-size top,
and in every case the host words equal those of the lane model over the whole
run.

.. table:: Accuracy results (``test_ser``, f255035)

   ====================  ======  ============  ============  =====  =============  ========
   Test                  Result  Lane errors   Model errors  Ratio  One-tap model  Seconds
   ====================  ======  ============  ============  =====  =============  ========
   test_ser_dfe          pass    251           215           1.167  --             41
   test_ser_dfe_one_tap  pass    212           194           1.093  --             38
   test_ser_mlse         pass    280           236           1.186  --             53
   test_ser_echo_dfe     pass    219           189           1.159  1,010          34
   ====================  ======  ============  ============  =====  =============  ========

The margin of test_ser_dfe to the limit is small. Over 40,000,000 symbols
``make sweep`` puts the fixed-point lane model at 1.088 times the two-tap
double-precision receiver (1.063 and 1.115 on its two seeds), measured on
1a98d31 outside CI. The 2,000,000 symbols of one test case spread more
widely, because the error bursts of a DFE make the counts of the two
receivers differ by more than their Poisson spread. On the one-tap RTL of
release 1.0, test_ser_dfe_one_tap and test_ser_mlse pass, and test_ser_dfe
and test_ser_echo_dfe fail at their first host word, which has more than 40
symbol errors because that lane ignores h2. The full-size top simulated 350
to 449 cycles per second in these cases with the channel models in the loop.

Cold start and tracking tests
=============================

These tests start the lane from reset on the closed-loop testbench of the
previous section and let the sequencer bring it up alone. The ADC start phase
is drawn from the test's seed. The reference channel belongs to the
long-reach class, so the testbench makes only the bring-up write of that class
(Lane Interface Specification, section Bring-up): one CTRL write with
``PROFILE`` set to the fast-acquire profile, ``SEQ_EN`` set, and ``CHK_EN`` and
``CHK_PAT`` set for the PRBS-31 checker, which only observes the lane. Every
other register, and the coefficient banks, keep their reset values. The
helpers are in ``nt_tb_channel.py``.

Observation
-----------

The testbench reads STATUS, MSE, INT_STATUS, SEQ_STATUS and CHK_ERR_BITS round
robin, with STATUS in every other read, so STATUS is read every 4 cycles and
each of the others every 16. In every cycle it also checks that ``o_pi_code``
moved by -1, 0 or +1 modulo 128, records ``o_link_up``, and records the
sampling instant of the ADC word against the far-end symbol grid (the sampling
phase, in PI steps). Cycles are counted from the end of reset.

The lock cycle is the setup cycle of the first STATUS read of the last unbroken
run of reads with ``CDR_LOCK`` set, so a lock that is lost later does not
count. The link-up cycle is the first cycle with ``o_link_up`` high. The
checked span starts 64 cycles after link-up. At its start the testbench clears
``INT_STATUS.CHK_LOL`` and reads CHK_ERR_BITS, and from then on it compares
every host word with the far-end stream as in the previous section.

MSE settling
------------

The MSE windows are those of the reset ``MON_CTRL.MSE_WIN`` (1,024 cycles). A
cold-start run lasts 41 windows (41,984 cycles), more than twice the 20,000
cycles of the cold-start budget. The final value is the mean of the last eight
windows of the run. A window is in band when its MSE is within 0.5 dB of the
final value. The settle cycle is the first cycle from which the MSE register
shows only in-band windows, that is, the cycle in which the first window of
the in-band tail of the run is reported. The first window is taken as reported
at the first MSE read that is not zero, and each later one a whole number of
window periods after it, so a settle cycle is late by at most one MSE read
period (16 cycles).

Double-precision receiver on the lane's samples
-----------------------------------------------

Where a test compares the lane's SER with the double-precision receiver, the
ADC words of the counted span and 64 words before it are kept. The receiver of
the Channel and Receiver Models document is solved at the CTLE code in use,
the VGA code most often in use and the mean sampling phase of the kept words,
with the main-cursor position of best SNR. Every kept word is scaled to that
VGA code, so the receiver sees the lane's own samples at one gain. Its
decisions are aligned to the far-end symbols by a search over nine symbol
shifts on the first four words of the span, and its errors are counted over
exactly the far-end symbols of the counted host words.

Cold start
----------

``test_cold_start`` runs one cold start per clock offset at the noise of the
DFE operating point (0.042 TX units RMS), in the reset detector mode (DFE)
and in MLSE mode. For MLSE mode the host commits the reset set with ``MODE``
set before the bring-up write. The reset set has h2 = 0, so it suits both
modes, and the commit clears the preset flag, so the preset search stays off
and the VGA target in force is the reset ``ADAPT_CTRL.VGA_TARGET``. The
bring-up bounds are counted from v0, the first VGA cycle of the closed lane
model. A run passes when all of the following hold:

- the lock cycle is at most 20,000;
- the settle cycle is at most 20,000;
- ``o_link_up`` rises once, at the latest in cycle v0 + 20,000, and stays
  high to the end of the run;
- in DFE mode ``SEQ_STATUS.SEARCH`` reads clear from cycle v0 + 24,096, and in
  MLSE mode it never reads set;
- ``STATUS.DIVERGED`` is low in every read and ``INT_STATUS.DIVERGE`` is never
  set;
- from 64 cycles into the checked span, ``STATUS.CHK_LOCK`` is set in every
  read and ``INT_STATUS.CHK_LOL`` stays clear;
- every host word of the checked span keeps its alignment (no cycle slip);
- the host SER over the checked span is at most 1.2 times that of the
  double-precision receiver on the same samples, in the run's detector mode.

At this noise the checked span of about 30,000 cycles holds several hundred
symbol errors even for the double-precision receiver, so the checker cannot
be error-free. The last two criteria stand in
for it. A run that reports no lock within 20,000 cycles stops there. The test
cases are listed below.

.. table:: Cold-start tests (``test_cold_start``, seeds 1101 to 1109)

   ================================  =========  ===============================
   Test                              Offset     Expected outcome
   ================================  =========  ===============================
   test_cold_start_0ppm              0          pass
   test_cold_start_mlse_0ppm         0          pass (MLSE mode)
   test_cold_start_mlse_plus_90ppm   +90 ppm    pass (MLSE mode)
   test_cold_start_plus_50ppm        +50 ppm    pass
   test_cold_start_minus_50ppm       -50 ppm    pass
   test_cold_start_plus_90ppm        +90 ppm    pass
   test_cold_start_minus_90ppm       -90 ppm    pass
   test_cold_start_plus_200ppm       +200 ppm   fail (one-step limit, 97.7 ppm)
   test_cold_start_minus_200ppm      -200 ppm   fail (one-step limit, 97.7 ppm)
   ================================  =========  ===============================

Interpolator wrap while adapting
--------------------------------

``test_pi_wrap`` brings the lane up as above at +90 and -90 ppm (seeds 1201
and 1202), with ``ADAPT_CTRL.MAIN_EN`` also set before the bring-up write, so
that in tracking every coefficient that may adapt with the CDR loop closed
does, which is all but c(m-1). The noise is 0.02 TX units RMS, as in the clock
recovery tests, so that a correct lane makes no symbol error. The checked span
lasts 4,096 cycles, about 29 wraps at 90 ppm. At +90 ppm the code falls and
wraps from 0 to 127, and at -90 ppm it rises and wraps from 127 to 0, so the
two tests cover both directions. Each test requires:

- at least two wraps in the direction of the drift within the checked span;
- no symbol error in any host word and no cycle slip, and no rise of
  CHK_ERR_BITS, with the checker locked as in the cold start;
- the PI step check of every cycle (besides the ``a_pi_step`` assertion);
- ``o_link_up`` rising once and staying high, and the guard quiet.

Long tracking run
-----------------

``test_tracking`` runs the same bring-up with ``ADAPT_FREEZE.H2`` also
cleared before the bring-up write, so that every coefficient but c(m-1)
adapts, h2 included, whatever the reset value of the bit. It tracks for
150,000 cycles from link-up. The cases are the reference channel at +90 and
-90 ppm (seeds 1401 and 1402) at 0.02 TX units RMS of noise, and the 15 dB
channel at 0 ppm (seed 1403) at 0.042 TX units, on which the preset search
brings the lane up on P2. The reference is taken
4,096 cycles after link-up: the LIVE bank read there, and the mean sampling
phase of the 1,024 cycles from there. The LIVE bank is read again every 2,048
cycles, and LIVE.DFE and the FFE taps c(m+1) and c(m+2) every 256 cycles. The
specification gives no bounds for tracking, so this plan sets the
following:

.. table:: Tracking bounds

   ===================================  ==========================================
   Quantity                             Bound
   ===================================  ==========================================
   sampling phase                       within 8 PI steps (1/8 UI) of the reference
   c(k) for k < m + 2, a and level      within 16 codes of the reference set
   FFE taps, h1, h2 and levels          never at -512 or 511
   a                                    never at 255
   VGA code                             within 4 codes of the reference set
   mode and m                           unchanged
   window MSE                           inside a band of 0.5 dB (largest over
                                        smallest window) from the settle bound
                                        of the class, v0 + 20,000 cycles on the
                                        25 dB channel and v0 + 44,580 on the
                                        15 dB channel, or from the reference if
                                        that is later
   ===================================  ==========================================

The FFE taps from c(m+2) on, h1 and h2 have no code bound, because the
transfer of the DFE span rule (Adaptation Unit document, section DFE span)
goes on moving the second post-cursor from the FFE to h2 after link-up and
reshapes the FFE behind the cursor by tens of codes as it does. These
coefficients are held to the window MSE band and the clamps.

Besides the bounds, the run requires ``STATUS.CDR_LOCK`` set in every read
from link-up, ``o_link_up`` rising once and never falling, no rollback,
fallback or timeout counted in SEQ_STATUS between the reference and the end,
the guard quiet, and on the 15 dB channel ``SEQ_STATUS.PRESET`` at 2 in every
read from link-up. The host words of the checked span may hold no more
symbol errors than the double-precision receiver with 24 FFE taps and two DFE
taps (section `Double-precision receiver on the lane's samples`_) makes on the
same far-end symbols. The receiver is solved and run on pieces of about 16,384
cycles, each on its own samples. At 0.02 TX units the span must also be
error-free, with the checker criteria of the wrap test. The results record the
band of the window MSE, the range of the sampling phase, the errors of the
lane and the receiver, and the final values, the steps and the step reversals
of h1, h2, c(m+1) and c(m+2) in the 256-cycle reads, with the number of reads
in which h1 and c(m+1), or h2 and c(m+2), both moved.

``test_tracking_pair_frozen_partner`` (seed 1404) checks the pair part of the
DFE span rule with a partner that is not allowed. The lane comes up as in the
tracking cases on the reference channel at 0 ppm. 3,072 cycles after link-up
the testbench reads the LIVE bank, sets ``ADAPT_FREEZE.H1`` and commits the
live set with h1 lowered by 6 codes, so h1 would be due up and the residual
first post-cursor drives c(m+2) down. A frozen h1 holds nothing, so c(m+2)
must stay free to step. The run goes on for 12,600 cycles after the commit
(twelve 1,024-word windows) with the closed lane model compared in every
cycle, and LIVE.DFE and c(m+2) are read every 256 cycles and compared with
the model's live bank. The case requires every LIVE read to match the model,
h1 at its committed value in every read after the commit, at least two down
steps of c(m+2) after the commit and ``o_link_up`` rising once and never
falling.

Closed-loop accuracy
--------------------

``test_ser_closed`` runs the first use case with its loops closed. The lane
comes up from a cold start with the bring-up write of section `Cold start`_,
with ``ADAPT_FREEZE.H2`` also cleared before it, so that h2 adapts from the
start whatever the reset value of the bit. Counting starts at the later of
20,000 cycles and 4,096 cycles after link-up, and 2,000,000 host symbols are
counted with the CDR tracking and adaptation running. In DFE mode the
reference is the double-precision receiver with 24 FFE taps and two DFE taps,
at the two-tap operating point of the Channel and Receiver Models document.
For MLSE mode the testbench first reads the LIVE bank and commits it back
with ``MODE`` set, so the adapted set carries on in MLSE mode. A set with h2
not zero stays in DFE mode while h2 drains, so LIVE is read every 64 cycles
until it shows MLSE mode, and counting starts 64 cycles after that read. The
drain takes between abs(h2) and 2 abs(h2) tracking windows, since h2 waits for
c(m + 3) on at most every other window. The read must show MLSE mode no
earlier than abs(h2) windows and within 2 abs(h2) windows of 1,024 words and
64 cycles, and one poll, of the commit. The
hardware SER must be at most 1.2 times that of the reference on the same
samples, and a model count of zero fails the test. The checker, slip and
guard criteria of the cold start also apply. The cases are listed below.

.. table:: Closed-loop accuracy cases (``test_ser_closed``)

   ===============================  ====  =====  ========  ===============  ===========================
   Test                             Seed  Mode   Offset    Channel, noise   Reference receiver
   ===============================  ====  =====  ========  ===============  ===========================
   test_ser_closed_dfe              1301  DFE    0         25 dB, 0.045     24 FFE and two DFE taps
   test_ser_closed_dfe_plus_90ppm   1303  DFE    +90 ppm   25 dB, 0.045     24 FFE and two DFE taps
   test_ser_closed_dfe_minus_90ppm  1304  DFE    -90 ppm   25 dB, 0.045     24 FFE and two DFE taps
   test_ser_closed_dfe_echo         1305  DFE    0         echo, 0.040      24 FFE and two DFE taps
   test_ser_closed_mlse             1302  MLSE   0         25 dB, 0.0485    24 FFE taps and the 1+aD
                                                                            Viterbi detector
   ===============================  ====  =====  ========  ===============  ===========================

Results
-------

The figures below are those of the run of f255035, on the full-size
``nt_top``. Each case writes its figures to a JSON file in its run folder.
Cycles are counted from the end of reset.

.. table:: Cold-start results (``test_cold_start``, f255035)

   ================================  ======  ======  ======  =======  =====  ============  =====
   Test                              Result  Lock    Settle  Link-up  Final  Host / model  SER
                                                                      MSE    errors        ratio
   ================================  ======  ======  ======  =======  =====  ============  =====
   test_cold_start_0ppm              pass    1,554   5,140   5,650    314.5  368 / 573     0.642
   test_cold_start_plus_50ppm        pass    3,602   7,188   7,698    338.8  363 / 564     0.644
   test_cold_start_minus_50ppm       pass    3,602   4,116   7,698    318.5  342 / 519     0.659
   test_cold_start_plus_90ppm        pass    4,114   8,212   8,210    333.6  333 / 603     0.552
   test_cold_start_minus_90ppm       pass    3,090   6,164   7,186    335.3  331 / 483     0.685
   test_cold_start_mlse_0ppm         pass    3,090   15,384  7,186    301.5  28 / 27       1.037
   test_cold_start_mlse_plus_90ppm   pass    3,858   11,288  7,954    323.0  35 / 36       0.972
   test_cold_start_plus_200ppm       fail    none    --      none     --     --            --
   test_cold_start_minus_200ppm      fail    none    --      none     --     --            --
   ================================  ======  ======  ======  =======  =====  ============  =====

Every run from 0 to +/-90 ppm locked, settled and reached link-up inside the
20,000-cycle budget with the guard quiet, no slip and the checker locked, and
its host SER is within 1.2 times that of the double-precision receiver of
its mode, which has 24 FFE taps and one DFE tap in DFE mode. At +/-200 ppm no
lock came within 20,000 cycles (integrator at -19,746,304 and +18,668,800 of
the +/-34,359,738 needed).

The wrap, tracking and closed-loop results of the same run are listed below.

.. table:: Wrap, tracking and closed-loop results (f255035)

   =================================  ======  ================================================
   Test                               Result  Figures
   =================================  ======  ================================================
   test_pi_wrap_plus_90ppm            pass    30 wraps 0 to 127, 665,760 symbols, no error
   test_pi_wrap_minus_90ppm           pass    30 wraps 127 to 0, 665,760 symbols, no error
   test_tracking_plus_90ppm           pass    window MSE 96 to 102 (0.263 dB), phase -0.53
                                              to +1.75 steps, no error (receiver none), no
                                              rollback, no step reversal, 6 steps of c(m+1),
                                              3 of c(m+2), 2 of h1 and 17 of h2
   test_tracking_minus_90ppm          pass    window MSE 101 to 103 (0.085 dB), phase -0.58
                                              to +0.63 steps, no error (receiver none), no
                                              rollback, no step reversal, one step of h2 and
                                              none of c(m+1), c(m+2) or h1
   test_tracking_15db_0ppm            pass    on P2, window MSE 112 to 114 (0.077 dB), phase
                                              -0.78 to +0.22 steps, no error (receiver none),
                                              no rollback, no step reversal, two steps of h2
                                              and none of c(m+1), c(m+2) or h1
   test_tracking_pair_frozen_partner  pass    h1 lowered by 6 and frozen: link held, c(m+2)
                                              47 to 38 in 9 down steps, h1 held at 45, 49
                                              LIVE reads equal to the model
   test_ser_closed_dfe                fail    365 against 250 model errors, ratio 1.46
   test_ser_closed_dfe_plus_90ppm     fail    349 against 217 model errors, ratio 1.608
   test_ser_closed_dfe_minus_90ppm    fail    450 against 303 model errors, ratio 1.485
   test_ser_closed_dfe_echo           fail    no link-up in 41,984 cycles: STAGE1 from 11,026
                                              ended by its stall limit at 19,218 with the
                                              window MSE at about 1,800, then P1 and P2
                                              left and P0 back in STAGE1 at 41,322
   test_ser_closed_mlse               pass    242 against 208 model errors, ratio 1.163,
                                              h2 = 7 drained, LIVE in MLSE mode 14,720
                                              cycles (13.5 windows) after the commit
   =================================  ======  ================================================

In the tracking cases h1 and c(m+1) moved in the same 256-cycle read twice,
both at +90 ppm, and h2 and c(m+2) never did. The cases took 117 to 150 s
each in ``test_cold_start``, 698 to 704 s each in ``test_tracking`` (109 s
for the pair case), 93 to 152 s each in ``test_ser_closed`` and 31 to 41 s
each in ``test_pi_wrap``, at 206 to 373 simulated cycles per second.

Two-tap DFE tests
=================

These tests run the lane with a large second post-cursor in DFE mode and
switch it between the detector modes and between values of h2 under traffic,
with the sequencer running. The channel is that of the Channel and Receiver
Models document with 20 dB of loss at Nyquist and an echo of relative height
0.15 at 2 UI, at 0.02 TX units RMS of noise. Two sets are solved for it at
CTLE code 8 and VGA code 32, at the phase and main-cursor position of the
one-tap solution, and scaled and rounded as the reset set is (Lane Interface
Specification, section Banks):

- the one-tap set, the MMSE solution for the FFE and h1, in which the FFE
  cancels the second post-cursor and h2 = 0;
- the two-tap set, the joint MMSE solution for the FFE, h1 and h2, which
  leaves 18 FFE output LSB of second post-cursor to h2 against an h1 of 47 and
  levels of 82 and 245.

The bench makes the bring-up writes of another channel (Lane Interface
Specification, section Bring-up): the set, ``CMD.COMMIT`` and
``ADAPT_CTRL.VGA_TARGET`` from the channel's mean ADC magnitude, then the
sequencer on with the fast-acquire profile, ``CDR_LOCK1.WIN`` 2 and the reset
``GUARD.MSE_LIMIT``. The closed lane model runs in lockstep, and every host
word, ``o_rx_valid``, ``o_link_up`` and the loop outputs are compared with it
in every cycle. A switch commits the LIVE bank back with the new ``MODE`` (and
h2 where stated). Host words are also compared with the far-end PRBS-31, each
word at the far-end position of the one before it, searched again within 16
words where it does not match. A word is wrong when it differs in any symbol,
and the words of the first 64 cycles of each link-up are not judged, as in the
link-up rule of section `Link-up integrity tests`_. For a switch applied in
cycle c, word s = c + 1 is the first with the new set, and the seam cycles
are s + 14 to s + 20 (section Detector mode change of the specification).

.. table:: Two-tap DFE tests

   ====================================  ====  ===============================================================
   Test                                  Seed  Stimulus and checks
   ====================================  ====  ===============================================================
   test_mode_switch_h2_zero              2301  one-tap set with ``ADAPT_FREEZE.H2`` set, link-up held 2,048
                                               cycles, then DFE to MLSE, MLSE to DFE, DFE to MLSE and MLSE to
                                               DFE 1,200 to 1,800 cycles apart, each with h2 = 0 in the
                                               committed set. At every switch ``o_link_up`` stays high,
                                               ``o_rx_valid`` is low in exactly the 7 seam cycles, the far-end
                                               words step by 2 (DFE to MLSE, word s dropped) or 14 (MLSE to
                                               DFE, words s - 6 to s + 6 dropped) across the seam and by 1
                                               elsewhere, no word is wrong, and SEQ_STATUS shows TRACK with no
                                               rollback at the end
   test_mode_switch_h2_drain             2302  two-tap set with ``ADAPT_FREEZE.H2`` cleared, link-up held
                                               2,048 cycles, then
                                               DFE to MLSE with the live h2 (not zero) in the committed set.
                                               COMMITTED reads MLSE mode and that h2, and LIVE reads DFE mode.
                                               LIVE read every 256 cycles shows DFE mode with h2 moving toward
                                               zero, never away, and the mode and h2 of the closed lane
                                               model in one cycle of the read, until a read shows MLSE mode
                                               with h2 = 0, within 2 abs(h2) windows of the tracking gear
                                               (1,024 cycles and 64 for the visit round and settle each)
                                               of the commit. The model switches at least abs(h2) windows
                                               after it, and its h2 waits for c(m + 3) on at most abs(h2)
                                               windows. ``o_link_up``
                                               stays high, and the switch is one seam of 7 cycles with one
                                               word dropped. Then MLSE to DFE with the live h2 moved 4 codes
                                               away from zero, seamless as above, and SEQ_STATUS in TRACK
                                               with no rollback. No word is wrong while ``o_link_up`` is high
   test_mode_switch_h2_frozen            2303  two-tap set with ``ADAPT_FREEZE.H2`` set, link-up held 2,048
                                               cycles, then DFE to MLSE with h2 not zero: for three tracking
                                               windows LIVE keeps DFE mode and h2, ``o_link_up`` and
                                               ``o_rx_valid`` stay high and the far-end words step by 1. Then
                                               ``ADAPT_FREEZE`` cleared, and h2 drains and the lane switches
                                               as in ``test_mode_switch_h2_drain``, counted from the write
   test_commit_h2_adapting               305   two-tap set with ``ADAPT_FREEZE.H2`` cleared, link-up held
                                               2,048 cycles, then
                                               six commits of the LIVE bank with h2 set 2 to 6 codes below
                                               and above its adapted value in turn, 400 to 900 cycles
                                               apart. ``o_link_up`` and ``o_rx_valid`` stay high, the
                                               far-end words step by 1, no word is wrong,
                                               COMMITTED.DFE reads back each commit, and SEQ_STATUS shows
                                               TRACK with no rollback at the end
   ====================================  ====  ===============================================================

A set in MLSE mode with h2 not zero is held in DFE mode while h2 drains
(Lane Interface Specification, section Detector mode change). The
specification gives the pace, one adaptation window of the gear in force for
every LSB of h2 and one more for every window on which h2 waits for
c(m + 3), which it never does on two windows in a row, so the drain takes
between abs(h2) and 2 abs(h2) windows. The tests allow 64 cycles a window for the
visit round and settle of the update engine. The waits are counted by the
closed lane model, which runs in lockstep. The reset ``GUARD.MSE_LIMIT``
(4,096) is kept on this channel, as a host would keep it.

The drain itself is checked cycle by cycle on the loop testbench by
``test_h2_drain`` (seed 2417). Its cases commit a DFE set with h2 = 6 at
m = 2 (or h2 = -4 or 2 where stated) in MLSE mode on the looped-back DAC word
of a (-1, 14, 3, 1) TX FIR with 2 LSB of noise, with manual adaptation in
16-word windows, and compare the live bank of ``nt_top`` in every cycle with
the drain rule of the Adaptation Unit document (section Loop timing). The
cases are listed below.

.. table:: Drain tests (``test_h2_drain``)

   =======================  ===============================================================
   Test                     Stimulus and checks
   =======================  ===============================================================
   test_drain_tracking      every coefficient but the VGA code and T adapting with the
                            tracking dead zone: h2 one LSB toward zero on every window
                            whatever its sum, LIVE in DFE mode while the switch is
                            pending, and MLSE mode from the cycle in which h2 reaches 0
   test_drain_paced         T free with a dead zone of 2, so that T is due on many
                            windows: h2 waits on a round with a step of T unless it
                            waited in the round before, and the drain takes between 6
                            and 12 windows
   test_drain_frozen        ``ADAPT_FREEZE.H2`` set: h2 and DFE mode held for eight
                            windows, then the drain going on from the next visit of h2
                            once the freeze is cleared
   test_drain_restore       a restore during the drain of h2 = -4: h2 = -4 loaded again in
                            DFE mode with the switch pending, and the drain starting over
   test_drain_fallback      the same with a fallback
   test_drain_ended         a commit of the DFE set ending the drain, and an MLSE set with
                            h2 = 0 switching at its load
   test_drain_forced_steps  the loops off and h2 = 2: h2 held in DFE mode, a forced step
                            away from zero not taken while the switch is pending, a forced
                            step to zero switching the mode in its cycle, and a later step
                            an ordinary one in MLSE mode
   =======================  ===============================================================

Results
-------

The results of the run of f255035 are listed below. Every case ran on the
full-size top except the drain cases other than ``test_drain_paced``, which
ran on the 64-symbol top.

.. table:: Two-tap DFE results (f255035)

   ==========================  ======  ======  ================================================
   Test                        Result  Cycles  Figures
   ==========================  ======  ======  ================================================
   test_mode_switch_h2_zero    pass    13,224  switches at 7,542, 8,934, 10,319 and 11,695, the
                                               link up through each
   test_mode_switch_h2_drain   fail    54,461  h2 = 22 committed in MLSE mode at 7,542, LIVE h2
                                               down to 1 by 50,971 with 21 waits, then the link
                                               low from 51,730 and a rollback (LIVE h2 4 at
                                               51,751), the lane in STAGE1 at the end
   test_mode_switch_h2_frozen  fail    25,044  h2 = 18 held until the freeze was cleared at
                                               10,610, LIVE h2 down to 12 by 22,580 with 7
                                               waits, then the link low from 23,314 and a
                                               rollback (LIVE h2 16 at 23,360)
   test_commit_h2_adapting     pass    11,273  six commits from 7,604 to 10,813, h2 committed
                                               at 20, 24, 18, 28, 20 and 28
   test_h2_drain (seven)       pass    500 to  ``test_drain_paced`` 6 steps of h2 and 5 waits,
                                       754     switch 462 cycles after the load
   ==========================  ======  ======  ================================================

In the two failing cases the link falls before h2 reaches zero, and the
rollback ends the pending switch. Both cases, with their cause, are in the
known issues of the Nitre-DSP README. The 7-cycle seam of the switch to MLSE
mode was never reached, and the switch back to DFE mode of
``test_mode_switch_h2_drain`` (h2 = 8 at 53,198) found the link already
down.


Link-up integrity tests
=======================

These tests check that ``o_link_up`` is high only while the host receives the
right data, on channels of lower loss than the reference and after a slip in
tracking. They use the closed-loop testbench of the previous sections. The
helpers are in ``nt_tb_link.py``.

Link-up rule
------------

A link-up is a stretch of cycles with ``o_link_up`` high. Its host words are
compared with the far-end PRBS-31 from the 64th cycle after its rise, as in
the checked span of the cold start, because the words of the first cycles were
sampled before the lane entered tracking. The specification gives no settling
time after link-up, and the receive latency is 15 cycles in DFE mode. Each
link-up is aligned afresh on its first compared word by the search of the
cold start, so the far-end offset may change only while ``o_link_up`` is low.
Over a run the rule requires:

- every compared word aligned to the far-end stream, and no word that moves
  the offset (no cycle slip);
- host symbol errors over all compared words at most 1.2 times those of the
  double-precision receiver of section `Double-precision receiver on the
  lane's samples`_, run on each link-up's own ADC words, and no error where
  the receiver has none.

A run must also not hang:

- ``o_rx_valid`` is high in every cycle from the first valid word;
- the run reaches its last cycle with the background reads of SEQ_STATUS
  still completing;
- outside TRACK and IDLE the sequencer changes its state or one of the
  SEQ_STATUS counts at least once in every 16,416 cycles, the longest
  timeout of the fast-acquire profile (64 x 256 cycles) plus two read
  periods.

Cold start on lower-loss channels
---------------------------------

``test_bringup_loss`` repeats the cold start of section `Cold start`_ on the
channel of the Channel and Receiver Models document with its loss at Nyquist
set to 20 dB and to 15 dB. The skin-effect share, the CTLE, the noise of 0.042
TX units and the start phase drawn from the seed are as in the cold start.
Only the bring-up write of the long-reach class is made, so the lane starts
from the reset set, which is the preset for 25 dB. Every run lasts 41,984
cycles, whether or not it locks, so that a late link-up is judged as well. A
run passes when the lock, settle, link-up and guard criteria of the cold
start, the link-up rule and the no-hang rules all hold. The checker
criteria of the cold start are replaced by the link-up rule. The cases are
listed below.

.. table:: Lower-loss cold-start tests (``test_bringup_loss``)

   ===================================  =====  =========  ====
   Test                                 Loss   Offset     Seed
   ===================================  =====  =========  ====
   test_bringup_loss_20db_0ppm          20 dB  0          1101
   test_bringup_loss_20db_plus_90ppm    20 dB  +90 ppm    1104
   test_bringup_loss_20db_minus_90ppm   20 dB  -90 ppm    1105
   test_bringup_loss_15db_0ppm          15 dB  0          1101
   test_bringup_loss_15db_plus_90ppm    15 dB  +90 ppm    1104
   test_bringup_loss_15db_minus_90ppm   15 dB  -90 ppm    1105
   ===================================  =====  =========  ====

The seeds are those of the cold start at the same offsets.

``test_bringup_own`` runs the same six cases with the bring-up writes of
another channel (Lane Interface Specification, section Bring-up): before the
CTRL write the host commits the channel's own quantized set of the Channel and
Receiver Models document (section Quantized coefficient set), solved for the
test's loss at CTLE code 8 and VGA code 32, and then writes
``ADAPT_CTRL.VGA_TARGET`` with the mean ADC magnitude of the channel at those
codes, rounded to a whole LSB. The magnitude is taken from a separate ADC
model on the same channel at the set's sampling phase, over 60 words of
PRBS-31 after the first 10, and comes to 33 LSB at 20 dB and 45 LSB at 15 dB.
Its cases are named
``test_bringup_own_<loss>db_<offset>`` after those above and are judged by the
same rules.

Preset ladder
-------------

``test_bringup_ladder`` repeats the cold start of section `Cold start on
lower-loss channels`_ with only the bring-up write on the 25, 20 and 15 dB
channels at 0, +90 and -90 ppm, with the seeds of the cold start at the same
offsets. The reset values start the preset search (Lane Interface
Specification, section Preset search), so the lane must find a preset alone.
Each case is judged by the guard criterion, the rule that ``o_link_up`` rises
once and stays high, the link-up rule and the no-hang rules as above, and in
addition by the bounds of its class and the search rules below. The bounds are
those of the Lane Interface Specification (section Bring-up), counted from v0,
the first VGA cycle on P0. The specification places v0 19 cycles after the
access phase of the CTRL write with signal detect high, but on the testbench
channels signal detect rises about 240 cycles after the write, so v0 is taken
from the closed lane model, which runs in lockstep. Lock is the start of the
last unbroken run of STATUS.CDR_LOCK, MSE settled the first window of the
in-band tail of section `Cold start`_, and the end of the search the first
SEQ_STATUS read after link-up with SEARCH clear. The bounds are listed below
in cycles after v0.

.. table:: Bounds of the preset ladder cold starts

   =====  =================  ======  ===========  =======  ============
   Class  First VGA cycle    Lock    MSE settled  Link-up  Search ended
          on class preset
   =====  =================  ======  ===========  =======  ============
   25 dB  0                  20,000  20,000       20,000   24,096
   20 dB  12,290             32,290  32,290       32,290   36,386
   15 dB  24,580             44,580  44,580       44,580   48,676
   =====  =================  ======  ===========  =======  ============

The expected preset is the first in ladder order whose VGA code, predicted
as 33 T / M - 1 for its target T, lies no more than 5 codes below and 7 codes
above its VGA code of 32 (the fit window of section Fit check). M is the mean
ADC magnitude of the test's channel at the preset's VGA and CTLE codes, taken
as for ``test_bringup_own``. The predicted codes are 31.6, 40.4 and 54.1 on the
25 dB channel, 24.9, 31.8 and 43.2 on the 20 dB channel and 18.0, 23.2 and
32.1 on the 15 dB channel, so the expected preset is the preset of the class.
A case whose predicted code lies within one code of a window edge fails,
because its preset cannot be predicted.

The search rules are:

- SEQ_STATUS.PRESET steps by one modulo 3 at each change;
- SEQ_STATUS.SEARCH is set in every read out of IDLE before link-up;
- from the first read after link-up with SEARCH clear, every read shows
  SEARCH clear and the same PRESET;
- the last read of the run shows SEARCH clear and PRESET_FLAG set;
- the lane is on the expected preset at link-up and at the end of the run;
- every preset ahead of the expected preset leaves from VGA or CDR
  acquisition, by a fit rejection or a CDR timeout, and none reaches a stage
  (the condition of the bounds in section Bring-up). A CDR timeout is a rise
  of SEQ_STATUS.TIMEOUTS after a read in CDR, because a VGA timeout also
  counts there. The number of presets ahead that left by a CDR timeout rather
  than a fit rejection is recorded;
- every try of the search issues a load, so no read during a preset's hold
  shows a restore;
- the first read in VGA of each preset is at most 12,290 cycles after the
  first read in VGA of the preset before it where that preset went only
  through SIGDET, VGA and CDR, and 34,818 cycles otherwise.

Every limit on a read is extended by two read periods (32 cycles).

A run covers the 8 cycles from the end of reset to the CTRL write, 256
cycles for signal detect, the 18 cycles to v0, the search-ended bound of its
class and the eight MSE windows (8,192 cycles) that give the final MSE value
and keep the lane up after it.
Rounded up to whole MSE windows, a run lasts 32 windows (32,768 cycles) on the
25 dB channel, 44 windows (45,056 cycles) on the 20 dB channel and 56 windows
(57,344 cycles) on the 15 dB channel. The long 20 dB case at 0 ppm runs
87,040 cycles. The preset found is SEQ_STATUS.PRESET in the last read, and
the loads are the changes of SEQ_STATUS.PRESET over the run. The case names
are ``test_bringup_ladder_<loss>db_<offset>``.

``test_ladder_fit_rejection_15db`` starts the same lane on the 15 dB channel
at 0 ppm, with the seed of that cold start, for 10 MSE windows (10,240
cycles). The closed lane model runs in lockstep and is compared on every host
word, PI, VGA and CTLE code and ``o_link_up``. The model must decide exactly
two loads. Every SEQ_STATUS read that is not within 2 cycles of a
load must show the PRESET of the model's loads and zero rollbacks, fallbacks
and timeouts, and every read before the second load must be in RESET, SIGDET,
VGA or CDR. On P0 and P1 the lowest ``o_vga_code`` before the load must be
exactly 6 codes below 32 (the fit window plus one) and the highest at most 7
above, and the first VGA read on P2 must come within 24,580 cycles of the
first VGA read on P0.

The short cases of the same module run on the loop testbench with ADC words
of magnitude 30 and random signs, which no timing loop can lock to, and with
``CDR_LOCK0`` at zero, so that every CDR acquisition times out. The
fast-acquire profile has a CDR timeout of 256 cycles. The model parts are
the preset ladder of ``nt_ref_seq`` for the decisions and ``bank_cycle`` of
``nt_ref_mon`` for the banks.

.. table:: Preset search and preset load tests (``test_bringup_ladder``)

   ===================================  ===========================================================
   Test                                 Stimulus and checks
   ===================================  ===========================================================
   test_ladder_reset_values             SEQ_CTRL 0x114, SEQ_STATUS 0x80, ADAPT_CTRL 0x1A00 and the
                                        banks at P0 after reset, SEQ_CTRL write mask 0x31F
   test_ladder_steps                    four loads with one try per preset: PRESET 1, 2, 0, 1,
                                        COMMITTED, LIVE and LASTGOOD equal to the preset after each
                                        (VGA frozen), CDR_INTEG zero after each, o_ctle_code of
                                        the preset, SEQ_STATUS after every timeout against the model
   test_ladder_tries                    SEARCH_TRIES 3 with MAX_ROLLBACK 1 (a restore, then a
                                        fallback with a load), SEARCH_TRIES 2 with MAX_ROLLBACK 4
                                        (a restore, then a load) and SEARCH_TRIES 1 with
                                        MAX_ROLLBACK 0 (a fallback with a load), three loads each
   test_ladder_search_off               SEARCH_EN clear: four restores and a fallback, PRESET 0
                                        and SEARCH clear throughout, banks at P0
   test_ladder_host_commit              VGA_TARGET 20 written before SEQ_EN and VGA adapting: every
                                        VGA step against the target of the preset in force (26, 33,
                                        47), then a host commit with P2 in force: SEQ_STATUS bits
                                        7:4 at 0x20, no further load, CDR timeouts restore, banks
                                        at the host set, VGA steps against the host target
   test_ladder_fit_rejection_15db       cold start on the 15 dB channel at 0 ppm for 10,240 cycles:
                                        two loads, PRESET and zero counts against the closed lane
                                        model, each rejection at 6 codes below 32, P2 in VGA within
                                        24,580 cycles of P0
   test_ladder_restart_and_load         a reference run gives the decision cycle d of the load to
                                        P2 from o_ctle_code, then CMD.SEQ_RESTART in d (no load),
                                        in d + 1 (load applied) and SEQ_EN low in d (no load)
   test_ladder_load_*                   forced ``preset_load`` with the sequencer idle: alone,
                                        with a host commit in the same cycle, one cycle before and
                                        after it, with a held commit, a restore, a fallback, a
                                        forced VGA step, and a capture or promote, banks,
                                        SEQ_STATUS, COMMIT_DONE, o_vga_code and o_ctle_code per
                                        cycle against ``bank_cycle``
   ===================================  ===========================================================

Failed first try on the 25 dB channel
-------------------------------------

``test_bringup_retry_25db_freq_step`` starts the 25 dB lane at 0 ppm with the
seed of that cold start and only the bring-up write, and makes its first CDR
acquisition fail without any host action. At the first STATUS read in CDR the
far-end clock of the ADC model steps to +150 ppm, past the 97.7 ppm that a
PI code of one step per cycle can follow, and it returns to 0 ppm 7,680 cycles
later, two lock windows (512 cycles) before the CDR timeout of 8,192 cycles.
The loop flag needs two good lock windows in a row, so the first try must end
in its timeout, and the lane sees the channel at its own offset again long
before it returns to P0.

The Lane Interface Specification (section Bring-up) loads such a lane with P1
and P2, which the fit check rejects on the 25 dB channel, and places it in VGA
on P0 again at the latest in cycle v0 + 59,398. It gives no bound on lock, MSE
settling or link-up after the return, because the bounds of the 25 dB class
hold only for a lane whose first try at P0 succeeds. The case is judged by the
guard criterion, the rule that ``o_link_up`` rises once and stays high, the
link-up rule, the no-hang rules and the search rules of section `Preset
ladder`_ without the class bounds, and in addition by the rules below:

- the first read that shows a CDR timeout comes after the end of the step,
  before any read of a stage, and within 8,192 cycles of the start of the
  step plus two read periods;
- the presets in VGA are P0, P1, P2 and P0 again, P1 and P2 are each left by
  a fit rejection, and the first VGA read on P0 again comes by v0 + 59,398;
- the lane locks, its MSE settles within the run, and it is on P0 at link-up
  and at the end of the run.

The run covers the CTRL write, signal detect, the return bound of 59,398
cycles, the 24,096 cycles that the 25 dB class gives a first try to the end of
the search, and the eight final MSE windows, 90 windows (92,160 cycles) in
all. Lock, MSE settled, link-up and the end of the search are recorded from
v0 and lock and link-up also from the return to P0.

Slip after link-up
------------------

``test_link_slip`` brings the lane up as the fault recovery tests do (section
`Fault recovery tests`_): the 25 dB channel, noise of 0.02 TX units, so that a
correct lane is error-free, and the register settings listed there. The lane
must show 1,280 good cycles in a row within 24,000 cycles of ``SEQ_EN``, and
then tracks for 1,024 more cycles before the fault. The faults are planted in
the ADC model:

.. table:: Slip tests (``test_link_slip``)

   =============================  ====  ========================================================
   Test                           Seed  Fault
   =============================  ====  ========================================================
   test_link_slip_freq_step       1601  far-end clock steps from 0 to +150 ppm, past the 97.7 ppm
                                        tracking limit, for 6,000 cycles, and back to 0
   test_link_slip_phase_jump      1602  sampling phase jumps by 0.5 UI, where the eye is closed
   test_link_slip_phase_quarter   1603  sampling phase jumps by 0.25 UI
   =============================  ====  ========================================================

The Lane Interface Specification (section Sequencer) takes ``o_link_up`` low
by cycle s + 2^(n+1) + 20, with n = ``CDR_LOCK1.WIN`` + 4, after a phase
jump, frequency step or closed eye that begins with the ADC word of cycle s,
whenever one of the first two lock windows that count its words is bad. The
tests run with ``CDR_LOCK1.WIN`` = 2, so the bound F is 148 cycles. Each fault
of the table keeps the eye closed, or the word votes far from balance, for
more than one 16-cycle block of those two windows (the loop moves the phase by
at most one step a cycle, and the jumps are 16 and 32 steps), so the bound
applies to every case. A run passes when the following hold:

- ``o_link_up`` is low by cycle s + F;
- the lane shows 1,280 good cycles in a row within 30,000 cycles of the end
  of the fault (the step back to 0 ppm, or the jump), the recovery bound of
  the requirements;
- once recovered, ``o_link_up`` stays high to the end of the run;
- outside the F cycles after the fault, every cycle in which ``o_link_up`` has
  been high for more than 64 cycles carries an error-free host word, and each
  link-up keeps one far-end offset.

A good cycle is defined in section `Fault recovery tests`_. The run ends
2,048 cycles after the recovered stretch, and its cycle watchdog is the sum
of all waits.

Results
-------

The figures below are those of the run of f255035 on the full-size
``nt_top``. Each case writes its figures to ``bringup_loss.json``,
``bringup_own.json``, ``bringup_ladder.json``, ``bringup_retry.json`` or
``link_slip.json`` in its run folder. Cycles are counted from the end of
reset. The host and model errors are those of the link-up rule.

.. table:: Lower-loss cold-start results (``test_bringup_loss``, f255035)

   ===================================  ======  ======  =======  ======  ============
   Test                                 Result  Lock    Link-up  Settle  Host / model
                                                                         errors
   ===================================  ======  ======  =======  ======  ============
   test_bringup_loss_20db_0ppm          pass    2,606   6,702    3,092   0 / 0
   test_bringup_loss_20db_plus_90ppm    pass    13,102  17,197   16,404  0 / 0
   test_bringup_loss_20db_minus_90ppm   pass    6,958   11,054   10,260  0 / 0
   test_bringup_loss_15db_0ppm          pass    4,938   9,034    7,188   0 / 0
   test_bringup_loss_15db_plus_90ppm    pass    15,690  19,785   18,452  0 / 0
   test_bringup_loss_15db_minus_90ppm   pass    9,290   13,130   11,284  0 / 0
   ===================================  ======  ======  =======  ======  ============

.. table:: Own-set cold-start results (``test_bringup_own``, f255035)

   ===================================  ======  ======  =======  ======  ============
   Test                                 Result  Lock    Link-up  Settle  Host / model
                                                                         errors
   ===================================  ======  ======  =======  ======  ============
   test_bringup_own_20db_0ppm           pass    1,044   5,138    2,074   0 / 0
   test_bringup_own_20db_plus_90ppm     pass    3,092   7,186    6,170   0 / 0
   test_bringup_own_20db_minus_90ppm    pass    3,604   7,698    6,170   0 / 0
   test_bringup_own_15db_0ppm           pass    1,554   5,650    2,076   0 / 0
   test_bringup_own_15db_plus_90ppm     pass    4,114   8,210    6,172   0 / 0
   test_bringup_own_15db_minus_90ppm    pass    3,602   7,698    6,172   0 / 0
   ===================================  ======  ======  =======  ======  ============

Every ``test_bringup_loss`` run came up on the preset of its class, error-free
and with no slip, and every run met the 20,000 cycles that this module
keeps. The 15 dB run at +90 ppm came nearest, with link-up at 19,785. The
20 dB run at +90 ppm left P0 at its CDR timeout and the 15 dB run at +90 ppm
left P1 at its CDR timeout, because the open loop at +90 ppm kept the VGA
code of that preset inside the fit window. The own-set runs, with the VGA
target of their channel, all locked and came up error-free without a timeout
or a rollback.

The preset ladder results are listed below. Lock, MSE settled, link-up and
search ended are in cycles from reset. v0, the first VGA cycle of the closed
lane model, was cycle 262 in every case, so each figure is 262 cycles more
than its count from v0. The loads are those of SEQ_STATUS.PRESET.

.. table:: Preset ladder results (``test_bringup_ladder``, f255035)

   ====================================  ======  ======  =======  =======  ======  ======  =====  ============
   Test                                  Result  Lock    MSE      Link-up  Search  Preset  Loads  Host / model
                                                         settled           ended                  errors
   ====================================  ======  ======  =======  =======  ======  ======  =====  ============
   test_bringup_ladder_25db_0ppm         pass    1,554   2,068    5,650    9,756   P0      0      285 / 421
   test_bringup_ladder_25db_plus_90ppm   pass    4,114   7,188    8,210    12,316  P0      0      219 / 392
   test_bringup_ladder_25db_minus_90ppm  pass    3,090   6,164    7,186    11,292  P0      0      232 / 347
   test_bringup_ladder_20db_0ppm         pass    2,606   3,092    6,702    10,812  P1      1      0 / 0
   test_bringup_ladder_20db_0ppm_long    pass    2,606   3,092    6,702    10,812  P1      1      0 / 0
   test_bringup_ladder_20db_plus_90ppm   pass    13,102  16,404   17,197   21,308  P1      1      0 / 0
   test_bringup_ladder_20db_minus_90ppm  pass    6,958   10,260   11,054   15,164  P1      1      0 / 0
   test_bringup_ladder_15db_0ppm         pass    4,938   7,188    9,034    13,132  P2      2      0 / 0
   test_bringup_ladder_15db_plus_90ppm   pass    15,690  18,452   19,785   23,884  P2      2      0 / 0
   test_bringup_ladder_15db_minus_90ppm  pass    9,290   11,284   13,130   17,228  P2      2      0 / 0
   ====================================  ======  ======  =======  =======  ======  ======  =====  ============

Every cold start came up on the preset of its class, which is the preset that
the fit windows predict, and met every bound of its class. In every case the
host words, PI, VGA and CTLE codes and ``o_link_up`` were equal to the closed
lane model in every cycle. The presets ahead were left by a fit rejection in
every case but two: P0 on the 20 dB channel at +90 ppm (held 9,488 cycles)
and P1 on the 15 dB channel at +90 ppm (held 9,248 cycles) left at their CDR
timeouts, which the bounds allow. No preset ahead reached a stage, and no try
restored. The figure nearest its bound was the first VGA read on P1 of the
20 dB lane at +90 ppm, v0 + 9,494 against v0 + 12,290, and the next was the
hold of P1 on the 15 dB channel at +90 ppm, 9,248 against 12,290 cycles.
Every other figure used at most 58 % of its bound.

The 25 dB runs carry the channel's own errors at this noise, fewer than the
double-precision receiver makes on the same samples.

``test_bringup_ladder_20db_0ppm_long`` runs the 20 dB lane at 0 ppm for
87,040 cycles. It comes up on P1 and stays up with no host symbol error, and
the double-precision receiver makes none on the same samples either. The
window MSE goes from 183 FFE output LSB squared in the first window after
lock to a final value of 175.75, inside the 0.5 dB band, so the MSE settles
at 3,092.

In the fit rejection case the model loaded P1 at 1,808 and P2 at 3,372, and
every rejection came at 6 codes below 32. Every short case of the module
passed. The ladder cold starts other than the long one took 120 to 249 s
each at 232 to 276 simulated cycles per second and the long one 358 s, and
the cases of ``test_bringup_loss`` and ``test_bringup_own`` took 110 to 124 s
each at 344 to 388 cycles per second.

The stay-up part of a run is eight MSE windows past the end of the search at
its bound, so a loss of lock or a host error that comes later in a link-up is
outside these cases, except in the long 20 dB case.

The cases with a failed first try are listed below, in cycles from reset.

.. table:: Failed first try results (``test_bringup_retry``, f255035)

   ==================================  ======  ======  =======  =======  ======  =====  ============
   Test                                Result  Lock    MSE      Link-up  Search  Loads  Host / model
                                                       settled           ended          errors
   ==================================  ======  ======  =======  =======  ======  =====  ============
   test_bringup_retry_25db_freq_step   pass    15,206  20,500   19,476   23,580  3      642 / 1,236
   test_bringup_retry_25db_stage_step  pass    8,298   12,308   12,392   16,492  3      682 / 1,366
   ==================================  ======  ======  =======  =======  ======  =====  ============

In ``test_bringup_retry_25db_freq_step`` the step ran from cycle 531 to
8,211, and the first CDR timeout showed at 8,732. The lane was loaded with P1
and P2, whose VGA codes rose to 40, 8 codes above 32, where the fit check
rejected each (holds of 2,080 and 2,064 cycles), and it was in VGA on P0
again at 12,876, v0 + 12,614 against the bound of v0 + 59,398. It locked
2,330 cycles and came up 6,600 cycles after that return, and it was on P0
with no wrong host word to the end of the run. Lock and link-up at v0 +
14,944 and v0 + 19,214 are within the 20,000 cycles that the 25 dB class
gives a first try, and the MSE settled at v0 + 20,238, past them. The
specification bounds none of the three for this case.

``test_bringup_retry_25db_stage_step`` steps the far-end clock by +150 ppm
from the first STATUS read in a stage (cycle 1,555, after lock at 1,554) for
4,096 cycles. The loop flag fell in STAGE0, and that try loaded P1 at 2,076
in place of a restore. The fit check rejected P1 and P2 (holds of 2,080 and
2,064 cycles), and the lane was in VGA on P0 again at 6,220, locked at 8,298
and came up at 12,392 with no wrong host word. This case is the one that
decides a load in place of a restore in a stage, the cover point
``c_search_step_rollback``.

.. table:: Slip results (``test_link_slip``, f255035)

   =============================  ======  ==========  ===================  ==========
   Test                           Result  Link-up     Link-up cycles with  Recovery
                                          low after   wrong words          (cycles)
   =============================  ======  ==========  ===================  ==========
   test_link_slip_freq_step       pass    63          29                   5,711
   test_link_slip_phase_jump      pass    63          49                   6,527
   test_link_slip_phase_quarter   pass    63          49                   5,183
   =============================  ======  ==========  ===================  ==========

In every slip case ``o_link_up`` fell 63 cycles after the fault, inside F
(148 cycles), and stayed high after the recovery. In every case the sequencer
made two restores, from TRACK into STAGE0 and then into CDR acquisition,
before the lane came up again. The slip cases took 62 to 94 s each at 237 to
257 simulated cycles per second.

Monitor and register tests
==========================

These tests drive the eye scanner, the burst histogram, the MSE and SNR
estimates, the interrupt sources, the snapshot banks and the requests that
meet on one resource. They use the loop testbench with a monitor extension
in ``nt_tb_mon.py``, and CI runs most of their cases on the 64-symbol top
(section `Top-level tests`_).

Monitor models
--------------

Besides the PRBS checker, ``nt_ref_mon`` holds the monitor parts below, each
written from the Lane Interface Specification (section Monitors) and the nt_mon
Lane Monitors and MSE Estimator documents.

.. table:: Monitor model parts

   ====================  ==================================================================
   Part                  Content
   ====================  ==================================================================
   ``BurstHistogram``    runs of symbol errors across valid words, recorded by the word
                         that holds the clean symbol ending them
   ``EyeScanner``        dwell windows over cycles, restarts, stores 3 cycles after the
                         window and the clear rules
   ``MseEstimator``      windows of 2^(MSE_WIN+4) cycles from the first valid error word,
                         the window size read in its first cycle
   ``snr_estimate``      the LOG table, the 65535 and zero cases and the final rounding
   ``bank_cycle``        live-bank arbitration, held commit, capture, promote, restore merge
                         and fallback
   ====================  ==================================================================

The model is replayed after a run over the word records of the lane model.
The FFE word of the ADC word presented in cycle t is at the eye scanner in
cycle t + 9 and its error word at the MSE estimator in cycle t + 14, and a
host word is at the checker and the burst histogram in the cycle in which it
is on ``o_rx_data``. A register field acts from the cycle after the access
phase of its write and a command in its access phase. Every read is compared
with the model at its setup cycle. The reads run back to back with one idle
cycle after every seven, so that they fall in both cycle parities, and timed
reads are placed in the cycle before and the first cycle of a stored eye count,
a counted burst, an MSE update and an SNR update.

The self-check ``test_ref_mon`` (seeds 81 to 84) compares the burst model with
a run-length count of the concatenated stream, the SNR estimate with
160 log10(S / 4M) within 1.3 LSB, the eye bin edges with floor((y + 512) / 16)
and the bank model with the outcomes of the table of requests that meet, and
with h2 taken on a restore from the committed bank while ``ADAPT_FREEZE.H2`` is
set and from last-good otherwise, and read back in bits 25:16 of the DFE
register. A commit or restore of a set in MLSE mode with h2 not zero puts it
in the live bank in DFE mode, a step to h2 = 0 brings MLSE mode, and a commit
in MLSE mode with h2 = 0 is in force at once.

Repeated runs
-------------

Restores, fallbacks, sequencer decisions and adaptation steps have no port of
their own. A test that must meet one of them runs its scenario from reset,
finds the cycle from a port and runs the same scenario again from reset with
the second request placed in that cycle. The generators are reseeded and the
stimulus sources are reset before every reset, so the repeated run is the same
up to the added request. The cycle is found as follows:

- an ``INT_STATUS`` bit set at the end of cycle s drives ``o_irq`` from s + 2,
  with only that bit enabled;
- the live VGA and CTLE codes show on ``o_vga_code`` and ``o_ctle_code`` in the
  cycle after the live bank changes;
- a sequencer decision in cycle d gives its event pulse in d + 1.

The snapshot commands of ``nt_seq`` never come two in one cycle, and a restore
cannot be placed on an adaptation step from the ports. The tests of those
meetings force the snapshot command net of ``nt_top`` in one cycle, and the
counter saturation tests deposit a start value near 2^32 - 1 and count on to
the top. The nets and counters are those of the Lane Interface Specification,
section Test access, and a build without them fails these tests. Every forced
command is read back from the net in its cycle, because a net that is not
marked forceable takes a force without an error and keeps its own value.

Tests
-----

The monitor and register test modules are listed below.

.. table:: Monitor and register tests

   ================  =========  ================================================================
   Module            Seeds      Content
   ================  =========  ================================================================
   test_eye          1201-1206  full scans of the 64 bins at EYE_DWELL 0 and 2 on random words
                                under a random set at m = 3, CTRL.EYE_EN low inside a window, in
                                its last cycle and in the cycle after it, CMD.CLR_CNT inside a
                                window and 0 to 3 cycles after its last cycle, a scan of the
                                25 dB channel at the accuracy operating point, and a reset in
                                mid-window with the monitor registers read from cycle 0
   test_burst        1221-1222  bursts of 1 to 17, 31, 40, 100 and 240 symbols, a burst across a
                                word boundary, a word that ends one burst and starts another, a
                                burst ending on the last symbol, eleven bursts ended by one word,
                                bursts in the words c - 6 to c + 1 around two CMD.CLR_CNT
   test_mse_snr      1241-1245  noise of 3 and 9 ADC LSB at MSE_WIN 0 and 2, a clean loopback
                                for MSE 0 and SNR 65535, MSE_WIN lowered and raised inside a
                                window and acting in its first cycle, new levels committed
                                between a window's close and its MSE update
   test_irq          1261-1272  each of the 11 sources set, read, masked and cleared, a W1C in
                                the cycle of the set, INT_ENABLE raised with the bit set, and
                                two sources with o_irq falling after the last clear
   test_meetings     1281-1302  restore or fallback with a commit, commit with a VGA step, a
                                SLICE write with each strobe pattern in a slice step cycle,
                                CMD.CLR_CNT with the rail, underrun, checker and sequencer
                                counts, a SHADOW write in the cycle of a held commit, a SLICE
                                write in the cycle of a restore and of a fallback, three
                                command bits in one write, CMD.SEQ_RESTART in the cycle of a
                                restore, and the forced snapshot meetings
   test_snapshot     1301-1303  LIVE, COMMITTED, LASTGOOD, SLICE and SLICE_LG after a capture
                                and promotion in TRACK, a restore with the levels free, a
                                restore with the levels frozen and a fallback, and a commit
                                between a capture and its promotion. With h2 committed at
                                30 and adapting in TRACK, a promoted set with h2 moved, then
                                h2 driven away from it by a second post-cursor of the TX FIR
                                under PRBS-31 traffic, a restore with ``ADAPT_FREEZE.H2``
                                clear (h2 from last-good) and one with it set (h2 from the
                                committed bank)
   test_counters     1321-1324  CHK_ERR_BITS, CHK_ERR_WORDS, ADC_SAT_CNT, TX_UNDERRUN_CNT and
                                BURST from a start value near 2^32 - 1
   test_access       3401-3405  TX_UNDERRUN_CNT deposited in a run of cycles without a host
                                word, counting on from the deposit; forced steps of taps 5 and 6
                                and the four levels with tap 5 and the levels frozen, and of two
                                taps at their clamps; taps 0 and 2 with m = 1 and the CDR loop
                                enabled; L(3), L(0) and c(0) with ``ADAPT_CTRL.MAIN_EN`` set; h2
                                up and down in STAGE0 with every other coefficient frozen. The
                                live bank of ``nt_top`` is compared in every cycle around each
                                step with the committed set stepped by the model's core rules
   ================  =========  ================================================================

Limits of the monitor and register tests
----------------------------------------

The reference channel scan must equal the model in every bin, and the model's
eye must have a peak within two bins of the bin of each of the four levels of
the committed set. The specification gives no shape for the eye.

A W1C cannot meet ``INT_STATUS.COMMIT_DONE`` after a plain commit, because the
commit write holds the APB port in the cycle that the W1C setup phase would
need. That meeting is tested with a commit held behind a restore instead.

Results
-------

The results below are those of the run of f255035. In that run the 58 cases
of these modules simulated 58,643 cycles in 158 s of test time, the longest
being ``test_snapshot::test_snapshot_readback`` with 7,770 cycles, and every
case passed.

.. table:: Monitor and register results (f255035)

   ===============  =====  ===========  ======  ================================================
   Module           Cases  Build        Result  Figures
   ===============  =====  ===========  ======  ================================================
   test_eye         5      64, one      pass    reference channel scan equal to the model,
                           full-size            with the four levels in bins 17, 27, 36 and 46
   test_burst       2      full-size    pass    --
   test_mse_snr     5      full-size    pass    MSE 965 to 1,029 and SNR 342 to 346 at 9 LSB of
                                                noise, MSE 115 to 119 and SNR 491 to 494 at 3
   test_irq         12     64, two      pass    each source set at the end of the cycle that
                           full-size            the specification gives, where it gives one
   test_meetings    22     64           pass    --
   test_snapshot    3      64           pass    h2 committed at 30 and promoted at 2, live
                                                h2 5 before the restores, which gave 2 with
                                                ``ADAPT_FREEZE.H2`` clear and 30 with it set
   test_counters    4      64, two      pass    --
                           full-size
   test_access      5      64           pass    --
   ===============  =====  ===========  ======  ================================================

Feature combination tests
=========================

The tests of ``test_probe`` run several features of the lane at once, where
the tests above take one feature, or one meeting of two requests, at a time.
CI runs the adaptation cases on the full-size top and the others on the
64-symbol top. Each test draws its stimulus from one seeded
NumPy generator. Expected values come from the models of ``nt_ref``,
``nt_ref_cdr`` and ``nt_ref_mon`` and from the register map, extended where
stated below.

Decoder model for close mode changes
------------------------------------

The decoder of the ``nt_ref`` lane model applies every validity rule of the
Lane Interface Specification (section Detector mode change) at any spacing. A
decoded word is valid only after a word decoded from the same path in the
cycle before, or as the first word decoded after reset, and an MLSE word is
never valid within D cycles of a decoded DFE word. The tests also list the
words on which the rule of a single seam, which drops only the first word
decoded after a seam cycle, would give another valid bit. The two differ on
the last MLSE word before a change when the mode changes twice 4 words apart
(DFE, MLSE, DFE, MLSE) or 3 and 4 words apart.

Register mirror
---------------

``test_probe_apb_traffic`` and ``test_probe_reset_loops`` predict every
register read at the setup cycle of the read, where the values visible in
cycle c are those after the end of cycle c - 1. The events are placed as
follows.

.. table:: Event timing of the register mirror

   ==============================  ================================================
   Event                           Effect
   ==============================  ================================================
   ``CMD.COMMIT`` access in t      banks change and ``COMMIT_DONE`` is set at the
                                   end of t + 1
   host gap in u, host source      ``TX_UNDERRUN_CNT`` rises at the end of u,
                                   ``TX_UNDERRUN`` is set at the end of u + 1
   rail sample in the word of t    ``ADC_SAT_CNT`` rises at the end of t + 2,
                                   ``ADC_SAT`` is set at the end of t + 3
   ``CMD.CLR_CNT`` access in c     counters cleared at the end of c
   W1C access in a                 strobed bits cleared at the end of a, unless set
                                   in a
   ``INT_ENABLE`` access in a      mask in force from a + 1
   ==============================  ================================================

``o_irq`` in cycle c must be high exactly when ``INT_STATUS`` and
``INT_ENABLE`` visible in cycle c - 1 share a set bit. ``STATUS.SIG_DET`` must
read 0 up to the end of the first 256-cycle signal-detect window and 1 from 6
cycles after it. Reads in between are not compared, because the specification
allows up to 4 cycles. A ``CMD.CLR_CNT`` is written only after 4 cycles
without rail samples or host gaps, and none follow it for 2 cycles, so no
count meets the clear (that meeting is in ``test_meetings``). The TX FIR taps
are drawn so that the DAC codes never saturate, so the near-end loopback gives
no rail sample. MSE and SNR are not predicted. After a reset the EYE, BURST
and counter registers must read zero. The COMMITTED and LASTGOOD banks are
predicted from the set as committed, because a commit copies the committed
bank to last-good, and LIVE from the set put in force. They differ for a set
in MLSE mode with h2 not zero, which LIVE shows in DFE mode while the loops
are off.

Timing loop model
-----------------

``test_probe_cdr_manual`` and ``test_probe_cdr_lock`` run the CDR with the
sequencer off and ``CTRL.CDR_EN`` set, and feed the loop filter and lock
detector of ``nt_ref_cdr`` with the error and decision words of the lane
model. The error word of the ADC word presented in cycle w enters ``nt_cdr``
in cycle w + 14. Its gains and gear are those in force in the next cycle, its
enable that of the cycle after, and its update shows on ``o_pi_code`` from
the third cycle after it entered, as the specification gives them (section
Loop filter). The slip step is off (``FD_STEP`` 0 in both profiles), so the
frequency step F is always zero. The lock flags change 3 cycles after the
last counted cycle of a window. Because a status registered in ``nt_regs``
can show one cycle later than the unit's own output, lock and ``LOL`` reads
within 3 cycles of a change in the model are not compared.

Adaptation loop model
---------------------

``test_probe_adapt_exact`` compares the LIVE bank during manual adaptation with
``nt_adapt_loops.run``, which returns the set after a given number of words.
A LIVE read with its setup in cycle s is compared with the model run over the
words presented up to cycle s, and the model places the first word that uses
a step of the window closing in cycle C in cycle C + 10. A word of a bank read
is compared only if the model gives it the same value at the first and the
last read of the bank. The window sums of the model were also recomputed from
the word records of ``nt_ref`` and the term table of the Adaptation Unit
document, and agree.

The loop model also takes a host commit whose set is live from a given cycle,
with the loops off before it, so ``test_probe_adapt_h2_mlse`` and
``test_probe_adapt_h2_drain`` start from a set committed in MLSE mode. The h2
probes poll the DFE register, which holds h1 and h2, and require the model run
to step h2.
The manual adaptation probes clear ``ADAPT_FREEZE.H2`` unless they name it,
and the loop model holds h2 only where it is named, so h2 adapts in both.
The probes run in stage 2 with ``DEAD_ZONE`` 8, ``TRK_DZ`` 1 and
``o_link_up`` low, so the loop model takes the plain tracking dead zone of 4
in every mode, and in DFE mode the DFE span rule acts only through its
transfer part. The model also runs cycle by cycle beside the bench, and from the cycle in which
it ends a pending switch the lane model decodes in MLSE mode, so that
``o_rx_valid`` is compared with the seam of that switch.

``test_probe_adapt_frozen_levels`` freezes the four levels and h2, so the
last group that moves the set is group 6 (h1 and a) or an earlier one. The window period
then depends on that group, as in section Loop timing of the Adaptation Unit
document, which the loop model follows.

Tests
-----

The tests are listed below.

.. table:: Feature combination tests (``test_probe``)

   =================================  ====  ===============================================================
   Test                               Seed  Stimulus and checks
   =================================  ====  ===============================================================
   test_probe_mode_seams              2101  random ADC words in -64 .. 63. First DFE, MLSE, DFE, MLSE
                                            committed 4 words apart, then twelve random DFE sets at random
                                            m, each with four to eight mode changes 4 to 24 words apart,
                                            committed with the MODE bit alone (PSTRB 0b0010) or with a new
                                            m, h1 or FFE tap, and ``RX_PRECODE`` and ``RX_INVERT`` changed
                                            between some of them. ``o_rx_valid`` in every cycle and every
                                            host word against the lane model with the decoder above,
                                            valid words in order and never repeated, changes 4 to 7 words
                                            apart all present and at least one word dropped by the
                                            D-cycle rule alone
   test_probe_apb_traffic             2102  3,000 random APB operations under traffic: reads of any
                                            mapped address, SHADOW writes with random strobes read back,
                                            commits, ``CTRL`` datapath fields and ``TX_FIR`` (also back to
                                            back), ``INT_ENABLE`` and W1C of ``INT_STATUS`` with random
                                            strobes, ``CMD`` writes with random strobes, ``CMD.CLR_CNT``
                                            alone or with ``CHK_RESEED`` or ``COMMIT``,
                                            ``CMD.SEQ_RESTART`` with ``SEQ_EN`` clear (the sequencer stays
                                            in IDLE), profile and other RW registers, RO writes and
                                            unmapped or unaligned accesses, on ADC words with rail samples
                                            and host words with gaps. Every read against the register
                                            mirror, ``o_irq`` in every cycle, ``o_prdata`` and
                                            ``o_pslverr`` zero outside access phases, and the DAC word,
                                            ``o_rx_valid`` and host words against the model
   test_probe_reset_loops             2103  the sequencer in near-end loopback on the fast profile with the
                                            checker, the eye scanner and every interrupt enabled, a SLICE
                                            and a ``PROF_CDR[0]`` write and an MLSE set in the shadow bank.
                                            Resets of 1 to 5 cycles in CDR, in STAGE0 or STAGE1, in
                                            TRACK, in LOS (``TX_FIR`` zeroed) and in CDR or STAGE0, with
                                            ``o_irq`` high before each. After each the first transfer
                                            completes in cycle 1 (a commit of the reset shadow bank or a
                                            SHADOW write), a random set in either mode is committed, the
                                            status registers and then the whole map are read back against
                                            the reset values and the mirror, and the host words,
                                            ``o_irq`` and the loop outputs are checked from cycle 0
   test_probe_restart_commit          2104  the sequencer as above with 128-cycle lock windows. In STAGE0,
                                            STAGE1 and twice in TRACK the host rewrites the shadow bank
                                            while the lane adapts (COMMITTED unchanged), then writes
                                            ``CMD.COMMIT`` and ``CMD.SEQ_RESTART`` in one ``CMD`` write, or
                                            the restart and the commit 4 cycles later, inside the drain.
                                            ``SEQ_STATUS.STATE`` is RESET in the 16 cycles after the
                                            restart and SIGDET in the 17th, ``o_link_up`` is low in the
                                            drain, every LIVE word read between two polls that show no
                                            adapting state equals the committed set (VGA code excepted),
                                            COMMITTED and LASTGOOD equal it, ``COMMIT_DONE`` is set, no
                                            ``ROLLBACK`` or ``FALLBACK``, and ``COMMIT_PEND`` is low
   test_probe_checker_seams           2105  PRBS-31 in near-end loopback with the checker on. 120 steps of
                                            mode changes (one, or two 4 words apart), ``TX_SRC`` and
                                            ``CHK_PAT`` changes, precoding on and off, ``CMD.CLR_CNT`` and
                                            ``CMD.CHK_RESEED`` alone and together, W1C of ``CHK_LOL``,
                                            ``CHK_CTRL.LIMIT`` changes and checker disables, each followed
                                            by back-to-back reads. ``STATUS.CHK_LOCK``, ``CHK_STATUS``,
                                            ``CHK_ERR_BITS``, ``CHK_ERR_WORDS``, ``INT_STATUS.CHK_LOL`` and
                                            ``BURST`` against the checker and burst models replayed over
                                            the model's host words
   test_probe_seq_disable             2106  the sequencer as above, three times: in TRACK with lock,
                                            ``CTRL.SEQ_EN`` cleared with the loop controls clear.
                                            ``SEQ_STATUS.STATE`` is TRACK at setup t + 1 and IDLE from
                                            t + 2, ``o_link_up`` falls at t + 2, no ``INT_STATUS`` event
                                            (no ``LOL`` from the disabled loop), ``CDR_STATUS`` lock clear,
                                            ``o_pi_code``, ``CDR_INTEG`` and SLICE unchanged over 200
                                            cycles, and LIVE unchanged between two reads of the bank.
                                            ``SEQ_EN`` set again at u: IDLE at u + 1, RESET from u + 2 to
                                            u + 17 and SIGDET at u + 18, in both read parities, and the
                                            lane back in TRACK
   test_probe_held_commit_seams       2107  random ADC words, ten rounds: a SHADOW write of MODE = MLSE and
                                            new VGA and CTLE codes, a commit in t with a forced restore or
                                            fallback in t + 1 (the commit held to t + 2), a SHADOW write of
                                            MODE = DFE in t + 2 that the held commit must not take, and
                                            commits of DFE and MLSE in t + 4 and t + 8, so the mode changes
                                            3 and 4 words apart. Host words, ``o_rx_valid``,
                                            ``o_vga_code`` and ``o_ctle_code`` against the model with the
                                            held commit one cycle late, every forced command seen on the
                                            net, and words dropped by the D-cycle rule alone
   test_probe_cdr_manual              2108  random ADC words, the CDR on. 160 steps of random commits in
                                            both modes, ``CDR_TRACK`` and ``PROFILE`` changes, random gains
                                            in ``PROF_CDR[0]`` and ``PROF_CDR[1]``, loopback and source
                                            changes, and the loop turned off and on. ``o_pi_code`` in
                                            every cycle against the model, and ``CDR_INTEG`` and
                                            ``CDR_STATUS.PI_CODE`` read while the loop is off
   test_probe_cdr_lock                2109  random lock thresholds, window and eye test, track gains. In a
                                            fixed order, the loopback set (eye open), a set with halved
                                            levels (eye closed), random words, the loopback word with
                                            noise near the eye threshold on the ADC port, and the loop
                                            off. ``STATUS.CDR_LOCK``, ``CDR_STATUS.LOCK`` and
                                            ``INT_STATUS.LOL`` polled against the lock detector model,
                                            with W1C of ``LOL`` at random, ``o_pi_code`` in every cycle
   test_probe_adapt_exact             2110  the reset set on the looped-back DAC word of a (-1, 14, 3, 1)
                                            TX FIR with 2 LSB of noise on the ADC port, ``ADAPT_EN`` set
                                            with the sequencer off (tracking gear), ``WIN`` 4 (256-word
                                            windows), dead zone 8 / 2, VGA frozen. ``LIVE.LEVEL[3]``, which
                                            steps in every window, polled every third cycle for 1,000
                                            cycles, then the LIVE bank read every 200 cycles, all against
                                            the loop model
   test_probe_adapt_frozen_levels     2111  as ``test_probe_adapt_exact`` with ``ADAPT_FREEZE.LEVELS`` and
                                            ``ADAPT_FREEZE.H2`` also set, so that no window is restarted
                                            by group 7. ``LIVE.A``
                                            polled for 1,400 cycles, then the LIVE bank, all against the
                                            loop model with the levels frozen, and at least three windows
                                            closing sooner than 2^8 + 26 cycles after the one before
   test_probe_adapt_h2                2112  as ``test_probe_adapt_exact`` with the DFE register polled for
                                            1,400 cycles, h2 stepping in DFE mode as a tap in force
   test_probe_adapt_h2_mlse           2113  TX FIR (-1, 13, 3, 3), a set in MLSE mode with c(1) = 160, levels
                                            (-390, -130, 130, 390), h1, a and h2 zero committed before the
                                            loops start, c(3) frozen, the DFE register polled for 1,400
                                            cycles, h1 and h2 stepping as inactive taps on every eighth
                                            symbol
   test_probe_adapt_h2_drain          2114  as above with h2 = 4 committed: the live set runs in DFE
                                            mode while h2 steps down to zero at one LSB a window, against
                                            its terms, which raise it on this channel, except on windows
                                            on which h2 waits for c(4) in the model, then in MLSE mode.
                                            The DFE register polls against the model, ``o_rx_valid`` in
                                            every cycle with the seam of the DFE to MLSE switch in the
                                            cycle in which the model reaches h2 = 0, h2 = 0 in the model at
                                            that switch (h2 adapts again in MLSE mode after it), and
                                            CFG.MODE of LIVE and COMMITTED read MLSE at the end
   test_probe_adapt_transfer_outward  2115  TX FIR (-1, 13, 3, -2), a DFE set with c(1) = 12, c(2) = 160,
                                            T = c(4) = +2, h1 = 30, h2 = 0 and levels (-390, -130, 130,
                                            390) committed before the loops start, h2 free, dead zone
                                            16 / 2. T is pulled outward while h2 takes over the second
                                            post-cursor. ``LIVE.FFE_TAP[4]`` polled for 4,300 cycles, then
                                            the LIVE bank, all against the loop model, whose record holds
                                            windows with T > 0 both in the hold band and beyond four
                                            times the bound
   =================================  ====  ===============================================================

The sensitivity of the checks was tried on copies of the test module with
one expectation moved: ``COMMIT_DONE`` and ``ADC_SAT`` one cycle late, the
first-word-after-a-seam rule dropped from the decoder, the held commit on
time, the IDLE state one cycle late, the gains of a vote word one cycle late
or its enable one cycle early, the lock window doubled and the eye threshold
raised by 30. Each copy failed its test. The copies are not part of CI and
were not run on f255035.

Results
-------

The results below are those of the run of f255035.

.. table:: Feature combination results (f255035)

   =================================  =========  ======  ======  =============================================
   Test                               Build      Result  Cycles  Figures
   =================================  =========  ======  ======  =============================================
   test_probe_mode_seams              64         pass    2,367   81 mode changes, one word dropped by the
                                                                 D-cycle rule alone
   test_probe_apb_traffic             64         pass    11,112  2,232 reads and 11,108 ``o_irq`` cycles
                                                                 checked, 207 commits
   test_probe_reset_loops             64         pass    5,263   five resets, 1,570 reads checked
   test_probe_restart_commit          64         pass    2,336   all 32 LIVE words read before STAGE0 in each
                                                                 of the four cases
   test_probe_checker_seams           64         pass    2,794   1,205 checker reads, 31 losses of lock, 346
                                                                 words ending bursts
   test_probe_seq_disable             64         pass    4,053   three disables in TRACK
   test_probe_held_commit_seams       64         pass    1,374   ten held commits, ten words dropped by the
                                                                 D-cycle rule alone
   test_probe_cdr_manual              64         pass    2,867   2,584 loop updates, all 128 codes
   test_probe_cdr_lock                64         pass    4,401   1,705 lock reads compared, 8 locks and 6
                                                                 losses of lock in the model
   test_probe_adapt_exact             full-size  pass    3,603   L(3) steps first read at 284, 566 and 848
                                                                 against 282, 564 and 846 in the model
                                                                 (polls every second and third cycle), 275
                                                                 LIVE reads compared
   test_probe_adapt_frozen_levels     full-size  pass    4,005   ``LIVE.A`` steps first read at 557, 839,
                                                                 1,121 and 1,400 against 557, 838, 1,119 and
                                                                 1,400 in the model (polls every third
                                                                 cycle), 300 LIVE reads compared, model
                                                                 windows 276 then 281 cycles apart
   test_probe_adapt_h2                full-size  pass    4,005   DFE register steps first read at 284, 563,
                                                                 566, 848, 1,127 and 1,130 against 282, 563,
                                                                 564, 846, 1,127 and 1,128 in the model, h1
                                                                 and h2 stepping one cycle apart, 295 LIVE
                                                                 reads compared
   test_probe_adapt_h2_mlse           full-size  pass    4,005   h1 steps in the model at 352, 634, 916 and
                                                                 1,198 and h2 steps one cycle later, first
                                                                 read at 353, 635, 917 and 1,199 (polls
                                                                 every third cycle), 286 LIVE reads compared
   test_probe_adapt_h2_drain          full-size  pass    4,009   h2 read 3, 2, 1 and 0 from cycles 353,
                                                                 635, 917 and 1,199 as in the model, which
                                                                 switches to MLSE mode in cycle 1,199 with
                                                                 h2 = 0 and ends with h2 = 9, 285 LIVE
                                                                 reads compared
   test_probe_adapt_transfer_outward  full-size  pass    6,904   T read 3 to 11 and back to 7 from cycles
                                                                 345 to 4,293 against 345 to 4,292 in the
                                                                 model (polls every third cycle), 300 LIVE
                                                                 reads compared. Model windows with T > 0:
                                                                 five in the hold band, nine beyond four
                                                                 times the bound
   =================================  =========  ======  ======  =============================================

The nine cases on the 64-symbol top took 122 s of test time together, the
longest being ``test_probe_apb_traffic`` with 38 s, and the six adaptation
cases on the full-size top took 27 to 108 s each.

Visit round tests
=================

The tests of ``test_visit_round`` place a host commit, a restore or a
fallback in a chosen cycle of a visit round of the update engine (Adaptation
Unit document, section Update engine) and compare the lane with the closed
lane model ``nt_ref_closed`` in every cycle. A commit is requested with
``CMD.COMMIT``, and a restore or fallback is forced on the ``snap`` net for one
cycle (Nitre-DSP Lane Interface Specification, section Test access). The model
takes the forced command in place of the sequencer's own for the banks, the
CDR and the slices, while its sequencer decides on its own command, as the
design's sequencer does.

Placement
---------

The bench predicts the close C of the next window from the word count of the
model and places the request so that the bank changes in cycle C + k. Here
k = 0 is the close itself, k = 1 + g is the visit of group g and k = 9 is the
cycle after the round. The landing cycle is checked against the close that the
model records. A request that lands elsewhere, or at k = 1 to 8 with no group
visit of the model pending in its cycle, is placed again in a later round, up
to three times. The step request that the model holds for the next cycle is
dropped at a reset, as the design's is.

Checks
------

The host word, ``o_pi_code``, ``o_vga_code``, ``o_ctle_code`` and
``o_link_up`` are compared with the model in every cycle, and so are the live
and last-good banks (``live_bank`` and ``lastgood_bank`` below ``nt_top``). In
every cycle without a bank request the step request at the bank core
(``u_adapt.step_valid``, ``step_up`` and ``step_down``) is compared with the
request of the model's engine. After the bank request all 32 LIVE words are
read back to back, and a read must return the model's word of its setup or
its access cycle. The manual test also reads LIVE, LASTGOOD and COMMITTED once
adaptation is off. Mismatches are collected for each placement, and the lane
is reset (manual) or brought up again (sequencer) after a placement that left
it apart from the model.

The tests are listed below.

.. table:: Visit round tests (``test_visit_round``)

   ==========================  ====  ===============================================================
   Test                        Seed  Stimulus
   ==========================  ====  ===============================================================
   test_visit_round_manual     2301  reference channel, its set committed, manual adaptation
                                     (``CTRL.ADAPT_EN``) with ``PROF_ADAPT[0].WIN`` 0,
                                     ``DEAD_ZONE`` 1 and ``TRK_WIN`` 0, CDR off. Commit, restore
                                     and fallback at every k from 0 to 9, each after a reset
   test_visit_round_sequencer  2302  cold start under the sequencer with the fast profile, as in
                                     the fault campaign. Commit, restore and fallback at k = 1, 4,
                                     8 and 9 in each of STAGE0, STAGE1 and TRACK
   ==========================  ====  ===============================================================

Results
-------

The results below are those of the run of f255035, which took both tests on
the 64-symbol top.

.. table:: Visit round results (f255035)

   ==========================  ======  =======
   Test                        Result  Cycles
   ==========================  ======  =======
   test_visit_round_manual     pass    10,364
   test_visit_round_sequencer  pass    88,057
   ==========================  ======  =======

Every placement of both tests matched the model in every cycle, including the
banks, the step requests at the bank core and the LIVE reads. The manual test
placed all 30 requests, and the sequencer test its 36, three of them placed
again in a later round. Each request at k = 1 + g landed with the visits of
groups g to 7 of the model pending, so it ended a round with 8 - g visits
left, and the requests at k = 0 and 9 had none.

Line rate tests
===============

The tests below drive the rate change and measure the figures of R212. The
rate change tests run on the 64-symbol top in CI. ``test_rate_figures``
measures targets and runs on the full-size top.

.. table:: Line rate tests

   ==================  =========  =============================================================
   Module              Seeds      Content
   ==================  =========  =============================================================
   test_rate           2601-2613  changes R106 to R212 and back twice in loopback under host
                                  traffic; ``CTRL.RATE`` written back in s + 1 (a restart in
                                  the old rate), in s + 3 (a second change from s + 5) and in
                                  the lane reset cycle (its access phase waits); ``STATUS.RATE``
                                  and ``STATUS.RATE_CHANGE`` read in every cycle of changes
                                  both ways; a SHADOW write with its access phase in the lane
                                  reset cycle and in the first cycle after the change, and the
                                  live, committed and last-good banks at the reset set of the
                                  new rate; a commit with its access phase in every cycle from
                                  s + 1 to s + 6 both ways and in cycle s of a change that
                                  follows another, applied once; a reset in every cycle of a
                                  change both ways with an APB access in the first cycle after
                                  it; a restore, a fallback and a preset load forced in every
                                  cycle from s + 1 to s + 5 both ways after a host commit in
                                  the old rate, the banks then at the reset set of the new
                                  rate (P1 of its ladder after a load in s + 5) and no
                                  ``INT_STATUS`` event from the lane reset cycle; the idle half
                                  of the inputs at random, at the rails and at zero; host words
                                  offered in every cycle through changes, ``TX_UNDERRUN_CNT``
                                  zero and no ``INT_STATUS.TX_UNDERRUN`` after the DRAIN
                                  cycles, one underrun counted after; a fixed set
                                  on the channel models through changes to R212 and back, with
                                  the closed lane model compared in every cycle, once with the
                                  CDR loop enabled and the code away from 0 at each change; the
                                  CDR loop in tracking on random ADC words of full range and
                                  changes both ways with the code at least 8 steps from 0, the
                                  code moving at most one step in every cycle out of reset and
                                  equal in s + 4 and s + 5. Every host word taken leaves
                                  ``o_dac_data`` exactly once, in order and in its own rate
                                  (checked from the DAC codes with the main FIR tap alone,
                                  apart from the model)
   test_rate_checker   3407       a checker locked on PRBS-31 in loopback with ``CHK_CTRL.LIMIT``
                                  0 and 15 through changes to R212 and back: no
                                  ``INT_STATUS.CHK_LOL`` and ``o_irq`` low through each change,
                                  ``STATUS.CHK_LOCK`` clear and ``CHK_ERR_BITS`` zero after it
   test_rate_events    3501-3507  with one ``INT_ENABLE`` bit set, ``INT_STATUS`` read after
                                  every change and ``o_irq`` low in every cycle: the PRBS-31
                                  checker locked on Gray-mapped ADC words, a change each way
                                  with ``CHK_CTRL.LIMIT`` 0 and with every limit from 1 to 15,
                                  the lock read after each lane reset against the checker
                                  model restarted there; signal detect, the CDR lock, the rail
                                  count and the divergence guard, each with 16-cycle windows
                                  and changes both ways at each of the 16 window phases, with
                                  the lock or flag in force before each change and an event
                                  of the source itself seen at the end
   test_rate_faults    2671-2673  a host set of the old rate committed, a change both ways,
                                  then a stuck slice and a tap walked to a diverged value
                                  after TRACK until the restores end in a fallback; the VGA
                                  and CTLE codes of the old set never in force from s + 5 and
                                  no bank holding it; link-up in R106, changes to R212 and
                                  back with the sequencer running, every host word while
                                  ``o_link_up`` is high a PRBS-31 word (s(n) = s(n-31) xor
                                  s(n-28) over its active bits), at least 500 after each
                                  change within 6,000 cycles of TRACK
   test_rate_figures   2651-2654  latency per symbol in R106 and in R212 at m = 0 and 7 in both
                                  modes and with h1 = h2 = 20, at the first, middle and last
                                  active samples, the same after three resets, within 16 and
                                  22 cycles; a fixed DFE and a fixed MLSE set in R212 on the
                                  25 dB channel of that rate for 400 words, every host word
                                  equal to the lane model of R212 on the same ADC words, SER
                                  at most 1e-2 (a smoke test, the 1.2x figure is
                                  ``test_ser``'s)
   ==================  =========  =============================================================

In the external loopback of ``test_rate_faults`` the ADC phase does not
follow the PI code, and a stuck slice alone takes neither the lock nor the
signal, so it forces no restore there. The tap walk of the fault campaign is
added to every injection for that reason. The recovery time is the
campaign's figure and is not checked here.

Results
-------

Every case of the line rate modules passed in the run of f255035, as listed
below.

.. table:: Line rate results (f255035)

   ==================  =====  =========  ======  ==============================================
   Module              Cases  Build      Result  Figures
   ==================  =====  =========  ======  ==============================================
   test_rate           12     64         pass    ``o_pi_code`` 120 in the lane reset cycle of a
                                                 change each way
   test_rate_checker   1      64         pass    --
   test_rate_events    7      64         pass    --
   test_rate_faults    3      64         pass    after the change to R106 slice 18 stuck at -32
                                                 and tap 7 walked to -361, after the change to
                                                 R212 slice 16 at 106 and tap 16 walked to
                                                 382, with 3 rollbacks and one fallback
                                                 counted in each
   test_rate_figures   4      full-size  pass    worst latency 15 cycles in DFE mode and 21 in
                                                 MLSE mode in both rates, and in R212 19 symbol
                                                 errors in DFE mode and 13 in MLSE mode in
                                                 128,000 symbols, every host word equal to the
                                                 lane model of R212
   ==================  =====  =========  ======  ==============================================

Unit testbenches and harness simulations
========================================

Three units have a testbench of their own, which drives the ports of the unit
with cocotb on Verilator and compares every output word with a reference:
``nt_lbdfe`` with a serial two-tap DFE written in the testbench, at full size
and in its layout form of two segments of 6 symbols, ``nt_mlse`` with the
sequence detector of the model and a serial Viterbi search, and ``nt_cdr``
with a cycle model built from ``nt_ref_cdr`` (section `Clock recovery
tests`_). The proof harnesses of ``make formal`` also run as simulations on
random stimulus, so that their concurrent assertions run in Verilator. A case
whose name ends in ``_r106`` or ``_r212`` runs in that rate.

.. table:: Unit testbenches and harness simulations

   ================  ==========  ==============================================================
   Module            Seeds       Content
   ================  ==========  ==============================================================
   test_lbdfe        in each     random sets on every word and held for 40 words in both modes
                     case        on channel, uniform and edge words, every seed pair carried
                                 across gaps, h1 and h2 at -512 and 511 together, h1 = 511 and
                                 h2 = 200 with F(3, 3) = 2,133 and an error of -1,703, h2 = 0
                                 against the one-tap DFE, levels out of order, y at both rails,
                                 invalid words, resets with words in every stage, every pair at
                                 the end of the lower half, and rate changes in reset
   test_mlse_unit    in each     random sets on every word and held, uniform words, set changes
                     case        under traffic, resets under traffic, a set in the reset cycle,
                                 the tail carried across words, and rate changes in reset, the
                                 words in flight dropped and the first word of the new rate
                                 started from a zero warm-up
   test_txwords      4101        host traffic with gaps and resets, and rates and
                                 configurations changed in reset, through the harness of
                                 ``nt_tx_words``
   test_seam         4201        single mode changes, bursts of close changes, resets and both
                                 rates through the harness of ``nt_dec_seam``
   test_seqprog      4301, 4302  random loop status in spells with restarts and resets through
                                 the harness of ``nt_seq_progress``, and every output of
                                 ``nt_seq`` against the sequencer model in every cycle on random
                                 inputs, also with small timeouts. Directed cases of the preset
                                 search: timeouts per load of min(max(N, 1), MAX_ROLLBACK + 1),
                                 a load for each STAGE1 timeout and for a loss of lock in TRACK
                                 before the lane settles, a round of fit rejections, the edges
                                 of the fit window (5 codes below and 7 above fit, 6 and 8
                                 rejected), a rejection in CDR, two tries, the search off with
                                 a host set, and the fit count cleared by a failed CDR try
   test_commit_bank  4401        commits that meet restores, fallbacks and rate changes on the
                                 shadow and committed banks of the harness of ``nt_commit``
   test_rate_seam    4501        rate requests in every phase of a change, with resets, through
                                 the harness of ``nt_rate_seam``, against a scoreboard of the
                                 host words
   ================  ==========  ==============================================================

Results
-------

Every case of these modules passed in the run of f255035: 23 cases of
``test_lbdfe`` on each of its two builds, 15 of ``test_mlse_unit``, 12 of
``test_seqprog`` and the one case of each other harness simulation. The
results of the unit testbench of ``nt_cdr`` are in section `Closed-loop and
accuracy tests`_.

Coverage
========

``make coverage`` measures line and branch coverage of ``rtl/`` and the cover
points below over one run of every top-level and unit test. ``make test`` runs
the tests on coverage builds (Verilator ``--coverage-line`` and
``--coverage-user``), so the suite runs once in CI and ``make coverage`` only
merges and checks. Each test case runs as its own simulation and leaves its
own coverage file. The coverage counters slow the simulation at the -O1 of
the plain build, so the coverage build is compiled at -O2, which wins that
time back, while a second run of the suite would double the test time.

Measures
--------

The measures and their targets are listed below.

.. table:: Coverage measures

   ============  ============================================================  ==========
   Measure       Counted                                                       Target
   ============  ============================================================  ==========
   Line          every statement block of an ``rtl/`` file that Verilator      90 %
                 instruments, merged over the full-size and 64-symbol tops
                 and the unit testbenches and harness simulations of
                 section `Unit testbenches and harness simulations`_
   Branch        every arm of an if, case and conditional operator in          90 %
                 ``rtl/``
   Cover points  every point of the table below                                all hit
   ============  ============================================================  ==========

Code in a generate branch that no build elaborates has no points and does not
count. Testbench files and ``dv/cover`` are not counted in the line and branch
figures.

Every exclusion is a row of ``dv/cover/exclusions.tsv`` with the file, the
statement text, the kind (line, branch, both, or a whole function) and its
reason. The rows cover three cases: constant functions that Verilator
evaluates at elaboration to build a table, function branches that end in a
return (Verilator 5.052 counts no hit on them, as a four-line function called
400 times shows), and assertion-only code that runs only when the design is
wrong. The target fails on a figure below its target, a cover point not hit,
an exclusion row that matches no point, a test case without its coverage file,
a missing coverage report or a line of one that cannot be parsed. A cover point
that the known issues of the Nitre-DSP README name as ``cover:NAME``, with the reason it
is not hit, is reported as KNOWN instead, in the same way as a known failing
test, and a listed name that matches no cover point fails the target.

Cover points
------------

The cover points are SystemVerilog cover properties in ``dv/cover``, bound
into ``nt_top``, so no RTL file carries them. They read the unit ports where a
port shows the event and named internal signals only for requests that no port
shows. The points are listed below.

.. table:: Cover points

   ====================  ======  ===============================================================
   Group                 Points  Condition
   ====================  ======  ===============================================================
   Seed across words     4       two valid DFE words in a row in DFE mode with h1 not zero, one
                                 point per level of the last active decision of the first word
   Seed pair             16      the same with h2 also not zero, one point per pair of the last
                                 two active decisions of the first word
   PI code wrap          2       ``o_pi_code`` from 127 to 0 and from 0 to 127 while the
                                 adaptation is enabled
   Maximum DFE tap       2       h1 at +511 or -512 in DFE mode for 16 host words, with receive
                                 precoding on and off
   Commit under traffic  1       a host commit applied with host words valid in both directions
   Sequencer restart     1       ``CMD.SEQ_RESTART`` in STAGE0, STAGE1 or TRACK with the
                                 adaptation enabled
   Sequencer states      9       every state of ``SEQ_STATUS.STATE``
   Transitions           29      every row of the sequencer's transition table, each timeout and
                                 rollback to the same state, a fallback, a disable, a restart,
                                 and a restore from STAGE1 into STAGE0 by the stall, before the
                                 stage timeout
   Detector mode         2       DFE to MLSE and MLSE to DFE on consecutive valid words
   Second tap            4       h2 at 511 and at -512 in the live bank, a pending switch to MLSE
                                 mode entered, and the switch at the end of a drain with a
                                 valid host word
   DFE span              6       the transfer of T = c(m + 3) stepping toward zero and away
                                 from zero, the pair part withholding a step of c(m + 2) and
                                 of c(m + 3), and the reversal part dropping a request of h1
                                 and of an FFE tap
   Preset search         5       a preset load applied, a load decided in place of a restore in
                                 STAGE0, STAGE1 or tracking, a load decided in VGA for a fit
                                 rejection, the search ending by settling in tracking, the
                                 search ending by a host commit
   Requests that meet    10      restore and commit, restore and step, commit and step, all
                                 three, fallback and commit, fallback and step, commit and
                                 capture or promote, APB slice write and slice step, hardware
                                 set and write-one-to-clear of one ``INT_STATUS`` bit,
                                 ``CMD.CLR_CNT`` and an ``ADC_SAT_CNT`` increment
   Faults                3       entry into LOS, one slice holding one code in all its active
                                 samples for 64 words, ``STATUS.DIVERGED`` rising
   Line rate             16      a valid host word in each rate, a change up and down, a
                                 restart in the same rate, a change starting with host words
                                 valid, a commit request, restore, fallback and preset load
                                 during a change, a held commit applied as the change ends, a
                                 reset during a change, a restore, a fallback and TRACK in
                                 R212, and a lane reset cycle with ``o_pi_code`` not zero
   Eye bins              64      a stored window of the bin with a count above zero
   Burst bins            16      a rise of the ``BURST`` count
   PRBS checker          2       lock set and a loss-of-lock pulse
   PSLVERR               5       unaligned read, unaligned write, unmapped read, unmapped write,
                                 write to a read-only register
   ====================  ======  ===============================================================

Two meetings of the section Requests that meet have no point, because the
sequencer never issues them: a promote and a capture in one cycle, and a
promote with no candidate captured (the candidate rules issue a promote only
while a candidate is pending and a capture only while none is).

Results
-------

The figures below were measured by ``make coverage`` in the ``bash .ci/run``
of f255035, over its 384 test cases: 131 on the full-size top, 143 on the
64-symbol top, and 110 of the unit testbenches and harness simulations. The 8
exclusion rows removed 34 points. The figures before exclusions were not
recorded in that run.

.. table:: Coverage results (``make coverage``, f255035)

   ============  ===================  ==========
   Measure       After exclusions     Target
   ============  ===================  ==========
   Line          2,682 of 2,690       90 %
                 (99.7 %)
   Branch        2,335 of 2,366       90 %
                 (98.7 %)
   Cover points  197 of 197           all hit
   ============  ===================  ==========

No cover point is listed as known.

Fault recovery tests
====================

These tests run the sequencer on the 25 dB channel of the closed-loop tests,
from a cold start. The far-end transmitter sends PRBS-31 with noise of 0.02 TX
units RMS, so a recovered lane must be error-free. The testbench commits the
quantized DFE set of the accuracy operating point (CTLE code 8, VGA code 32,
m = 1) and starts the sequencer on the fast-acquire profile. The register
settings that differ from reset are listed below, and every other field keeps
its reset value.

.. table:: Register settings of the fault recovery tests

   ============================  ======  ==============================================
   Field                         Value   Reason
   ============================  ======  ==============================================
   ``CTRL.PROFILE``              1       fast-acquire profile, reset profile values
   ``CDR_LOCK1.WIN``             2       64-cycle lock windows, as in the clock
                                         recovery tests, in ``test_faults`` only.
                                         The campaign keeps the reset 4
   ``GUARD.MSE_LIMIT``           512     about 7 dB above the settled MSE of 100
   ``CTRL.TX_SRC``               3       the near-end transmitter is not looked at
   ``CTRL.CHK_EN``, ``CHK_PAT``  1, 1    on-chip checker on PRBS-31, not judged
   ``CTRL.SEQ_EN``               1       written last
   ============================  ======  ==============================================

The testbench compares every host word with the far-end stream as it arrives
and keeps only the far-end symbols that a search can still reach, so long runs
stay small. A word is aligned by a search within 4,096 symbols of the receive
latency (16 cycles), because the phase can move by hundreds of UI while the
loop acquires. A slip is searched within 128 symbols, and eight bad words in a
row start a new search.
A cycle is good when ``o_link_up`` is high and its host word has no symbol
error. The lane has recovered at the first cycle of 1,280 good cycles in a row
(a 256-word error-free window and 1,024 cycles of settling). The recovery time
runs from the last cycle of the fault to that cycle, and the requirements
bound it at 30,000 cycles. A background read of ``SEQ_STATUS`` every 32
cycles gives the state trace and the counts. Every test has a cycle watchdog
at the sum of its waits, so a hang fails the run.

Faults
------

Faults are planted through the ADC model or through the forced step request
of the test access of the Lane Interface Specification, never through a
register of the block. The kinds are listed below.

.. table:: Fault kinds

   ========  ====================================================================
   Kind      How it is planted
   ========  ====================================================================
   loss      the ADC model drops the signal and keeps its noise
   stuck     the ADC model holds every sample of one slice at one code
   tap       in every cycle of the fault in which one FFE tap of the live bank
             differs from the drawn value, the testbench forces
             ``u_adapt.step_valid`` and one bit of ``u_adapt.step_up`` or
             ``step_down``, so the tap walks to the value at one LSB per cycle
             and is held there. A target with a step in place of a value
             (``step=1``) forces ``step_valid`` and the bit of ``step_up`` in
             every cycle of the fault, whatever the tap holds
   ========  ====================================================================

The forced step enters the live bank of ``nt_adapt`` like an adaptation step,
so the divergence guard, the snapshots and LIVE all see the diverged tap. The
engine's own request is replaced in the cycles of a forced step, and a restore
or fallback drops the forced step of its cycle as it drops any step. The
forcing goes on after a restore until the fault ends, so the tap walks back to
the drawn value. No drawn value is at the clamp, so the guard flags these
injections through its MSE test, and its level and clamp tests see the tap but
do not fire.

Campaign
--------

The campaign holds the twenty injections of the third use case and the
offset runs below. The list ``dv/tests/cases/fault_campaign.txt`` was drawn
by ``draw_fault_campaign.py`` beside it (seed 1109 for runs a to d, seed 1110
for runs f to i), and a new draw only adds rows. It gives each injection's
run, far-end offset, detector mode, start, kind, anchor, cycle (the delay
from the anchor), length and target. A signal loss lasts 2,000 cycles. A stuck slice lasts 500 to 6,000 cycles, and
the held one 12,000 to 16,000 cycles, past the sequencer's own recovery
attempts. A tap is forced for 500 to 4,000 cycles to a value of 200 to 511 in
magnitude. The anchors are listed below.

.. table:: Campaign anchors

   ================  ==============================================================
   Anchor            The fault starts
   ================  ==============================================================
   track             cycle cycles after the lane recovered from the injection before
                     (or from the cold start), 0 to 12,000, so that about half the
                     faults come after the first promotion (6,144 cycles into TRACK)
   held              as track, with the stuck slice held past the recovery attempts
   acquire:STATE     cycle cycles after the first poll that shows STATE during the
                     cold start
   rollback          cycle cycles after the first poll that shows the restore of the
                     injection before, which is then not waited for
   commit            cycle cycles after the access phase of a ``CMD.COMMIT`` that
                     recommits the committed set
   settled           cycle cycles, 0 to 2,000, after the first poll that shows TRACK
                     with ``SEQ_STATUS.SEARCH`` clear while ``o_link_up`` is high
   ================  ==============================================================

Runs a to e start as in section `Fault recovery tests`_ (start ``commit``).
Runs f to i check the recovery at the offsets of the lock range from a lane
that comes up alone (start ``reset``). The ADC model adds uniform noise of
+/-4 LSB at its quantizer input in place of the Gaussian input noise. After
reset one ``CTRL`` write sets ``SEQ_EN``, ``PROFILE`` (fast-acquire),
``CHK_EN`` and ``CHK_PAT``, and every other register keeps its reset value.
In MLSE mode the testbench first commits the reset set with ``CFG.MODE`` set,
which also clears the preset flag. Each offset run holds one injection, a
forced step up of one FFE tap c(k), k drawn from 5 to 12, in each of 600
cycles from the anchor ``settled``. The 30,000-cycle bound applies to these
runs as to the others.

The campaign runs as six test modules. Runs a to d hold five injections each
and run e one, and each has a module of its own. ``test_fault_campaign_f``
holds runs f to i as four cases, and every case runs as its own simulation,
so that they run side by side. ``make fault-campaign`` runs the six modules
alone, and ``make test`` runs them with the rest. Each injection's record (fault cycles,
rollbacks, fallbacks and timeouts from ``SEQ_STATUS``, recovery cycle and
state trace) goes to ``fault_campaign.json`` in the module's run folder.

.. table:: Campaign modules

   ======================  ====  ======  ==============================================
   Module                  Seed  Offset  Injections with a fixed anchor
   ======================  ====  ======  ==============================================
   test_fault_campaign_a   911   0       loss during acquisition, held stuck slice,
                                         loss during a host commit
   test_fault_campaign_b   912   0       loss during the rollback of a loss
   test_fault_campaign_c   913   +90     --
   test_fault_campaign_d   914   -90     --
   test_fault_campaign_e   913   +90     --
   ======================  ====  ======  ==============================================

The cases of the offset runs are listed below.

.. table:: Cases of test_fault_campaign_f

   ======================  ====  ======  ====  ==============================
   Case                    Seed  Offset  Mode  Injection
   ======================  ====  ======  ====  ==============================
   test_fault_campaign_f   915   +50     DFE   forced step up of c(10)
   test_fault_campaign_g   916   -50     MLSE  forced step up of c(12)
   test_fault_campaign_h   917   +90     MLSE  forced step up of c(8)
   test_fault_campaign_i   918   -90     DFE   forced step up of c(12)
   ======================  ====  ======  ====  ==============================

Snapshots, recurring faults and restarts
----------------------------------------

``test_faults`` holds three more tests on the same bench. Their snapshot timing
follows the sequencer rules: with the first TRACK cycle at t0 (the first cycle
with ``o_link_up`` high), capture k comes at t0 + k I and its promotion P
cycles later, with I = ``snap_interval`` x 256 and P the clean period.

.. table:: Fault recovery tests in test_faults

   ==============================  ====  ===============================================================
   Test                            Seed  Stimulus and checks
   ==============================  ====  ===============================================================
   test_fault_before_capture       907   I = 1,024 and P = 544 (``MON_CTRL.MSE_WIN`` 2). After the first
                                         promotion (LASTGOOD read back different from COMMITTED), a
                                         600-cycle signal loss starts P / 2 into the clean period of the
                                         next candidate. After the next promotion, with LIVE moved from
                                         LASTGOOD, the signal is cut to a quarter for 400 cycles from 8
                                         cycles before the next capture, less than the 20 cycles from
                                         the ADC port to the first health flag. A rollback must follow,
                                         LASTGOOD must keep the set promoted before each fault past the
                                         promotion time of the candidate, and the lane must recover
   test_recurring_fault_fallback   909   a 600-cycle signal loss 64 cycles after every TRACK entry, with
                                         ``SEQ_CTRL.MAX_ROLLBACK`` 4. The first rollback that finds 4
                                         restores since the cold start must be a fallback, LASTGOOD must
                                         then equal COMMITTED and the lane must recover. After one clean
                                         period and one interval in TRACK the next loss must restore
   test_restart_mid_adaptation     910   ``CMD.SEQ_RESTART`` 1,000 cycles into STAGE0, then into STAGE1
                                         of the reacquisition, then inside the clean period of a pending
                                         candidate in TRACK, then with its access phase in the cycle
                                         that decides a promotion (LASTGOOD unchanged) and in the cycle
                                         of the promote pulse (LASTGOOD promoted), and a 3-cycle reset
                                         700 cycles into STAGE1, all under traffic. After a restart
                                         ``o_link_up`` and ``STATUS.LINK_UP`` are low and the counts
                                         unchanged. LIVE, read from 3 cycles after the restart, must not
                                         change in any field but the VGA code until CDR, LASTGOOD must
                                         not change, and the pending candidate must not be promoted.
                                         After the reset LIVE, COMMITTED and LASTGOOD read the reset set
                                         and ``SEQ_STATUS`` is zero, LIVE stays so for 600 cycles, and
                                         the lane comes up again
   ==============================  ====  ===============================================================

Results
-------

The results below are those of the run of f255035, which took the campaign
modules on the full-size ``nt_top``. The closed lane model was equal to the
lane in every cycle of every run. Cycles count from the first reset cycle.
Rollbacks, fallbacks and timeouts are the changes of the ``SEQ_STATUS``
counts from the fault start to the recovery, and the recovery is counted from
the last faulted cycle.

.. table:: Campaign results (``test_fault_campaign_a`` to ``_f``, f255035)

   ====  ======  ====  =====  ================  ======  ======  =========  =========  ========  ========
   Inj.  Offset  Mode  Kind   Anchor            Start   Length  Rollbacks  Fallbacks  Timeouts  Recovery
   ====  ======  ====  =====  ================  ======  ======  =========  =========  ========  ========
   a1    0       DFE   loss   acquire:STAGE0    2,820   2,000   1          0          0         10,068
   a2    0       DFE   stuck  held              24,619  12,119  1          0          0         2,198
   a3    0       DFE   tap    track             41,193  2,217   3          0          1         13,974
   a4    0       DFE   loss   commit            58,928  2,000   0          1          0         5,160
   a5    0       DFE   loss   track             76,969  2,000   1          0          0         5,295
   b1    0       DFE   loss   track             18,751  2,000   1          0          0         6,681
   b2    0       DFE   loss   track             32,112  2,000   --         --         --        with b3
   b3    0       DFE   loss   rollback          34,645  2,000   1          0          0         5,379
   b4    0       DFE   stuck  track             48,142  1,221   1          0          0         3,909
   b5    0       DFE   tap    track             56,256  2,397   3          0          1         18,171
   c1    +90     DFE   stuck  track             18,322  2,639   1          0          0         3,639
   c2    +90     DFE   loss   track             28,055  2,000   2          0          0         5,569
   c3    +90     DFE   loss   track             41,582  2,000   2          0          0         5,610
   c4    +90     DFE   stuck  track             58,432  5,061   0          0          0         14
   c5    +90     DFE   stuck  track             73,401  1,914   1          0          0         3,557
   d1    -90     DFE   loss   track             13,035  2,000   1          0          0         5,997
   d2    -90     DFE   tap    track             24,462  1,754   3          0          1         13,504
   d3    -90     DFE   loss   track             53,003  2,000   1          0          0         6,221
   d4    -90     DFE   stuck  track             70,826  5,887   1          0          0         2,159
   d5    -90     DFE   tap    track             84,735  1,038   3          0          1         14,619
   e1    +90     DFE   stuck  track             13,122  2,639   2          0          0         6,791
   f1    +50     DFE   tap    settled           12,792  600     3          0          0         22,472
   g1    -50     MLSE  tap    settled           10,101  600     4          0          1         24,649
   h1    +90     MLSE  tap    settled           9,769   600     3          0          1         16,277
   i1    -90     DFE   tap    settled           11,828  600     4          0          1         25,226
   ====  ======  ====  =====  ================  ======  ======  =========  =========  ========  ========

Every injection recovered within the bound, with no slip of the host stream
and no hang (b2 through b3, which started during its rollback). The cold
starts of runs f to i began their first 1,280 good cycles 7,446 to 7,702
cycles after reset. The worst recovery of each kind was 10,068 cycles for a
signal loss (a1), 6,791 for a stuck slice (e1), 18,171 for a tap walked to a
drawn value (b5) and 25,226 for the forced step of a tap at an offset (i1). At
+/-50 and +/-90 ppm the worst were 22,472 (+50), 24,649 (-50), 16,277 (+90)
and 25,226 (-90).

In the tap walks the guard flagged the tap in TRACK through the MSE and the
sequencer restored into STAGE0. The forcing walked the tap back while the
fault lasted, and STAGE1 then stalled at its stall limit (8,192 cycles) with
the eye closed and the window MSE no longer falling. Its restore, followed by
a restore into CDR acquisition for a loss of the loop flag, brought the lane
back.

In the forced steps at an offset two restores fell inside the 600 forced
cycles, the second into CDR acquisition, so the tap was pushed off the
restored set while the adaptation was off. Acquisition then ran for 7,936 to
8,192 cycles (12,288 in h1, whose first try timed out). In g1 and i1 STAGE1
stalled at 8,192 cycles, and its restore was followed by a loss of the loop
flag and a second acquisition of 2,048 and 2,560 cycles. In f1 the loop flag
fell 5,376 cycles into STAGE1, and a second acquisition of 3,072 cycles
followed. In h1 STAGE1 reached TRACK at its dwell. Slice 23 stuck at code 12
(c4) raised no rollback and the lane was error-free 14 cycles after its
release. The wall times were 349 s (a), 317 s (b), 302 s (c), 415 s (d), 96 s
(e) and 100 to 181 s for each case of f, at 202 to 331 simulated cycles per
second.

The tests of ``test_faults`` ran on the 64-symbol top in the same run, with
the results below.

.. table:: Results of the tests in test_faults (f255035)

   ==============================  ======  ==============================================================
   Test                            Result  Outcome
   ==============================  ======  ==============================================================
   test_fault_before_capture       pass    LASTGOOD kept the promoted set through both faults, and the
                                           lane recovered within the bound after each (43 s)
   test_recurring_fault_fallback   pass    four restores, then the fallback, LASTGOOD equal to COMMITTED,
                                           and a restore again after a clean period (70 s)
   test_restart_mid_adaptation     pass    no change of LIVE or LASTGOOD after any restart, the promotion
                                           decided in the restart cycle dropped and the one issued in it
                                           applied, reset values after the reset, the lane up again each
                                           time (74 s)
   ==============================  ======  ==============================================================
