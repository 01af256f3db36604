.. ============================================================================
.. lbdfe.rst : loop-break DFE unit nt_lbdfe
.. ============================================================================

================
Loop-Break DFE
================

.. sectnum::

Design
======

``nt_lbdfe`` is the one-tap decision feedback equalizer of the lane. Its
decisions are those of the serial DFE defined in the Nitre-DSP Lane Interface
Specification, section Loop-break DFE, on every symbol. The unit also forms the
error samples of the same section, which feed clock recovery, adaptation and
the monitors in both detector modes.

A serial chain of 160 decisions cannot close in one cycle, so the feedback loop
is broken at segment boundaries. The word is split into ``N_SYM``/``SEG`` loop
segments. Each segment runs four sub-chains, one for every possible decision
before the segment, and the true seed of each segment is found afterwards by a
short select chain. Only the seed carried from word to word remains a loop, and
it is one 4:1 mux.

The unit is built from the modules below.

.. table:: Modules

   ====================  =========================================================
   Module                Function
   ====================  =========================================================
   ``nt_lbdfe``          set stage, candidate stage, word pipelines, assertions
   ``nt_lbdfe_seg``      one loop segment: four sub-chains and the overlap map
   ``nt_lbdfe_select``   look-ahead tree, seed loop, pre-cell and post-cell
   ``nt_lbdfe_err``      error samples
   ====================  =========================================================

Ports
=====

The ports are listed below. ``N_SYM`` (default 160) must be a multiple of
``SEG`` (default 8) and hold at least two segments.

.. table:: nt_lbdfe ports

   =================  ===  ============================  ==================================================
   Name               Dir  Type                          Function
   =================  ===  ============================  ==================================================
   ``i_clk``          in   logic                         DSP clock
   ``i_rst_n``        in   logic                         synchronous reset, active low
   ``i_y``            in   ``ffe_out_t [N_SYM-1:0]``     FFE output word
   ``i_valid``        in   logic                         word valid
   ``i_coef_next``    in   ``coef_t``                    set of the word on ``i_y`` in the next cycle
   ``o_dec``          out  ``sym_t [N_SYM-1:0]``         decisions, 4 cycles after ``i_y``
   ``o_dec_valid``    out  logic                         valid of ``o_dec``
   ``o_dec_mode``     out  ``det_mode_e``                detector mode of the word, DFE while not valid
   ``o_err``          out  ``err_t [N_SYM-1:0]``         error samples, 5 cycles after ``i_y``
   ``o_err_dec``      out  ``sym_t [N_SYM-1:0]``         decisions that go with ``o_err``
   ``o_err_y``        out  ``ffe_out_t [N_SYM-1:0]``     FFE outputs that go with ``o_err``
   ``o_err_valid``    out  logic                         valid of ``o_err``
   ``o_err_coef``     out  ``coef_t``                    set of the word on ``o_err``
   =================  ===  ============================  ==================================================

The valid bits, the seed register and nothing else are reset. The seed resets
to level 0 and is loaded only by valid words, so a word left in the pipeline at
reset release cannot reach it. The other registers load in every cycle.
``o_dec``, ``o_err`` and ``o_err_coef`` carry no meaning while their valid bit is
low.

Pipeline
========

A word on ``i_y`` in cycle t passes the stages below. Its set is on
``i_coef_next`` in cycle t - 1.

.. table:: Stages

   =====  ======  ===========================================  ========================================
   Stage  Cycle   Logic                                        Registered at the end of the cycle
   =====  ======  ===========================================  ========================================
   set    t - 1   F(p) and the 12 doubled thresholds           thresholds (one copy per segment), F, set
   1      t       2y against the thresholds                    four candidates per symbol, y
   2      t + 1   four sub-chains per segment                  sub-chain decisions and overlap maps
   3      t + 2   look-ahead tree, seed loop, pre-cell chains  seed, segment seeds and maps, sub-chains
   4      t + 3   last pre-cell mux, post-cell                 ``o_dec``, seen in cycle t + 4
   5      t + 4   error samples                                ``o_err``, seen in cycle t + 5
   =====  ======  ===========================================  ========================================

The set, F and y travel beside the word to the error stage, and the set leaves
on ``o_err_coef``.

Structure
=========

Set and candidate stages
------------------------

F(p) is h1 s(p) in DFE mode, formed by constant multiples of h1, and
rnd(a L(p) / 2^8) in MLSE mode, formed by an 8 by 10 multiply, rounding half
away from zero. The doubled threshold U_k(p) = L(k-1) + L(k) + 2 F(p) is summed
at 14 bits and saturated to -1024 .. +1024, then held in 12 bits. Each segment
has its own copy of the 12 thresholds, so a threshold register drives the
slicers of 8 symbols.

