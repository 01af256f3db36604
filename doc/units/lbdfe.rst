.. ============================================================================
.. lbdfe.rst : loop-break DFE unit nt_lbdfe
.. ============================================================================

================
Loop-Break DFE
================

.. sectnum::

Design
======

``nt_lbdfe`` is the two-tap decision feedback equalizer of the lane. Its
decisions are those of the serial DFE defined in the Nitre-DSP Lane Interface
Specification, section Loop-break DFE, on every symbol. The unit also forms the
error samples of the same section, which feed clock recovery, adaptation and
the monitors in both detector modes.

A serial chain of 320 decisions cannot close in one cycle, so the feedback loop
is broken at segment boundaries. The state of the DFE is the pair of the last
two decisions {d(n-1), d(n-2)}, which takes 16 values. The word is split into
``N_SYM``/``SEG`` loop segments, and each segment runs 16 sub-chains, one for
every state before the segment. The true state at the start of each segment is
found afterwards by the select cell. Only the state carried from word to word
remains a loop, and it is one 16:1 mux.

The unit is built once for a word of ``N_SYM`` symbols (320 at full size) and
runs in the rate on ``i_rate``. In R212 every symbol of the word is active, and
in R106 symbols 0 to ``N_SYM``/2 - 1. Every stage processes the whole word in
both rates. The rate selects only the map that the seed loop applies, so the
state carried into the next word is the last active pair.

In MLSE mode the feedback depends on d(n-1) alone (the tentative DFE of the
1+aD target stays one-tap), so the 16 sub-chains reduce to four distinct ones
without any change to the structure. With h2 = 0 the decisions are those of
the one-tap DFE with the same h1.

The unit is built from the modules below.

.. table:: Modules

   ====================  ===========================================================
   Module                Function
   ====================  ===========================================================
   ``nt_lbdfe``          set stage, candidate stage, word pipelines, assertions
   ``nt_lbdfe_seg``      one loop segment: 16 sub-chains and the overlap map
   ``nt_lbdfe_select``   look-ahead trees, rate mux, seed loop, pre-cell and post-cell
   ``nt_lbdfe_err``      error samples
   ====================  ===========================================================

Ports
=====

The ports are listed below. ``N_SYM`` (default 320) must be a multiple of
2 ``SEG`` (``SEG`` default 8), so that each half of the word holds whole
segments, and ``SEG`` must be at least 2.

.. table:: nt_lbdfe ports

   =================  ===  ============================  ==================================================
   Name               Dir  Type                          Function
   =================  ===  ============================  ==================================================
   ``i_clk``          in   logic                         DSP clock
   ``i_rst_n``        in   logic                         synchronous reset, active low
   ``i_rate``         in   ``rate_e``                    line rate, changed only while ``i_rst_n`` is low
   ``i_y``            in   ``ffe_out_t [N_SYM-1:0]``     FFE output word
   ``i_valid``        in   logic                         word valid
   ``i_coef_next``    in   ``coef_t``                    set of the word on ``i_y`` in the next cycle
   ``o_dec``          out  ``sym_t [N_SYM-1:0]``         decisions, ``DFE_LATENCY`` (4) cycles after ``i_y``
   ``o_dec_valid``    out  logic                         valid of ``o_dec``
   ``o_dec_mode``     out  ``det_mode_e``                detector mode of the word, DFE while not valid
   ``o_err``          out  ``err_t [N_SYM-1:0]``         error samples, ``DFE_ERR_LATENCY`` (5) cycles after ``i_y``
   ``o_err_dec``      out  ``sym_t [N_SYM-1:0]``         decisions that go with ``o_err``
   ``o_err_y``        out  ``ffe_out_t [N_SYM-1:0]``     FFE outputs that go with ``o_err``
   ``o_err_valid``    out  logic                         valid of ``o_err``
   ``o_err_coef``     out  ``coef_t``                    set of the word on ``o_err``
   =================  ===  ============================  ==================================================

The valid bits, the seed register and nothing else are reset. The seed resets
to the pair (0, 0) and is loaded only by valid words, so a word left in the
pipeline at reset release cannot reach it. The other registers load in every
cycle. ``o_dec``, ``o_err`` and ``o_err_coef`` carry no meaning while their
valid bit is low. ``i_rate`` is read only by the seed loop, and a word in the
pipeline when the rate changes is dropped by the reset around the change.

In R106 the upper half of ``o_dec``, ``o_err``, ``o_err_dec`` and ``o_err_y``
holds the serial DFE continued from symbol ``N_SYM``/2 - 1 over the upper half
of ``i_y``, because the pre-cell and post-cell treat the word alike in both
rates. These values never reach the seed register, and no other unit may
depend on them. The upper half of ``i_y`` has no effect on the lower half of
any output or on the seed.

