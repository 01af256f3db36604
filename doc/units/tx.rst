.. ============================================================================
.. tx.rst : transmit path unit nt_tx
.. ============================================================================

===========================
nt_tx Transmit Path
===========================

.. sectnum::

Design
======

``nt_tx`` turns one host or PRBS word of 2 N_SYM bits per cycle into N_SYM
DAC codes. The word is Gray mapped, optionally precoded with 1/(1+D) mod 4
and shaped by a four-tap FIR with one pre-cursor and two post-cursor taps.
The unit has no backpressure. It accepts a word in every cycle after reset and
sends a DAC word in every cycle, three cycles later. The rules for the source,
the map, the precoder and the FIR are those of the Lane Interface
Specification, section Transmit path, and the handshake is that of section
Host transmit.

The word holds A active symbols, symbols 0 to A-1, with A = N_SYM in R212 and
A = N_SYM/2 in R106. The unit behaves in each rate as a unit of A symbols on
the lower part of the word. Host bits of the inactive symbols have no effect,
and their DAC codes are zero. The rate on ``i_rate`` changes only while the
unit is held in reset.

The pipeline has three register stages. The table below lists them.

.. table:: Pipeline stages

   =====  ==============================  ===========================================
   Stage  Logic before the register       Registers
   =====  ==============================  ===========================================
   1      PRBS generators, source select  source bits, precode flag, FIR taps, valid
   2      Gray map, precoder prefix,      precoded symbols, tap multiples, valid,
          tap multiples                   carry
   3      FIR, saturation                 DAC codes, FIR history
   =====  ==============================  ===========================================

A host word taken in cycle t is in stage 1 in cycle t+1, in stage 2 in cycle
t+2 and on ``o_dac_word`` in cycle t+3. The depth is the constant
``TX_LATENCY`` (3) of the package ``nt_pkg``, counted from the cycle in which
the word is taken (``i_tx_valid`` and ``o_tx_ready`` high) to the cycle in
which its codes are on ``o_dac_word``, and is the same in both rates.

Ports
=====

The ports are listed below. Every port is synchronous to ``i_clk``.

.. table:: Ports

   ===================  ===  ==========  =====  ==================================================
   Name                 Dir  Type        Reset  Description
   ===================  ===  ==========  =====  ==================================================
   ``i_clk``            in   logic       --     clock
   ``i_rst_n``          in   logic       --     synchronous reset, active low
   ``i_rate``           in   rate_e      --     rate in force, static out of reset
   ``i_tx_data``        in   2 N_SYM     --     host bits, symbol i in [2i+1:2i]
   ``i_tx_valid``       in   logic       --     host word offered
   ``o_tx_ready``       out  logic       0      host word accepted when valid and ready
   ``i_src``            in   tx_src_e    --     host, PRBS-15, PRBS-31 or zero
   ``i_precode``        in   logic       --     precoder enable
   ``i_fir_pre``        in   txtap_t     --     pre-cursor tap
   ``i_fir_main``       in   txtap_t     --     main tap
   ``i_fir_post1``      in   txtap_t     --     first post-cursor tap
   ``i_fir_post2``      in   txtap_t     --     second post-cursor tap
   ``i_clr_cnt``        in   logic       --     clear the underrun counter
   ``o_dac_word``       out  dac_t [N]   0      DAC codes, code i for symbol i, zero from A up
   ``o_underrun``       out  logic       0      host source selected and no word offered
   ``o_underrun_cnt``   out  32 bits     0      underrun count (``TX_UNDERRUN_CNT``)
   ===================  ===  ==========  =====  ==================================================

The parameter ``N_SYM`` sets the word size. It defaults to 320 and must be
even, with N_SYM/2 at least 2. The unit is also built at 4 and 64 symbols.

Handshake and controls
======================

The transmit valid bit is a register that is cleared in reset and set in
every later cycle, gated by ``i_rst_n`` itself. It drives ``o_tx_ready``, so
ready is low in the first cycle of a reset that arrives under traffic, which a
register alone could not give. The PRBS generators, the precoder carry and the
FIR history move only with valid words.

The source select, the precoder enable and the four FIR taps are registered
with the word in stage 1 and travel with it, so a change acts on whole words.
The first symbol of the next word, which the pre tap of the last symbol uses,
is precoded with the next word's own enable. In R106 the selected word is
cleared from bit N_SYM up before the stage 1 register, so the idle half of the
datapath does not follow the host bits.

``o_underrun`` is registered and is high in the cycle after a ready cycle with
the host source selected and ``i_tx_valid`` low. The 32-bit underrun counter
counts the same events at the same edge and saturates at its maximum.
``i_clr_cnt`` clears it and takes priority over an increment in the same cycle.