In stage 1 every symbol compares 2y with the 12 thresholds. The candidate for a
previous level p is the number of the three thresholds U_1(p) .. U_3(p) that 2y
meets, which is the serial decision for that p whatever the order of the
levels.

Segments
--------

``nt_lbdfe_seg`` holds four sub-chains of ``SEG`` 4:1 muxes. Sub-chain s takes
the candidate of the first symbol for previous level s, and every later symbol
takes the candidate selected by the decision before it. The overlap map of the
segment is the last decision of each sub-chain, indexed by its seed.

Seed loop
---------

The look-ahead tree in ``nt_lbdfe_select`` composes the overlap maps of the word
in segment order, pairing neighbours level by level and passing an odd map
through, so the root is the map from the word seed to the last decision of the
word. The full-size tree is five levels deep. The seed register takes
word_map(seed) on a valid word and holds otherwise. The loop therefore contains
one 4:1 mux, and the tree sits outside it.

Select cell
-----------

The pre-cell finds the true seed of every segment from the seed of the word,
one 4:1 mux per segment, and is split across stages 3 and 4. In stage 3 a chain
of muxes walks the seed register through the overlap maps of segments 0 to
S - 1, with S = ``N_SYM``/``SEG``/2, giving the seeds of segments 0 to S. Beside
it, a chain of map compositions walks the overlap maps of segments S to the
end, giving for every later segment the map from the seed of segment S to its
own seed. Neither chain depends on the other, and at full size each is 10
mux levels deep. In stage 4 the seed of segment S selects the seed of every
later segment from its map with one mux, and the post-cell then picks every
symbol of a segment from the sub-chain of its seed, all segments in parallel.

A single chain through all the segments in stage 4 would carry the post-cell
fan-out at every step, so the maps of the later segments are composed in stage
3 instead.

Error stage
-----------

``nt_lbdfe_err`` forms e(n) = y(n) - F(d(n-1)) - L(d(n)) at 14 bits and
saturates it to 12 bits, with F and L from the set of the word. d(-1) of symbol
0 is the seed of the word, which is the last decision of the previous valid
word.

Timing and area
===============

The full-size unit (``N_SYM`` = 160, ``SEG`` = 8) was synthesized for ASAP7 and
timed with OpenSTA at the slow corner and 3011.8 ps by ``make synth
UNIT=nt_lbdfe``. The results are listed below.

.. table:: Synthesis results, make synth UNIT=nt_lbdfe

   ===========================  ==========================================
   Quantity                     Value
   ===========================  ==========================================
   cells                        102,455
   area                         15,236 um^2
   worst setup slack            +994.5 ps
   ===========================  ==========================================

Every path meets the clock, the seed loop included. Yosys merges the per-segment
threshold copies into one register set, so the figures are for the merged
netlist. The timing is taken before placement, with ideal clocks, and the
mapping buffers every net with more than 16 loads, as the Implementation
document describes.

Assertions
==========

The modules carry the concurrent assertions below, which run in Verilator with
``--assert``. They are left out where ``SYNTHESIS`` is defined.

.. table:: Concurrent assertions

   ========================  ===============  ======================================================
   Assertion                 Module           Property
   ========================  ===============  ======================================================
   ``a_dec_latency``         nt_lbdfe         a valid word on ``i_y`` gives ``o_dec_valid`` 4 cycles later
   ``a_dec_no_extra``        nt_lbdfe         an invalid word gives ``o_dec_valid`` low 4 cycles later
   ``a_err_follows_dec``     nt_lbdfe         a valid decision word gives ``o_err_valid`` one cycle later
   ``a_err_no_extra``        nt_lbdfe         an invalid decision word gives ``o_err_valid`` low
   ``a_dec_known``           nt_lbdfe         decisions known while valid
   ``a_mode_known``          nt_lbdfe         mode known out of reset
   ``a_chains_merge``        nt_lbdfe_seg     two sub-chains that meet stay together
   ``a_seed_reset``          nt_lbdfe_select  seed is 0 after a reset cycle
   ``a_seed_hold``           nt_lbdfe_select  seed unchanged after an invalid word
   ``a_word_map``            nt_lbdfe_select  seed loop and pre-cell agree on the last decision
   ``a_seed_is_last_dec``    nt_lbdfe_select  each segment seed is the last decision before it
   ``a_err_keeps_sign``      nt_lbdfe_err     saturation keeps the sign of the error
   ========================  ===============  ======================================================

Equality of the decisions and errors with the serial DFE needs a reference,
so it is asserted in the unit testbench of ``test_lbdfe``, which carries a
serial DFE beside the unit, and checked at 16 symbols by the bounded proof
``nt_lbdfe_eq`` (depth 10, five words).
