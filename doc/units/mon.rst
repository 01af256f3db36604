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
a parallel generator (``nt_mon_lfsr``) that produces all active bits of a word
in one cycle, and counts the bits and words that differ from the prediction.

The unit also contains the error-burst histogram (``nt_mon_burst``), the MSE
estimator (``nt_mon_mse``), the SNR estimate (``nt_mon_snr``) and the eye
scanner (``nt_mon_eye``).

Rates
-----

A word holds A active symbols (2A active host bits), symbols 0 to A-1, with
A = N_SYM in R212 and A = N_SYM/2 in R106. Every monitor works on the active
symbols alone, so in each rate it behaves as a monitor of A symbols on the
lower part of the word, and symbols from A up have no effect on any state or
output. The rate on ``i_rate`` changes only while the unit is held in reset.

Every count is a raw count of active symbols, bits or words. The only figure
reported as a per-symbol mean is the MSE, whose R212 sum takes one more right
shift, so the MSE and the SNR derived from it have the same scale in both
rates. No threshold of the monitors is compared with a sum over the symbols of
a word, so none is doubled in R212. The table below gives the rule for each
sum.

.. table:: Sums and thresholds per rate

   ====================  ==============================  ==================================
   Figure                R106                            R212
   ====================  ==============================  ==================================
   ``o_err_bits``        mismatches in bits 0 to 2A-1    the same, 0 to 2A per word
   ``o_err_words``       words with a mismatch           the same
   ``CHK_CTRL.LIMIT``    compared with E, in words       the same, not doubled
   lock streak           4 clean words                   the same
   ``o_burst``           bursts in the stream of the     the same
                         active symbols
   ``o_eye``             active symbols in the bin       the same, at most A 2^19
   ``o_mse``             P symbols, shift n + log2 P     2P symbols, shift n + log2 P + 1
   ``o_snr``             from ``o_mse``                  the same
   ====================  ==============================  ==================================

P is the MSE symbol count of the MSE Estimator document, section MSE estimator
rules.

Ports
=====

The ports of ``nt_mon`` are listed below. ``N_SYM`` must be a multiple of 32,
so that every rate has at least 16 active symbols (the burst tail) and 31
active bits (the PRBS-31 seed), and at most ``NT_SYMS``.

.. table:: nt_mon ports

   ===============  ===  ===========  ===================================================
   Name             Dir  Width        Function
   ===============  ===  ===========  ===================================================
   ``i_clk``        in   1            DSP clock
   ``i_rst_n``      in   1            synchronous reset, active low
   ``i_rate``       in   1            rate in force (``rate_e``), static out of reset
   ``i_bits``       in   2 N_SYM      host receive bits, bit 0 first in time
   ``i_valid``      in   1            host receive word valid
   ``i_enable``     in   1            checker enable (``CTRL.CHK_EN``)
   ``i_pattern``    in   1            0 PRBS-15, 1 PRBS-31 (``CTRL.CHK_PAT``)
   ``i_limit``      in   4            ``CHK_CTRL.LIMIT``
   ``i_reseed``     in   1            reseed command (``CMD.CHK_RESEED``)
   ``i_clr``        in   1            counter clear (``CMD.CLR_CNT``)
   ``o_lock``       out  1            checker locked
   ``o_lol``        out  1            high in the cycle of a word that loses the lock
   ``o_err_bits``   out  32           bit errors, saturating
   ``o_err_words``  out  32           erroneous words, saturating
   ===============  ===  ===========  ===================================================

All state resets to zero. The checker is then unseeded and unlocked.

Generator
=========

The state holds the last 31 bits of the expected stream, the newest in bit 30.
From the state the generator forms every bit of the next word as the parity of
a fixed set of state bits, so the word needs no serial steps. PRBS-15 uses only
the newest 15 state bits. The masks are the output rows of the stream tables
of the recurrences s(n) = s(n-15) xor s(n-14) and s(n) = s(n-31) xor s(n-28)
in the generated package ``nt_prbs_pkg`` (see the nt_tx Transmit Path document,
section PRBS generator). Bit k of the prediction uses row ORDER + k, the
PRBS-15 row placed on state bits 16 to 30.

The prediction is formed for all 2 N_SYM bits and the bits from 2A up are
masked out of the comparison. The state loads from the last 31 active bits,
bits 2A-31 to 2A-1 of the received or predicted word, through one 2:1 rate mux.