Pipeline
========

A word on ``i_y`` in cycle t passes the stages below. Its set is on
``i_coef_next`` in cycle t - 1. The decision and error depths are the package
constants ``DFE_LATENCY`` and ``DFE_ERR_LATENCY`` of ``nt_pkg``.

.. table:: Stages

   =====  ======  ================================================  ==========================================
   Stage  Cycle   Logic                                             Registered at the end of the cycle
   =====  ======  ================================================  ==========================================
   set    t - 1   16 values F(p1, p2) and 48 doubled thresholds     thresholds (one copy per segment), F, set
   1      t       2y against the thresholds                         16 candidates per symbol, y
   2      t + 1   16 sub-chains per segment                         sub-chain decisions and overlap maps
   3      t + 2   look-ahead tree, rate mux, seed loop, pre-cell    seed, group 0 seeds, group maps, sub-chains
   4      t + 3   group seed chain, segment seeds, post-cell        ``o_dec``, seen in cycle t + 4
   5      t + 4   error samples                                     ``o_err``, seen in cycle t + 5
   =====  ======  ================================================  ==========================================

The set, F and y travel beside the word to the error stage, and the set leaves
on ``o_err_coef``. The depths are the same in both rates.

Structure
=========

Set and candidate stages
------------------------

A state {p1, p2} is held as a 4-bit index with p1 = d(n-1) in the upper two
bits. F(p1, p2) is h1 s(p1) + h2 s(p2) in DFE mode, formed from constant
multiples of the taps, and rnd(a L(p1) / 2^8) in MLSE mode, formed by an 8 by
10 multiply that rounds half away from zero. F is held exactly at 13 bits and
never saturates. The doubled threshold U_k(p1, p2) = L(k-1) + L(k) + 2 F(p1,
p2) is summed at 14 bits and saturated to -1024 .. +1024, then held in 12 bits.
Each segment has its own copy of the 48 thresholds, so a threshold register
drives the slicers of ``SEG`` symbols.

In stage 1 every symbol compares 2y with the 48 thresholds. The candidate for
a state is the number of its three thresholds that 2y meets, which is the
serial decision for that state whatever the order of the levels.

Segments
--------

``nt_lbdfe_seg`` holds 16 sub-chains of ``SEG`` symbols. Sub-chain {a, b}
assumes d(-1) = a and d(-2) = b before the segment. At every symbol the
decision two places back, which the chain knew one step earlier, first picks
four of the 16 candidates with four 4:1 muxes, and the decision one place back
then picks one of the four. The path along the chain is therefore one 4:1 mux
per symbol plus the first reduction. The overlap map of the segment gives, for
every seed state, the state after the segment, which is the pair of the last
two decisions of its sub-chain (4 bits). A segment must hold at least two
symbols for the map to depend on the segment alone.

Seed loop
---------

A map is a function from 16 states to 16 states, and the composition of two
maps is 16 parallel 16:1 muxes of 4 bits. The look-ahead tree in
``nt_lbdfe_select`` is built as two trees, one over the overlap maps of each
half of the word. Each composes its maps in segment order, pairing neighbours
level by level and passing an odd map through. The lower tree gives the map
from the word seed to the pair of symbols ``N_SYM``/2 - 1 and ``N_SYM``/2 - 2,
and the upper tree the map across the upper half. The root composes the two
into the map of the whole word.

The word map of the rate is taken by one 2:1 rate mux, as listed below.

.. table:: Word map

   ======  ========================  ===============================================
   Rate    Word map                  Seed of the next word
   ======  ========================  ===============================================
   R106    lower tree                decisions ``N_SYM``/2 - 1 and ``N_SYM``/2 - 2
   R212    root (lower, then upper)  decisions ``N_SYM`` - 1 and ``N_SYM`` - 2
   ======  ========================  ===============================================

The seed register takes word_map(seed) on a valid word and holds otherwise.
The loop therefore contains one 16:1 mux, and the tree and the rate mux sit
outside it, because ``i_rate`` does not change while a word is in the unit. At
full size each half has 20 segments, so a half tree is five levels deep and
the root is the sixth. In R106 the upper tree and the root still switch but
reach no register.

Select cell
-----------

The pre-cell finds the seed state of every segment from the seed of the word
and is split across stages 3 and 4. It walks the whole word in both rates. The
segments are placed in groups of G = min(7, max(1, ``N_SYM``/``SEG``/3)),
with the division rounded down, and the last group takes the segments left
over. The full-size word has six groups (five of 7 segments and one of 5), and
the group of segments 14 to 20 spans the boundary between the halves.

