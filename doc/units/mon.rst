.. ============================================================================
.. mon.rst : lane monitor unit nt_mon
.. ============================================================================

====================
nt_mon Lane Monitors
====================

.. sectnum::

Design
======

``nt_mon`` contains the receive PRBS checker (``nt_mon_chk``). The checker
works on the host receive bits of valid words, bit 0 first in time, and
recognises PRBS-15 and PRBS-31 as defined in the Nitre-DSP Lane Interface
Specification, section Transmit path. It needs no seed from software. It loads
its generator state from the received bits, predicts the following words with
a parallel generator (``nt_mon_lfsr``) that produces all 320 bits of a word in
one cycle, and counts the bits and words that differ from the prediction.

The error-burst histogram, the MSE and SNR estimator and the eye scanner are not
part of this version of the unit.

Ports
=====

The ports of ``nt_mon`` are listed below. ``N_SYM`` must be a multiple of 8.

.. table:: nt_mon ports

   ===============  ===  ===========  ===================================================
   Name             Dir  Width        Function
   ===============  ===  ===========  ===================================================
   ``i_clk``        in   1            DSP clock
   ``i_rst_n``      in   1            synchronous reset, active low
   ``i_bits``       in   2 N_SYM      host receive bits, bit 0 first in time
   ``i_valid``      in   1            host receive word valid
   ``i_enable``     in   1            checker enable (``CTRL.CHK_EN``)
   ``i_pattern``    in   1            0 PRBS-15, 1 PRBS-31 (``CTRL.CHK_PAT``)
   ``i_limit``      in   4            ``CHK_CTRL.LIMIT``
   ``i_reseed``     in   1            reseed command (``CMD.CHK_RESEED``)
   ``i_clr``        in   1            counter clear (``CMD.CLR_CNT``)
   ``o_lock``       out  1            checker locked
   ``o_lol``        out  1            one-cycle pulse on loss of lock
   ``o_err_bits``   out  32           bit errors, saturating
   ``o_err_words``  out  32           erroneous words, saturating
   ===============  ===  ===========  ===================================================

All state resets to zero. The checker is then unseeded and unlocked.

Generator
=========

The state holds the last 31 bits of the expected stream, the newest in bit 30.
From the state the generator forms every bit of the next word as the parity of
a fixed set of state bits, so the word needs no serial steps. PRBS-15 uses only
the newest 15 state bits. The masks are computed at elaboration from the
recurrences s(n) = s(n-15) xor s(n-14) and s(n) = s(n-31) xor s(n-28).

PRBS checker rules
==================

Each valid word is compared with the word predicted from the state with the
pattern of ``i_pattern`` in the same cycle. A word is clean when all its bits
match the prediction and erroneous otherwise. The checker keeps a seed flag, a
clean-word count C while unlocked, and a window position and an erroneous-word
count E while locked. In every cycle the first of the following rules that
applies is used:

1. ``i_enable`` low or ``i_reseed`` high. The checker becomes unseeded and
   unlocked, and C, the window position and E are cleared. The word of the
   cycle is ignored and not counted, and no loss-of-lock pulse is given.
2. ``i_valid`` low. Nothing changes.
3. Unlocked. The state is loaded with the last 31 received bits of the word.
   The checker becomes seeded, unless the bits that the pattern uses (the last
   15 for PRBS-15, all 31 for PRBS-31) are all zero, in which case it becomes
   unseeded. If it was seeded before the word and the word is clean, C rises by
   one, and when C reaches 4 the lock is set and C, the window position and E
   are cleared. Otherwise C is cleared. Nothing is counted.
4. Locked. The word is counted (section `Error counters`_). With E' = E + 1 for
   an erroneous word and E' = E otherwise, E' > ``i_limit`` clears the lock,
   gives a loss-of-lock pulse and loads the state and the seed flag from the
   word as in rule 3, with C = 0. Otherwise the state takes the last 31
   predicted bits, E takes E', and after the 16th word of the window the
   window restarts with E = 0.

After a reset, an enable or a reseed the first valid word seeds the checker,
the next four valid words must all be clean, the lock is set by the fifth, and
counting starts with the sixth. An error while unlocked reseeds the checker
from that word at once. The word that causes a loss of lock is counted. With
``i_limit`` = 15 a loss of lock needs all 16 words of a window to be
erroneous. An all-zero stream never locks the checker, because a zero seed is
refused. A change of ``i_pattern`` while locked normally leads
to a loss of lock and a new seed with the new pattern.

Timing
======

``o_lock`` and ``o_lol`` reflect a word presented in cycle t from cycle t + 1.

Error counters
==============

A word is counted when it is valid, ``i_enable`` is high, ``i_reseed`` is low
and ``o_lock`` is high in the cycle in which it is presented. A counted word
adds its number of mismatched bits (0 to 2 N_SYM) to ``o_err_bits`` and one to
``o_err_words`` if that number is not zero. Both counters saturate at
2^32 - 1.

The count of a word presented in cycle t is included in the outputs from cycle
t + 3. ``i_clr`` in cycle c clears both counters at the end of the cycle, so the
words presented up to cycle c - 2 are discarded and the words from cycle c - 1
on are counted.

Assertions
==========

The checker carries the concurrent assertions below.

.. table:: Concurrent assertions

   =====================  ===========  ===============================================
   Assertion              Module       Property
   =====================  ===========  ===============================================
   ``a_lol_on_fall``      nt_mon_chk   a pulse comes only with lock falling
   ``a_lol_pulse``        nt_mon_chk   the pulse lasts one cycle
   ``a_bad_bound``        nt_mon_chk   E never exceeds 15
   ``a_bits_monotonic``   nt_mon_chk   bit count never falls without a clear
   ``a_words_monotonic``  nt_mon_chk   word count never falls without a clear
   ``a_word_has_bits``    nt_mon_chk   an erroneous word has a non-zero bit count
   ``a_unlocked_silent``  nt_mon_chk   only words checked while locked are counted
   ``a_status_known``     nt_mon       lock and pulse never unknown out of reset
   =====================  ===========  ===============================================