PRBS checker rules
==================

The checker follows the PRBS checker rules of the Nitre-DSP Lane Interface
Specification, section Monitors, for seeding, lock, loss of lock and counting.
The register fields of those rules reach the unit as the ports below.

.. table:: Register fields of the checker rules

   ======================  ===============
   Field                   Port
   ======================  ===============
   ``CTRL.CHK_EN``         ``i_enable``
   ``CTRL.CHK_PAT``        ``i_pattern``
   ``CMD.CHK_RESEED``      ``i_reseed``
   ``CHK_CTRL.LIMIT``      ``i_limit``
   ``CMD.CLR_CNT``         ``i_clr``
   ======================  ===============

A word is valid when ``i_valid`` is high, and the lock of the rules is
``o_lock``.

Timing
======

``o_lock`` reflects a word presented in cycle t from cycle t + 1. ``o_lol`` is
high in cycle t itself when that word clears the lock, so the
``INT_STATUS.CHK_LOL`` bit that ``nt_regs`` sets at the end of the cycle shows
from cycle t + 1, together with the lock. ``o_lol`` is decoded from the word
and the lock state and has no register of its own.

Error counters
==============

``o_err_bits`` and ``o_err_words`` are ``CHK_ERR_BITS`` and
``CHK_ERR_WORDS``. Their counting rule, their saturation and the cycles in
which a count and a clear (``i_clr``) take effect are those of the Nitre-DSP
Lane Interface Specification, section Monitors, with the ports of section
`PRBS checker rules`_. A counted word is a valid word with ``i_enable`` high,
``i_reseed`` low and ``o_lock`` high in the cycle in which it is presented.

Assertions
==========

The checker carries the concurrent assertions below.

.. table:: Concurrent assertions

   =====================  ===========  ===============================================
   Assertion              Module       Property
   =====================  ===========  ===============================================
   ``a_lol_on_fall``      nt_mon_chk   a pulse comes only with the lock falling after it
   ``a_lol_pulse``        nt_mon_chk   the pulse lasts one cycle
   ``a_bad_bound``        nt_mon_chk   E never exceeds 15
   ``a_bits_monotonic``   nt_mon_chk   without a clear the next bit count is at least the
                                       count as it stands, and above it only for a
                                       counted word
   ``a_words_monotonic``  nt_mon_chk   the same for the word count
   ``a_word_has_bits``    nt_mon_chk   an erroneous word has a non-zero bit count
   ``a_unlocked_silent``  nt_mon_chk   only words checked while locked are counted
   ``a_status_known``     nt_mon       lock and pulse never unknown out of reset
   ``a_rate_stable``      nt_mon       ``i_rate`` holds while out of reset
   ``a_idle_quiet``       nt_mon_chk   in R106 no symbol from N_SYM/2 up is in error
   =====================  ===========  ===============================================

Error-burst histogram
=====================

The burst histogram (``nt_mon_burst``) counts runs of symbol errors found by
the checker, sorted by length. The checker drives a symbol error vector
(``o_sym_err``) in which symbol i of a word is in error when bit 2i or bit
2i+1 differs from the prediction. Runs are counted across word boundaries, and
a word can end many runs.

Burst rules
-----------

The burst stream is the sequence of active symbols 0 to A-1 of the valid
words, symbol 0 first.
Cycles with ``i_valid`` low add nothing and change nothing. A valid word is
counted under the rule of section `Error counters`_ (``i_enable`` high,
``i_reseed`` low and ``o_lock`` high in the cycle in which it is presented). A
counted word enters the stream with its symbol errors, and a valid word that is
not counted enters as clean symbols.

A burst is a maximal run of erroneous symbols in the stream. It is recorded by
the word that holds the clean symbol ending it, so a run that reaches the end
of a word stays open into the next valid word. A burst of length l adds one to
``BURST[l-1]`` for l = 1 to 15 and to ``BURST[15]`` for l of 16 or more. A run
that is still open is not recorded. The run state resets to no open run and is
not changed by a clear.

The 16 counters are 32 bits wide and saturate at 2^32 - 1. They reset to zero.

Burst timing
------------

The bursts recorded by a word presented in cycle t are included in
``o_burst`` from cycle t + 4. ``i_clr`` in cycle c clears every counter at the
end of the cycle, so the bursts recorded by words presented up to cycle c - 3
are discarded and those recorded by words from cycle c - 2 on are counted.