In stage 3 a mux chain walks the seed register through the overlap maps of
group 0, giving the seeds of its segments and of the first segment of group 1.
Beside it, every later group composes its own overlap maps in a chain, giving
for each of its segments the map from the seed of the group to the seed of
that segment. The chains are independent, and at full size the longest is
seven 16:1 muxes deep. In stage 4 a short mux chain carries the seed from
group to group through the group maps (four muxes at full size), one mux per
segment then selects the segment seed from its map, and the post-cell picks
every symbol of a segment from the sub-chain of its seed, all segments in
parallel.

Without the limit of seven, 40 segments would give groups of 13 and a chain
of 13 muxes in stage 3. Groups of at most seven keep stage 3 near the depth of
the seed loop and leave six muxes in stage 4.

Error stage
-----------

``nt_lbdfe_err`` forms e(n) = y(n) - F(d(n-1), d(n-2)) - L(d(n)) exactly at
15 bits and saturates it to 12 bits, with F and L from the set of the word. The
difference lies in -4095 .. +4095 at the largest legal taps. Symbol 0 takes
(d(-1), d(-2)) and symbol 1 takes d(-1) from the seed of the word, which holds
the last active pair of the previous valid word in the rate in force.

Timing and area
===============

The unit and its select cell at full size, and the unit at its layout size,
were synthesized for ASAP7 and timed with OpenSTA at the slow corner and
3011.8 ps by ``make synth``. The full-size unit was synthesized one module at
a time and its 43 netlists were timed together, which holds the largest run
(the set and candidate stages in ``nt_lbdfe``) to 8.0 GB. The results are
listed below.

.. table:: Synthesis results

   ========================  =======  =========  ===========  =============================================================
   Configuration             Cells    Area um^2  WNS          Make target
   ========================  =======  =========  ===========  =============================================================
   unit, full size           856,431  105,057    +803.2 ps    ``make synth UNIT=nt_lbdfe SPLIT=split``
   select cell, full size    137,857  16,615     +516.4 ps    ``make synth UNIT=nt_lbdfe_select``
   unit, N_SYM 12, SEG 6     37,950   5,349      +883.5 ps    ``make synth UNIT=nt_lbdfe PARAMS="-G N_SYM=12 -G SEG=6"``
   ========================  =======  =========  ===========  =============================================================

The worst path of the full-size unit is the seed loop in R212. It starts at a
sub-chain register of segment 28, passes the upper tree, the root and the rate
mux, and ends at the seed register. The worst paths of the pre-cell (the chain
through group 0) follow with +850.2 ps. The select cell holds the seed loop,
the look-ahead trees and both pre-cell stages, which are the paths that grow
with the 16 states and with the word. Timed alone, its inputs carry the 300 ps
external delay of the port constraints, while in the unit they come from the
overlap and sub-chain registers, so its figure is conservative. Its worst path
also ends at the seed register. Every stage closes at the clock with four
stages to the decisions, so ``DFE_LATENCY`` is 4.

The layout size is ``N_SYM`` = 12 with ``SEG`` = 6 (one segment in each half,
every stage and the rate mux), which stays under 40,000 cells.

The timing is taken before placement, with ideal clocks, and the mapping
buffers every net with more than 16 loads, as the Implementation document
describes.

Assertions
==========

The modules carry the concurrent assertions below, which run in Verilator with
``--assert``. They are left out where ``SYNTHESIS`` is defined.

.. table:: Concurrent assertions

   ==========================  ===============  =============================================================
   Assertion                   Module           Property
   ==========================  ===============  =============================================================
   ``a_dec_latency``           nt_lbdfe         a valid word on ``i_y`` gives ``o_dec_valid`` ``DFE_LATENCY`` cycles later
   ``a_dec_no_extra``          nt_lbdfe         an invalid word gives ``o_dec_valid`` low ``DFE_LATENCY`` cycles later
   ``a_err_follows_dec``       nt_lbdfe         a valid decision word gives ``o_err_valid`` one cycle later
   ``a_err_no_extra``          nt_lbdfe         an invalid decision word gives ``o_err_valid`` low
   ``a_dec_known``             nt_lbdfe         decisions known while valid
   ``a_mode_known``            nt_lbdfe         mode known out of reset
   ``a_rate_stable``           nt_lbdfe         ``i_rate`` unchanged between two consecutive cycles out of reset
   ``a_chains_merge``          nt_lbdfe_seg     a sub-chain that meets sub-chain 0 on two decisions stays with it
   ``a_seed_reset``            nt_lbdfe_select  seed is (0, 0) after a reset cycle
   ``a_seed_hold``             nt_lbdfe_select  seed unchanged after an invalid word
   ``a_word_map``              nt_lbdfe_select  seed loop and post-cell agree on the last active pair
   ``a_seed_is_last_dec``      nt_lbdfe_select  each segment seed is the pair of the two decisions before it
   ``a_group_seed_is_final``   nt_lbdfe_select  the group seed chain ends on the last two decisions of the word
   ``a_err_keeps_sign``        nt_lbdfe_err     saturation keeps the sign of the error
   ==========================  ===============  =============================================================

