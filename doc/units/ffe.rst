.. ============================================================================
.. ffe.rst : feed-forward equalizer unit nt_ffe
.. ============================================================================

========================================
Feed-Forward Equalizer Microarchitecture
========================================

.. sectnum::

Design
======

``nt_ffe`` computes the 24-tap FFE of the Lane Interface Specification (section
Receive datapath, Feed-forward equalizer) for every symbol of a word in one
pass. The word holds ``N_SYM`` phases (320 at full size, 7,680 products per
word), and every phase is computed in both rates. Each output phase is a
private multiply-accumulate tree. The tap
multiples are formed once per coefficient set and shared, and the samples are
Booth encoded once and shared by the 24 phases that use them. The unit has a
fixed latency of 6 cycles in both rates and never stalls.

The RTL is held in two files. ``nt_ffe.sv`` contains the pipeline and
``nt_ffe_pkg.sv`` contains the digit and multiple types, the Booth encoders and
the compressor level counts. Stages 2 and 3 hold every compressor row of the
word as one vector of ``N_SYM`` lanes of 23 bits, with phase j in lane j, so a
3:2 level is one XOR and one majority per row across all phases. Both stages
run their levels through one function of ``nt_ffe`` (``compress``). Stage 4
and later work phase by phase.

Ports
=====

The parameters are listed below. ``N_SYM`` must be even and a multiple of
``PHASE_GROUP``, which is checked by assertions at elaboration.

.. table:: Parameters

   ===============  =======  ===================================================
   Name             Default  Description
   ===============  =======  ===================================================
   ``N_SYM``        320      symbols per word
   ``PHASE_GROUP``  16       phases sharing one registered copy of the tap
                             multiples
   ===============  =======  ===================================================

The lane keeps the default group of 16, so 64 and 320 are its legal word
sizes. A smaller group changes only the number of multiple copies and the
fan-out of each copy. Every stage, the compressor tree of 24 taps and the
rounding are the same for every group size, so a reduced form such as
``N_SYM`` = 4 with ``PHASE_GROUP`` = 4 can be synthesized and laid out as a
sample of the full unit with the tail rate mux in place.

The ports are those of the specification and are listed below.

.. table:: Ports

   ===============  ===  ==========================  ==========================================
   Name             Dir  Type                        Description
   ===============  ===  ==========================  ==========================================
   ``i_rate``       in   ``rate_e``                  rate in force, static out of reset
   ``i_word``       in   ``sample_t [N_SYM-1:0]``    corrected samples from ``nt_rxfe``
   ``i_valid``      in   ``logic``                   word valid
   ``i_coef_next``  in   ``coef_t``                  set of the word on ``i_word`` next cycle
   ``o_y``          out  ``ffe_out_t [N_SYM-1:0]``   equalized word, 6 cycles after ``i_word``
   ``o_valid``      out  ``logic``                   word valid, ``i_valid`` delayed by 6
   ``o_coef_next``  out  ``coef_t``                  set of the word on ``o_y`` next cycle
   ===============  ===  ==========================  ==========================================

Pipeline
========

The stages are listed below. Stage n is the register loaded at the end of
cycle n-1, counting the cycle in which the word is on ``i_word`` as cycle 0.

.. table:: Pipeline stages

   =====  =========================================================  ===============================
   Stage  Logic before the register                                  Register content
   =====  =========================================================  ===============================
   1      Booth encoding of the word, tap multiples of the set       digits, tail, multiples per group
   2      partial-product select, 6 levels of 3:2 compressors        7 rows of 23 bits per phase
   3      4 levels of 3:2 compressors                                2 rows of 23 bits per phase
   4      23-bit carry-propagate add                                 sum with rounding half
   5      shift by 5, tie correction                                 18-bit rounded value
   6      saturation to 10 bits                                      ``o_y``
   =====  =========================================================  ===============================

The valid bit is a 6-deep shift register with reset. The coefficient set is
registered from ``i_coef_next`` one cycle ahead of its word and delayed by five
more registers to ``o_coef_next``. Sample, digit, row and coefficient registers
have no reset.

Arithmetic
==========

Booth digits
------------

Each 8-bit sample x is recoded into three radix-8 digits, x = d0 + 8 d1 +
64 d2. The low digits lie in -4 .. +4 and the top digit, taken from sample bits
7, 6 and 5 with bit 7 repeated as the sign, lies in -2 .. +2. A low digit is
held as a sign and a one-hot magnitude, and the top digit as one-hot +1, +2,
-1 and -2.

Tap multiples
-------------

For every tap c the unit forms c (10 bits), 3c = 2c + c (12 bits) and -c (11
bits) in stage 1. 2c, 4c and -2c are wiring. Every group of ``PHASE_GROUP``
phases (16 in the lane) has its own registered copy of the 72 multiples, which
cuts the fan-out of a tap to the phases of its group. The copies carry the ``keep`` attribute, because they
are identical and synthesis would otherwise merge them.