Burst pipeline
--------------

Each word is extended with the last 16 active symbol errors of the previous
valid word (symbols A-16 to A-1, through one 2:1 rate mux). A burst ends at
position p when symbol p is in error and symbol p + 1 is clean, and its length
class follows from the 16 symbols up to p, so no serial scan over the word is
needed. The first end position is the last active symbol of the previous word,
which records a run closed by symbol 0, and the last is symbol A-2. In R106 the
end positions from N_SYM/2 up are masked, because the inactive symbols are not
part of the stream. The stages are listed below.

.. table:: Burst histogram pipeline

   =====  =================================================================
   Stage  Function
   =====  =================================================================
   0      symbol error vector masked by the count rule, registered
   1      one-hot length class per end position, counted in groups of 16
   2      bursts per length class in the word
   3      32-bit saturating counters
   =====  =================================================================


SNR estimate
============

The SNR estimate (``nt_mon_snr``) is formed from the MSE of each closed window
and the signal power of the live levels, with a log table and no divider. It
is updated at the end of every MSE window.

SNR rules
---------

With L(q) the four levels on ``i_level`` in the cycle in which
``i_mse_valid`` is high and M the MSE on ``i_mse`` in that cycle, the signal
power is the mean of the squared levels, S / 4 with S the sum of L(q)^2. The
estimate is 10 log10(S / (4 M)) in 1/16 dB, computed as follows.

For x >= 1 with leading one at bit p, the mantissa index m is formed by the 7
bits below the leading one, with zeros appended when p < 7, so that
m = floor(x 2^(7-p)) - 128. The fixed-point logarithm is

   LOG(x) = 256 p + T(m),   T(m) = round(256 log2(1 + m / 128))

with LOG(0) = 0. T is a 128-entry table of 8-bit values, from T(0) = 0 to
T(127) = 255. With D = LOG(S) - LOG(M) - 512 the result is:

.. table:: SNR result

   ==============  =============================================
   Case            SNR (u16, 1/16 dB)
   ==============  =============================================
   M = 0           65535
   D <= 0          0
   otherwise       rnd(12330 D / 2^16)
   ==============  =============================================

The constant 12330 is round(2^16 160 log10(2) / 256). The largest result is
867 (all levels at -512 and M = 1). The error against the exact
160 log10(S / (4 M)) is below 1.3 LSB (0.08 dB), from the mantissa truncation,
the table rounding and the final rounding.

The table is built at elaboration by a constant function in the RTL.

SNR timing
----------

A window whose ``i_mse_valid`` is high in cycle t gives its estimate on
``o_snr`` from cycle t + 6, held until the next estimate. ``o_snr`` resets to
zero.


Eye scanner
===========

The eye scanner (``nt_mon_eye``) builds a 64-bin histogram of the FFE outputs.
It dwells on one bin at a time, counts the active symbols of the valid FFE
words that fall in that bin, stores the count and steps to the next bin, so one
complete scan takes 64 dwell windows. The 64 counts are held in registers. In
R106 the bin compare of the inactive symbols is gated off.

Eye rules
---------

Bin b covers the FFE outputs -512 + 16 b to -497 + 16 b, so the bin of y is
floor((y + 512) / 16), which is y[9:4] with bit 9 inverted.

While ``i_enable`` (``CTRL.EYE_EN``) is high and ``i_clr`` is low, time is cut
into dwell windows of 2^(EYE_DWELL + 4) cycles. ``EYE_DWELL`` is read in the
first cycle of each window and kept to its end. The first window dwells on bin
0 and each following window on the next bin, wrapping from 63 to 0. A window
counts the active symbols in its bin of every word presented with ``i_valid``
high in its cycles. At the end of the window the count is stored in ``EYE[b]``, so
``EYE[b]`` holds the count of the last completed window on bin b.

A cycle with ``i_enable`` low or ``i_clr`` high restarts the scan. The window in
progress is dropped, the word of that cycle is not counted, and the next
enabled cycle starts a window on bin 0. ``i_enable`` low keeps the stored
counts, and a window that ended before the cycle is still stored. ``i_clr`` in
cycle c also clears every stored count at the end of cycle c, and a window that
ended in cycle c or earlier but is not yet stored is dropped.