PRBS generator
==============

Two generators run side by side, one for PRBS-15 and one for PRBS-31, and
both advance by 2A bits (the active bits of a word) in every cycle after
reset, whichever source is selected. Each holds the last ORDER bits of its
sequence, oldest in bit 0, and resets to all ones.

Every output bit and every next-state bit is a fixed XOR of state bits. The
masks come from the stream table of the pattern in the package
``nt_prbs_pkg``. Row j of the table is the set of state bits whose XOR is
stream bit j, where stream bit j is state bit j for j < ORDER and stream bit
ORDER + k is output bit k. The table has ORDER + 2 NT_SYMS rows. Output bit k
uses row ORDER + k in both rates. The next state after an advance of B bits
is rows B to B + ORDER - 1, so the unit holds two next-state tables, rows N_SYM
up for R106 and rows 2 N_SYM up for R212, and the rate selects between their
results with one 2:1 mux in front of the state register. Each bit is a single
reduction of at most ORDER inputs, five XOR levels for PRBS-31, and no bit
depends on another output bit.

The package is generated by the script ``dv/tests/cases/gen_prbs_masks.py``
from the two recurrences and is not edited by hand. The PRBS checker of
``nt_mon`` uses the same tables.

Precoder
========

The precoder recurrence is a ripple of N_SYM subtractions, which is too deep
for one cycle. With q(n) = (-1)^n p(n) it becomes a running sum,
q(n) = q(n-1) + (-1)^n g(n) mod 4, which a Sklansky prefix tree of 2-bit adders
forms in ceil(log2(N_SYM)) levels (9 at full size). The carry p(-1) from the
previous word is applied after the tree with the sign of each position, so it
does not add to the depth. Output n depends only on symbols 0 to n and the
carry, so the same tree serves both rates. With the precoder off the Gray
symbols pass unchanged, and the carry still loads the last active symbol sent.

The carry is symbol A-1 of the word, taken through one 2:1 rate mux (symbol
N_SYM/2-1 or N_SYM-1). It resets to 0 and loads only while the stage 1 word is
valid.

FIR
===

The four multiples of each tap (-3c, -c, +c, +3c) are formed once per word in
stage 2 and registered with the word. They are shared by all symbols, so each
symbol needs only four 4:1 selections of 8-bit values and a four-input 10-bit
sum before saturation to the DAC code. Each multiple register drives every
symbol of the word (320 loads at full size) and relies on buffer insertion in
layout. The history holds the last two active symbols of the previous word
(symbols A-2 and A-1, through one 2:1 rate mux) and resets to level index 0.
The pre tap of symbol A-1 takes symbol 0 of the word in stage 2, straight from
the precoder output, so the FIR stage sees a word and the first symbol of its
successor in the same cycle. In R106 the pre tap input of symbol N_SYM/2-1 is
switched to that symbol by a 2:1 rate mux, and in R212 only symbol N_SYM-1
uses it.

The DAC register resets to zero and loads only while the stage 2 word is
valid, so it holds zero for the three cycles after reset until the first word
arrives. Its inactive part loads zero, so in R106 codes N_SYM/2 to N_SYM-1 are
zero in every cycle after the first reset edge.

No sum, count or threshold of the unit spans the symbols of a word, so the
counting rule of the two rates does not apply here. The underrun counter
counts words.

Assertions
==========

The concurrent assertions at the end of ``nt_tx``, ``nt_tx_fir`` and
``nt_tx_prbs`` are listed below.

.. table:: Assertions

   ========================  ===========================================================
   Name                      Property
   ========================  ===========================================================
   a_ready_reset             ready is low while ``i_rst_n`` is low
   a_ready_run               ready is high after two cycles with ``i_rst_n`` high
   a_underrun_count          every unsaturated, uncleared underrun adds one to the count
                             as it stands, and the count holds otherwise
   a_underrun_host           an underrun follows a cycle with the host selected and no word
   a_next_word_valid         the FIR stage always has a valid successor word
   a_carry_hold              the precoder carry holds while stage 1 is not valid
   a_precode_recurrence      every prefix output meets p(n) + p(n-1) = g(n) mod 4
   a_rate_stable             ``i_rate`` holds while out of reset
   a_idle_codes              in R106 the codes from N_SYM/2 up are zero
   a_code_range              every code is within three times the summed tap magnitudes
   a_state_reset             each PRBS state is all ones after reset
   a_state_hold              each PRBS state holds when not advanced
   a_state_nonzero           each PRBS state never reaches zero
   ========================  ===========================================================