Partial-product rows
--------------------

Every phase sums 73 rows of 23 bits modulo 2^23. The exact sum fits in 22 bits,
so the modular sum is exact. The rows of one phase are listed below.

.. table:: Rows of one phase

   ========  =========================================================  ===========
   Rows      Content                                                    Bits used
   ========  =========================================================  ===========
   0 - 23    digit 0 of x(j-k) times c(k), k = 0 .. 23                  11:0
   24 - 47   digit 1 of x(j-k) times c(k), shifted by 3                 14:3
   48 - 71   digit 2 of x(j-k) times c(k), shifted by 6, with the       17:0
             negate bits of digits 0 and 1 at bits 0 and 3
   72        constant row                                               22:0
   ========  =========================================================  ===========

A low digit selects c, 2c, 3c or 4c as a 12-bit signed multiple P and inverts
all bits when the digit is negative. The missing +1 of the inversion is placed
in the top-digit row of the same tap, whose low 6 bits are otherwise zero. The
top digit selects c, 2c, -c or -2c directly and needs no inversion.

Sign extension is avoided by inverting the sign bit of every 12-bit row value,
which adds 2^11 at its weight. The constant row removes these offsets and adds
the rounding half:

   K = 16 - 24 (2^11 + 2^14 + 2^17)  modulo 2^23

Rows are grouped by digit so that each first-level triple has aligned bit
ranges.

The partial products of a row are selected with lane masks. Every Booth digit
decision of every sample in the tail and the word is expanded into a mask that
fills bits 0 to 11 of the sample's lane. The row of tap k then takes the masks
shifted by k lanes, ANDs them with the tap multiples placed in each lane
(bits 0 to 11, from the group copy of the lane's phase), and ORs the results.
The 2c and 4c multiples are c shifted within its lane and masked to 12 bits.

Reduction
---------

Each 3:2 compressor works on whole lane vectors. The sum row is a ^ b ^ c and
the carry row is maj(a, b, c) shifted left by one, with bit 0 of every lane
cleared. The clear drops the carry out of bit 22 of each lane, which is the
modular sum of one phase, and keeps it out of the next phase. Each level turns
every triple into two rows and moves the remaining rows down, so 73 rows take
10 levels (73, 49, 33, 22, 15, 10, 7, 5, 4, 3, 2).

Rounding
--------

With t the 23-bit sum including the half, the output before saturation is
(t >>> 5) - e, where e = 1 when t[4:0] is zero and t is negative or
t[22:5] is zero. This is the case of a negative sum exactly on the half, which
adding the half has rounded toward zero. The result is then saturated to
-512 .. +511.

Tail
====

The tail register holds the Booth digits of the last 23 active samples of the
stream of valid words. It resets to zero digits and loads only in a cycle in
which stage 1 holds a valid word. The active samples of a word are all
``N_SYM`` in R212 and the lower ``N_SYM``/2 in R106, so with A active
samples the tail loads positions A to A + 22 of the extended digit vector
(the old tail followed by the word). One 2:1 rate mux per tail digit selects
between the two positions. At full size it is the tail of the previous valid
word in both rates. When A is below 23 the tail spans more than one previous
word (at A = 16 it holds 7 samples of word w-2 and all of word w-1), and the
tail feeds its own load through the mux.

In R106 the phases ``N_SYM``/2 and above are computed from the samples on the
upper half of ``i_word``, and their outputs carry no meaning for the lane. The
lower phases read only the tail and the lower half, so in R106 the lower half
of ``o_y`` equals the output of a unit of ``N_SYM``/2 phases on the same
active samples. ``nt_rxfe`` holds the upper half of its word at zero in R106,
so the upper phases see little toggling.

``i_rate`` changes only while the unit is held in reset, and the unit treats
it as static. An assertion checks that it holds in every cycle in which
``i_rst_n`` is high in that cycle and the one before.

Timing
======

The critical cycle is cycle 1, which holds the select mux behind the digit and
multiple fan-out and 6 compressor levels. The split between stages 2 and 3 is
the ``LEVELS_FIRST`` constant of ``nt_ffe`` and can be moved without changing
the latency. The lane vectors are wiring only, so the netlist holds the same
per-phase select muxes and compressors as a phase-by-phase description.

Each digit register drives the muxes of 24 phases across 12 bits, and the
digit fan-out is left to buffering in layout. The tail rate mux sits between
stage 1 and the tail register, off the path into the compressor rows.

Stages 2 and 3 are computed inside their clocked blocks, because a simulator
that allows writes to every signal (as cocotb builds do) would otherwise
evaluate them again on every input change, several times per clock cycle.