A count is at most A 2^19 (83,886,080 in R106 and 167,772,160 in R212 at full
size), so it never saturates. The counts are held in 28 bits at full size and
read as 32-bit values with zero upper bits. The window length is counted in
cycles and is the same in both rates. The counts and the scan position reset to zero.

Eye timing
----------

The count of a window whose last cycle is t is on ``o_eye`` from cycle t + 3.
A complete scan takes 64 windows, 2^(EYE_DWELL + 10) cycles.


Monitor ports
=============

The ports below connect the burst histogram, the SNR estimate and the eye
scanner. The MSE on ``i_mse`` and ``i_mse_valid`` of the SNR estimate is taken
from the MSE estimator inside ``nt_mon``, and ``i_clr`` clears the burst counters
and the eye table as well as the checker counters.

.. table:: nt_mon ports of the histogram, SNR and eye scanner

   =================  ===  ===========  ===================================================
   Name               Dir  Width        Function
   =================  ===  ===========  ===================================================
   ``i_level``        in   4 x 10       levels of the live set, level q in [10q+9:10q]
   ``o_snr``          out  16           SNR estimate in 1/16 dB
   ``i_y``            in   10 N_SYM     FFE output word, symbol i in [10i+9:10i]
   ``i_err``          in   12 N_SYM     error samples, see the MSE Estimator document
   ``i_err_valid``    in   1            error word valid
   ``i_mse_win``      in   4            ``MON_CTRL.MSE_WIN``
   ``o_mse``          out  16           MSE of the last window
   ``o_mse_valid``    out  1            high for one cycle when ``o_mse`` changes
   ``i_y_valid``      in   1            FFE output word valid
   ``i_eye_enable``   in   1            eye scanner enable (``CTRL.EYE_EN``)
   ``i_eye_dwell``    in   4            ``MON_CTRL.EYE_DWELL``
   ``o_eye``          out  64 x 32      eye counts, bin b in [32b+31:32b]
   ``o_burst``        out  16 x 32      burst counts, ``BURST[l]`` in [32l+31:32l]
   =================  ===  ===========  ===================================================

The checker has one more output for the histogram.

.. table:: nt_mon_chk output for the histogram

   ===============  ===  ===========  ===================================================
   Name             Dir  Width        Function
   ===============  ===  ===========  ===================================================
   ``o_sym_err``    out  N_SYM        symbol i differs from the prediction in either bit,
                                      zero from A up
   ===============  ===  ===========  ===================================================

``o_sym_err`` is combinational from ``i_bits`` and the checker state and is
not qualified by the count rule.


Monitor assertions
==================

The histogram, the SNR estimate and the eye scanner carry the concurrent
assertions below.

.. table:: Concurrent assertions of the histogram, SNR and eye scanner

   =======================  ============  ===============================================
   Assertion                Module        Property
   =======================  ============  ===============================================
   ``a_hit_onehot``         nt_mon_burst  a burst end has one length class
   ``a_word_bound``         nt_mon_burst  a word ends at most A / 2 + 1 single bursts
   ``a_stale_silent``       nt_mon_burst  a word slot with no valid word counts nothing
   ``a_uncounted_clean``    nt_mon_burst  a word that is not counted enters clean
   ``a_count_monotonic``    nt_mon_burst  without a clear the next count is at least the
                                          count as it stands, and above it only for a
                                          valid word
   ``a_burst_known``        nt_mon_burst  counts never unknown out of reset
   ``a_power_fits``         nt_mon_snr    S is at most 4 x 512^2
   ``a_normalized``         nt_mon_snr    the MSE leading one lies within its 16 bits
   ``a_rounded_fits``       nt_mon_snr    a positive result fits below 65535
   ``a_snr_known``          nt_mon_snr    estimate never unknown out of reset
   ``a_bin_step``           nt_mon_eye    the bin holds, steps by one or restarts at 0
   ``a_bin_hold``           nt_mon_eye    the bin holds inside a running window
   ``a_window_bound``       nt_mon_eye    the cycle count stays inside its window
   ``a_acc_bound``          nt_mon_eye    a stored count is at most A 2^exponent
   ``a_store_clear``        nt_mon_eye    the table is zero after a clear
   ``a_eye_known``          nt_mon_eye    counts never unknown out of reset
   =======================  ============  ===============================================
