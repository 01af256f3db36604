.. ============================================================================
.. mlse.rst : sequence detector unit nt_mlse
.. ============================================================================

==========================
nt_mlse Sequence Detector
==========================

.. sectnum::

Design
======

``nt_mlse`` is the four-state Viterbi detector for the 1+aD target. It decides
every word in blocks of ``BLK`` symbols, each from a window made of the
previous block, the block itself and the next block. The decision rule, the
tree order and every tie-break are those of the Nitre-DSP Lane Interface
Specification, section Sequence detector.

The full-size word holds 320 symbols in 20 blocks of 16. In R212 every block is
active, and in R106 blocks 0 to 9 are. The blocks, the tree and the steps are
the same in both rates. Only the two values carried from one word into the
next follow the rate, because they come from the last active block (block 9 in
R106, block 19 in R212), and each passes through one 2:1 rate mux. Both rates
take the same number of cycles.

The unit is built from the modules below. Each module is placed once and
covers the whole word, so its logic is a set of loops over the blocks or the
tree nodes of the word. The synthesized logic is the same as one copy per
block.

.. table:: Modules

   ====================  =======================================================
   Module                Function
   ====================  =======================================================
   ``nt_mlse``           expected values, valid and mode pipeline, warm-up carry,
                         rate muxes, window steps, end, block-end and
                         block-start states, decision register
   ``nt_mlse_tree``      branch metric register and the composition levels of
                         the word, with the argmin delay lines up to stage 9
   ``nt_mlse_bm``        branch metrics of the word, combinational
   ``nt_mlse_compose``   (min, +) products of one tree level, with argmins
   ``nt_mlse_step``      vector steps of every block through its matrix
   ``nt_mlse_trace``     expansion of every block through the stored argmins
   ``nt_mlse_pkg``       sizes and matrix types of the unit, lowest-candidate
                         function
   ====================  =======================================================

Ports
=====

The ports are listed below. Every port is synchronous to ``i_clk``.

.. table:: Ports

   ===============  ===  ==========================  =====  ==========================================
   Name             Dir  Type                        Reset  Description
   ===============  ===  ==========================  =====  ==========================================
   ``i_clk``        in   logic                       --     DSP clock
   ``i_rst_n``      in   logic                       --     synchronous reset, active low
   ``i_rate``       in   ``rate_e``                  --     rate in force, changed only in reset
   ``i_y``          in   ``ffe_out_t [N_SYM-1:0]``   --     FFE output word
   ``i_valid``      in   logic                       --     word valid
   ``i_coef_next``  in   ``coef_t``                  --     set of the word presented in the next cycle
   ``o_dec``        out  ``sym_t [N_SYM-1:0]``       --     decisions, level indices 0 to 3
   ``o_valid``      out  logic                       0      word valid of ``o_dec``
   ``o_mode``       out  ``det_mode_e``              DFE    detector mode of the set of ``o_dec``
   ===============  ===  ==========================  =====  ==========================================

The parameters are ``N_SYM`` (default 320) and ``BLK`` (default 16). ``N_SYM``
must be a multiple of 2 ``BLK``, so that both halves of the word hold whole
blocks, and ``BLK`` must be a power of two of at least 2. Both rules are
checked at elaboration. The specification fixes ``BLK`` at 16. The smallest
legal word holds two blocks (section `Reduced forms`_).

In R106 the decisions of the upper half of ``o_dec`` are not defined.

Pipeline
========

A word presented on ``i_y`` in cycle t leaves on ``o_dec`` in cycle t + 10 with
``BLK`` = 16, in both rates. The latency is ``log2(BLK)`` + 6 cycles in
general, and at ``BLK`` = 16 an elaboration check holds it equal to
``nt_pkg::MLSE_LATENCY``. Every stage
holds at most one composition level or one vector step. The end, block-end and
block-start states are chosen in a stage of their own (stage 9), because with
the window end state in the tail step and the other two in the expansion, both
of those stages keep less than 300 ps of slack at the slow corner before
placement. The stages are listed below, numbered by the register that ends
them.