Verification
============

Equality of the decisions and errors with the serial DFE needs a reference,
so it is checked outside the unit. The unit testbench ``test_lbdfe`` carries
a serial two-tap DFE in SystemVerilog beside the unit, whose comparison runs
as concurrent assertions, and a serial reference of its own in Python, which
scores every output word. Both run the serial chain over the whole word from
the seed pair, which in R106 gives the continuation over the upper half given
in section Ports, and both carry the last active pair into the next valid
word.

Each case below runs once in each rate (``_r106`` and ``_r212`` after its
name), with the rate held from its first reset on, except
``test_rate_change_in_reset``. In R106 the upper half of a word is drawn
independently of the lower half (uniform, or at one rail) except in
``test_half_seam``, and the expected lower half and seed never depend on it.
The cases
run at full size (``lbdfe``) and at the layout size of 12 symbols in segments
of 6 (``lbdfe12``), where an R106 word is a single segment.

.. table:: Unit test cases

   ===============================  ===================================================================
   Case                             Stimulus
   ===============================  ===================================================================
   ``test_random_sets_every_word``  uniform and channel words, a new set and mode on every word
   ``test_held_sets``               random sets held for 40 words, channel words and threshold edges
   ``test_seed_every_pair``         each of the 16 seed pairs carried into the next word, gaps of 0, 1, 3
   ``test_max_tap``                 h1 and h2 at -512 and 511 together, large a in MLSE mode
   ``test_feedback_past_12_bits``   h1 = 511 and h2 = 200 after the pair (3, 3): F = 2133, e = -1703
   ``test_h2_zero_one_tap``         sets with h2 = 0 scored against a one-tap serial DFE
   ``test_levels_out_of_order``     reversed, equal and crossed levels in both modes
   ``test_rail_case``               y at both rails with h1 = 150
   ``test_valid_gaps``              invalid words after reset and between valid words
   ``test_reset_mid_traffic``       resets of one to three cycles with words in every stage
   ``test_half_seam``               each of the 16 pairs at the end of the lower half, with the first
                                    two upper symbols on thresholds of it, and words with every symbol
                                    on a threshold across the boundary, both modes
   ``test_rate_change_in_reset``    the rate changed in the first or last cycle of resets of one to
                                    three cycles, with words in every stage, in both directions
   ===============================  ===================================================================

The SymbiYosys proofs below run in ``make formal``. Together they give the
equivalence with the serial two-tap DFE in both rates. The rate is a free
input that changes only while ``i_rst_n`` is low. ``nt_lbdfe_eq`` shows that
every decision that leaves is the serial decision, from the thresholds of the
specification, for the two decisions before it. Inside a segment these are
decisions of the word, and for the first two symbols of a segment they are
the seed pair that the select cell chose for it. The seed proofs show that the
pair of every later segment is the last two decisions before it, and that the
word seed is the last active pair of the previous valid word, (0, 0) after
reset. The serial DFE over the active symbols is the only stream that meets
the recurrence from that seed, so by induction over the symbols since reset
every valid word equals it. The seed proofs take the select cell alone with
free sub-chains, whose overlap maps are their last two decisions as the
segments deliver them, so they hold inside the unit.

.. table:: Proofs

   ========================  ===============================  ===================================================
   Proof                     Size                             Result
   ========================  ===============================  ===================================================
   ``nt_lbdfe_eq``           unit, 16 symbols, SEG 4          unbounded, k-induction at depth 6
   ``nt_lbdfe_seed``         select cell, 16 symbols, SEG 4   unbounded, k-induction at depth 4
   ``nt_lbdfe_seed_groups``  select cell, 28 symbols, SEG 2   unbounded, k-induction at depth 4
   ========================  ===============================  ===================================================

``nt_lbdfe_eq`` also checks the errors, the valid bits, the mode and the set
of every word. At 16 symbols each half holds two segments, and the four
segments form four groups of one, so the group seed chain of stage 4 is two
muxes long. At 28 symbols the 14 segments form groups of 4, 4, 4 and 2, which
also covers the map chains inside a group, group 1 spans the boundary between
the halves, and each half tree has seven leaves. The limit of seven segments
per group applies from 24 segments on, beyond the proof sizes. It is exercised
at full size by the unit cases, with ``a_seed_is_last_dec`` and
``a_group_seed_is_final`` on. The unit testbench checks the same recurrence as the
concurrent assertion ``a_dec_recurrence``, beside the full serial comparison.
