.. ============================================================================
.. dec.rst : decoder unit nt_dec
.. ============================================================================

===========================
nt_dec Decoder
===========================

.. sectnum::

Design
======

``nt_dec`` takes the decision words of both detector paths, selects one by
detector mode, inverts polarity, decodes the 1/(1+D) mod-4 precoder and Gray
demaps the symbols to host bits. It is one register stage, so a word present
at the inputs in cycle t leaves on ``o_bits`` in cycle t+1. The decode rules
and the seam rule are those of the Lane Interface Specification, sections
Decoder and Detector mode change.

A word holds A active symbols, symbols 0 to A-1, with A = N_SYM in R212 and
A = N_SYM/2 in R106. In each rate the unit decodes as a unit of A symbols on
the lower part of the word. Decisions of the inactive symbols have no effect,
and their host bits are zero. The rate on ``i_rate`` changes only while the
unit is held in reset. The seam rule counts words and cycles, so it is the
same in both rates.

Ports
=====

The ports are listed below. Every port is synchronous to ``i_clk``.

.. table:: Ports

   =================  ===  ==========  =====  ==================================================
   Name               Dir  Type        Reset  Description
   =================  ===  ==========  =====  ==================================================
   ``i_clk``          in   logic       --     clock
   ``i_rst_n``        in   logic       --     synchronous reset, active low
   ``i_rate``         in   rate_e      --     rate in force, static out of reset
   ``i_dfe_dec``      in   sym_t [N]   --     DFE path decisions
   ``i_dfe_valid``    in   logic       --     DFE path word valid
   ``i_dfe_mode``     in   det_mode_e  --     detector mode of the DFE path word
   ``i_mlse_dec``     in   sym_t [N]   --     MLSE path decisions
   ``i_mlse_valid``   in   logic       --     MLSE path word valid
   ``i_mlse_mode``    in   det_mode_e  --     detector mode of the MLSE path word
   ``i_invert``       in   logic       --     polarity inversion
   ``i_precode``      in   logic       --     precoding decode
   ``o_bits``         out  2 N_SYM     --     host bits, symbol i in [2i+1:2i], zero from 2A up
   ``o_valid``        out  logic       0      host word valid
   ``o_seam``         out  logic       0      the word slot is a seam cycle
   =================  ===  ==========  =====  ==================================================

The parameter ``N_SYM`` sets the word size. It defaults to 320 and must be
even. The unit is also built at 8 and 64 symbols.

Path select and seam
====================

The mode of each path is forced to DFE while its valid bit is low, and the
two modes are compared. When they are equal, the DFE path mode selects the
word and its valid bit. When they differ, the cycle decodes nothing and
``o_seam`` is high one cycle later. ``o_valid`` is the decode of the cycle
before, cleared when the cycle before that was a seam cycle, so the register
that drives ``o_seam`` also holds the rule for the first word after a seam.
That word still loads the carry. Because the DFE path is the shallower one, no
word is decoded while the DFE path word is invalid.

``i_invert`` and ``i_precode`` act on the word decoded in the same cycle.

Decode
======

Every symbol is first inverted (q to 3-q, a bitwise complement of the level
index) when ``i_invert`` is high. With ``i_precode`` high, symbol n is then
added mod 4 to symbol n-1 of the same word, and symbol 0 to the carry. The
carry is symbol A-1 of the previous decoded word after inversion and before
decoding, taken through one 2:1 rate mux (symbol N_SYM/2-1 or N_SYM-1). It
resets to 0 and loads only in cycles that decode a word. Each decode depends
on its own word and the carry register alone, so the word is a single level of
2-bit adders with no ripple.

The bit register loads only in cycles that decode a word and has no reset,
because ``o_bits`` is undefined while ``o_valid`` is low. Its upper half loads
only in R212, and in R106 the upper half of ``o_bits`` is forced to zero after
the register, so it is zero in every cycle, also before the first decoded
word, and the idle half of the register does not toggle.

No sum, count or threshold of the unit spans the symbols of a word, so the
counting rule of the two rates does not apply here.

Close mode changes
==================

Mode changes closer than D + 1 = 7 words apart drop more words than a single
change, but the valid words stay in order, none is repeated, and each comes
from the detector of its own mode. The seam proof ``nt_dec_seam`` shows this
for any sequence of modes at 8 symbols in either rate with the precoder off,
and a word with no change within D + 1 words on either side always leaves
valid.

Assertions
==========

The concurrent assertions at the end of ``nt_dec`` are listed below.

.. table:: Assertions

   ========================  ===========================================================
   Name                      Property
   ========================  ===========================================================
   a_valid_reset             valid and seam are low after a reset cycle
   a_seam_not_valid          a seam slot is never valid
   a_after_seam              the slot after a seam slot is not valid
   a_carry_path              a valid word took the carry of its own path or was the first after
                             reset, and an MLSE word had no DFE word decoded in the D cycles before
   a_valid_source            a valid word came from valid words of the DFE and selected paths
   a_carry_hold              the carry holds in cycles that decode nothing
   a_dfe_mode_known          the DFE path mode is known while its word is valid
   a_mlse_mode_known         the MLSE path mode is known while its word is valid
   a_rate_stable             ``i_rate`` holds while out of reset
   a_idle_bits               in R106 the host bits from N_SYM up are zero
   ========================  ===========================================================