.. table:: Stages (BLK = 16)

   =====  ====================================================================
   Stage  Register content
   =====  ====================================================================
   0      expected values E(p, q) of the word's set, mode of the set
   1      branch metrics of every symbol
   2      level 1 products (8 per block) and argmins
   3      level 2 products (4 per block) and argmins
   4      level 3 products (2 per block) and argmins
   5      block matrices and argmins
   6      warm-up metrics v0, block matrices, argmins
   7      block-end metrics v1 and step argmins, tail matrices
   8      window-end metrics v2 and step argmins
   9      block-end state e1 and block-start state e0 of every block
   10     decisions
   =====  ====================================================================

The expected values are computed from ``i_coef_next`` and registered, so stage
0 holds the values of the set of the word on ``i_y``. Every symbol is scored
with its own word's set. The block matrix of the last block of a word was
scored with that word's set, so a window that straddles two words uses both
sets without further logic.

The branch metric saturates as soon as the scaled distance exceeds the
largest root whose square is below 2^W, so only a few bits are squared. The
metric widths follow ``nt_pkg::BM_SHIFT`` and ``nt_pkg::BM_W``. The table below gives them for W = ``BM_W``.

.. table:: Metric widths

   =====================  ==========  ============================
   Quantity               Width       Bound
   =====================  ==========  ============================
   branch metric          W           2^W - 1
   level l product        W + l       2^l (2^W - 1)
   block matrix entry     W + 4       16 (2^W - 1)
   warm-up metric v0      W + 4       16 (2^W - 1)
   block-end metric v1    W + 5       32 (2^W - 1)
   window-end metric v2   W + 6       48 (2^W - 1)
   =====================  ==========  ============================

No metric is normalised, because a window is at most 48 metrics long.

Every minimum is formed as a two-level tree. States 0 and 1 are compared, then
states 2 and 3, and the two winners last. Each comparison keeps the lower
index unless the higher index is strictly smaller, so equal values resolve to
the lowest state index as the specification requires. The composition and the
vector step take this minimum from one function of ``nt_mlse_pkg``
(``lowest``). It works on candidates zero-extended to ``CAND_W`` = 32 bits,
which synthesis trims back to the metric width, and an elaboration assertion
keeps every metric within ``CAND_W``.

Timing and area
===============

The unit was synthesized for ASAP7 and timed with OpenSTA at the slow corner
and 3011.8 ps before placement, at two blocks per word. That form holds every
path of the full-size unit, the tail and the carry between blocks included,
and both rate muxes with the same fan-out of ``i_rate``, because at every size
the rate selects one tail matrix and one carry. The results are listed below.

.. table:: Synthesis results, make synth UNIT=nt_mlse PARAMS="-G N_SYM=32"

   ================================  ==========================================
   Quantity                          Value
   ================================  ==========================================
   cells                             192,429
   area                              26,636 um^2
   worst setup slack                 +1,228.6 ps
   ================================  ==========================================

The worst path starts at ``i_rate``, which is taken to arrive 300 ps into the
cycle as every unit input is, and runs through the tail mux and the tail step
of block ``LAST_R106``. The full-size unit holds about ten times these cells.

Words across the boundary
=========================

Block 0 of a word is warmed up with the previous valid word's last active
block. The unit keeps only the column minima of that block matrix, which are
all the warm-up step reads. The carry register is reset to zero and loads only
from a valid word in stage 5, so it holds the last active block of the
previous valid word and is zero until a valid word has passed.

The tail of the last active block is block 0 of the word presented one cycle
later. That block matrix reaches stage 6 while the word itself is in stage 7,
which is where the tail step reads it. No cycle is added for the look-ahead.

The two rate muxes are listed below. ``LAST_R106`` is ``N_SYM``/(2 ``BLK``) - 1
and ``LAST_R212`` is ``N_SYM``/``BLK`` - 1.

.. table:: Rate muxes

   ======================  ==============================  ==============================  =================
   Mux                     R106                            R212                            Place
   ======================  ==============================  ==============================  =================
   warm-up carry           column minima of ``LAST_R106``  column minima of ``LAST_R212``  carry register
                                                                                           input, stage 5
   tail of ``LAST_R106``   block 0 of the next word        block ``LAST_R106`` + 1 of the  tail step input,
                                                           same word                       stage 7
   ======================  ==============================  ==============================  =================

Block ``LAST_R212`` always takes block 0 of the next word, so in R212 the tail
path has no rate mux. The tail mux adds one 2:1 mux between
the stage 6 register of block 0 and the tail step of block ``LAST_R106``, and
neither mux is on a feedback path. In R106 the upper half of the word is still
scored and stepped, and it may hold anything. Its warm-up reads block
``LAST_R106``, but no decision of the lower half and no carried value reads
the upper half.

When the word presented one cycle later is not valid, the tail matrix of the
last active block is taken as all zero. The window-end metrics then equal the
block-end metrics plus their minimum, so the block is traced back from its own
best end state. Inside the lane every word after the first valid word is
valid, so this case arises only at a gap in ``i_valid``.

Reduced forms
=============

Every word that is a multiple of 2 ``BLK`` keeps both rates and both rate
muxes. The smallest has two blocks, so ``LAST_R106`` is block 0, whose tail
mux chooses between block 1 of its own word and block 0 of the next word. At
16-symbol blocks that word is 32 symbols, far past the 40,000 cells of a
layout run, so the layout form uses smaller blocks. The two-block forms below
were synthesized as in section `Timing and area`_. The form that keeps both
rates within 40,000 cells is ``N_SYM`` = 4 with ``BLK`` = 2.

.. table:: Two-block forms

   ==========================================================  =======  ===========
   Form                                                        Cells    Setup slack
   ==========================================================  =======  ===========
   ``make synth UNIT=nt_mlse PARAMS="-G N_SYM=4 -G BLK=2"``    23,335   +1,337.0 ps
   ``make synth UNIT=nt_mlse PARAMS="-G N_SYM=8 -G BLK=4"``    46,720   +1,335.5 ps
   ==========================================================  =======  ===========

A two-symbol block has a single tree level and block matrices of ``BM_W`` + 1
bits, so its paths are shorter than those of 16-symbol blocks, which section
`Timing and area`_ covers.

Reset
=====

The valid pipeline, the mode pipeline and the warm-up carry are reset, and
``o_mode`` reads DFE in reset. The expected values and the mode of stage 0 are
captured from ``i_coef_next`` in every cycle, reset included, so a valid word
in the first cycle after reset is scored with the set presented in the last
reset cycle. The metric, matrix, argmin and decision registers have no reset
and never reach ``o_valid`` or the carry while their word is not valid. A
reset in mid-traffic drops every word in the pipeline, and the first valid word
after the reset starts from a zero warm-up.

``i_rate`` changes only while ``i_rst_n`` is low. A rate change therefore drops
every word in the pipeline, and the first word of the new rate starts from a
zero warm-up.

Assertions
==========

The assertions below are compiled for simulation and left out of synthesis.
The size rules and the latency check are elaboration errors in every tool.

.. table:: Assertions

   ====================  ======================================================
   Module                Property
   ====================  ======================================================
   ``nt_mlse``           ``o_valid`` implies a valid input 10 cycles earlier,
                         the carry changes only with a valid word in stage 5,
                         valid words and the control outputs carry no X, the
                         window end state is the lowest index of the minimum,
                         ``i_rate`` is stable from the second cycle out of
                         reset
   ``nt_mlse_tree``      every product entry of a valid word is below its
                         level bound
   ``nt_mlse_bm``        every metric equals the formula evaluated in integers
   ``nt_mlse_compose``   every product is the minimum over the middle state,
                         its argmin gives that value, no lower index ties it
   ``nt_mlse_step``      the same three properties for the vector step
   ``nt_mlse_trace``     the last decision of every block is its block-end
                         state
   ====================  ======================================================

Simulation
==========

The RTL is written so that Verilator keeps its loops as loops. Matrices and
vectors inside the unit are unpacked arrays of narrow words, and each argmin
matrix is one packed 32-bit word per tree node. The loops over symbols, blocks,
nodes and states carry the Verilator ``unroll_disable`` directive, and only the
four-way loops that gather the candidates of one minimum are unrolled. Each
stage of an argmin delay line is its own array, so that Verilator copies it
whole. Without these rules the full-size unit generates tens of megabytes of
C++ and dominates the build time of the lane.

The Yosys slang front end unrolls at most 4,000 loop iterations per process,
counting the iterations of every nesting level. The branch metrics are
therefore formed in one process per half word, with 21 iterations per symbol,
and level 1 of the tree takes 21 iterations per node. Each of these processes
counts 3,360 iterations at full size, so the legal words up to 352 symbols
elaborate, and a wider word needs a higher limit or a further split.

The argmins of the tree levels are delivered to the trace-back as one array
with a row per depth below the block root. A row is as wide as the level 1
row, and the entries past the end of a higher level are tied to zero and never
read.
