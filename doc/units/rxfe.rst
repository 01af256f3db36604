.. ============================================================================
.. rxfe.rst : receive front end unit nt_rxfe
.. ============================================================================

===================================
Receive Front End Microarchitecture
===================================

.. sectnum::

Design
======

``nt_rxfe`` registers the ADC word or the loopback word, corrects every sample
with the offset and gain of its ADC slice, and passes the word with its valid
bit and coefficient set to ``nt_ffe``. It also counts rail samples, runs signal
detect and holds and adapts the slice banks. The word holds ``N_SYM`` samples
(320 at full size), and sample i comes from slice i mod ``N_SLICE``. In R212
every sample is active, and in R106 only the lower half. The datapath latency
is 3 cycles in both rates. The RTL is held in the files below.

.. table:: Source files

   ======================  ==========================================================
   File                    Content
   ======================  ==========================================================
   ``nt_rxfe.sv``          input register, correction, rail counter
   ``nt_rxfe_slice.sv``    slice banks and slice adaptation
   ``nt_rxfe_sigdet.sv``   windowed mean-magnitude signal detect
   ======================  ==========================================================

Ports
=====

The datapath ports are those of the specification. The other ports connect to
``nt_regs`` and ``nt_seq`` and are listed below.

.. table:: Ports

   =====================  ===  ===============================  ==============================================
   Name                   Dir  Type                             Description
   =====================  ===  ===============================  ==============================================
   ``i_rate``             in   ``rate_e``                       rate in force, static out of reset
   ``i_adc_word``         in   ``sample_t [N_SYM-1:0]``         ADC samples
   ``i_dac_word``         in   ``dac_t [N_SYM-1:0]``            DAC codes for loopback
   ``i_loopback``         in   ``logic``                        ``CTRL.LOOPBACK``
   ``i_live_coef``        in   ``coef_t``                       live set, captured with the word
   ``o_word``             out  ``sample_t [N_SYM-1:0]``         corrected samples
   ``o_valid``            out  ``logic``                        word valid
   ``o_coef_next``        out  ``coef_t``                       set of the word on ``o_word`` next cycle
   ``i_slice_we_ofs``     in   ``logic``                        APB write of the offset of ``SLICE[i_slice_idx]``
   ``i_slice_we_gain``    in   ``logic``                        APB write of the gain of ``SLICE[i_slice_idx]``
   ``i_slice_idx``        in   ``logic [4:0]``                  slice written
   ``i_slice_ofs``        in   ``ofs_t``                        offset written
   ``i_slice_gain``       in   ``gain_t``                       gain written
   ``o_slice_ofs``        out  ``ofs_t [N_SLICE-1:0]``          live offsets
   ``o_slice_gain``       out  ``gain_t [N_SLICE-1:0]``         live gains
   ``o_slice_ofs_lg``     out  ``ofs_t [N_SLICE-1:0]``          last-good offsets
   ``o_slice_gain_lg``    out  ``gain_t [N_SLICE-1:0]``         last-good gains
   ``i_snap``             in   ``snap_cmd_t``                   snapshot commands from ``nt_seq``
   ``i_adapt_en``         in   ``logic``                        slice adaptation enable
   ``i_adapt_hold``       in   ``logic``                        slice adaptation hold
   ``i_slice_win``        in   ``logic [3:0]``                  window exponent of the active profile
   ``i_offset_freeze``    in   ``logic``                        ``SLICE_CTRL.OFFSET_FREEZE``
   ``i_gain_freeze``      in   ``logic``                        ``SLICE_CTRL.GAIN_FREEZE``
   ``i_sd_win``           in   ``logic [3:0]``                  ``SIGDET.WIN``
   ``i_sd_on``            in   ``logic [7:0]``                  ``SIGDET.ON``
   ``i_sd_off``           in   ``logic [7:0]``                  ``SIGDET.OFF``
   ``o_sig_det``          out  ``logic``                        signal detect flag
   ``i_clr_cnt``          in   ``logic``                        ``CMD.CLR_CNT``
   ``o_sat_cnt``          out  ``logic [31:0]``                 ``ADC_SAT_CNT``
   ``o_sat_event``        out  ``logic``                        the count rose
   =====================  ===  ===============================  ==============================================

Pipeline
========

The stages are listed below, with the word on ``i_adc_word`` in cycle 0.

.. table:: Pipeline stages

   =====  ============================================  ==========================================
   Stage  Logic before the register                     Register content
   =====  ============================================  ==========================================
   1      loopback mux (DAC code times 2), idle zero    sample, valid, live set
   2      4x - o(s), times g(s)                         21-bit signed product, valid, set
   3      rnd(p / 2^11), sat_8, idle zero               ``o_word``, ``o_valid``
   =====  ============================================  ==========================================

The input valid is zero in reset and one from the first clock edge after reset.
The set on ``i_live_coef`` is registered with the word in stage 1 and leaves on
``o_coef_next`` from stage 2. The difference 4x - o(s) takes 11 bits and the
product with the 10-bit gain takes 21 bits, so the product is exact.

The word in stage 1 is corrected with the live offsets and gains held in that
cycle. An APB write of a slice presented in cycle t therefore applies from the
word presented in cycle t on.

Line rates
==========

``i_rate`` selects the active samples of every word. In R212 all ``N_SYM``
samples are active, and in R106 samples 0 to ``N_SYM``/2 - 1 are active. The
number of active samples of a word is written A below, as in the Lane Interface
Specification, and P = A / ``N_SLICE`` is the number of active samples of each
slice in a word. Their values at full size are listed below.

.. table:: Active samples per word at full size

   =====  =====  ===================
   Rate   A      P (``N_SLICE`` 32)
   =====  =====  ===================
   R106   160    5
   R212   320    10
   =====  =====  ===================

In R106 stage 1 loads zero in place of every inactive sample, whatever the ADC
or loopback word holds there, and stage 3 drives zero on the inactive half of
``o_word``. The idle half of the pipeline therefore does not toggle. The rail
counter reads stage 1, and the signal detect and the slice statistics read
``o_word``, so an inactive sample adds nothing to any count or sum. The
loopback word has the form of the DAC word in both rates.

Every count is a raw count of active samples. A threshold compared with a sum
over the samples of a window keeps its meaning per sample, so it is scaled by
A or P and, for the same register value, is twice as large in R212 as in
R106. Windows are counted in words and are the same in both rates. The sums and
their thresholds are listed below.

.. table:: Sums and thresholds per rate

   ====================  =================================  ========================================
   Sum                   Terms of one word                  Compared
   ====================  =================================  ========================================
   rail count            active samples at -128 or +127     not compared
   signal detect sum S   abs(x') of the A active samples    floor(S / 2^n) with A ON and A OFF
   slice sum S(s)        x' of the P active samples of s    with +/- P 2^(n-3)
   slice magnitude M(s)  abs(x') of the same samples        N_SLICE M(s) with M +/- floor(M / 128)
   ====================  =================================  ========================================

The gain dead zone is a fraction of the all-slice magnitude M of the same
window, so it follows the rate with no scaling of its own.

``i_rate`` changes only while the unit is held in reset, and the unit treats
it as static. An assertion checks that it holds in every cycle in which
``i_rst_n`` is high in that cycle and the one before.

Rail counter
============

In cycle 1 the active samples of stage 1 at -128 or +127 are counted, and the
count of a valid word is registered. In cycle 2 the count is added to ``o_sat_cnt``,
which saturates at 2^32 - 1. A rail sample of the word presented in cycle t is
in ``o_sat_cnt`` in cycle t + 3. ``o_sat_event`` is high in the cycle in which
``o_sat_cnt`` shows a larger value than in the cycle before. When
``i_clr_cnt`` is high in a cycle, the counter is zero in the next cycle and the
count registered in that cycle is lost.

Signal detect
=============

Signal detect works on the words on ``o_word``. Stage 1 sums the magnitudes of
each group of ``N_SLICE`` samples and stage 2 adds the word sum to the window
accumulator. The inactive samples of an R106 word are zero, so the word sum
holds the A active samples. The window counter counts valid words, and the
word that brings it to 2^n, with n = ``i_sd_win`` + 4, closes the window. The
sum S of the window is then compared in stage 3 with the thresholds as
floor(S / 2^n) against A ``i_sd_on`` and A ``i_sd_off``, which is exact and
needs no multiply by 2^n. The threshold A ON is formed as (``N_SYM``/2) ON,
shifted left by one in R212. The flag is set when the set test holds and cleared
when only the clear test holds. A new flag value is on ``o_sig_det`` 3 cycles
after the last word of its window was on ``o_word``.

A smaller ``SIGDET.WIN`` written while a window is open closes that window at
the next valid word, with the sum of all its words and the new n.

Slice banks
===========

Each slice has a live, a host, a candidate and a last-good copy of its offset
and gain, all reset to offset 0 and gain 512. The updates of one cycle are
listed below in order of priority.

.. table:: Slice bank updates

   ====================  ==========================================================
   Event                 Effect on slice s
   ====================  ==========================================================
   APB write of slice s  live, host, candidate and last-good take the written field
   ``i_snap.fallback``   live takes the host copy
   ``i_snap.restore``    live takes the last-good copy
   ``i_snap.capture``    candidate takes the live copy
   ``i_snap.promote``    last-good takes the candidate copy
   ====================  ==========================================================

Capture and promote act independently of the live-bank updates in the same
cycle and read the values held before the clock edge. An adaptation step or
re-centering of slice s is an update of the lowest priority. It is applied only when none of the events above changes the live
copy of slice s in that cycle.

The offset and the gain are written separately. ``i_slice_we_ofs`` writes the
offset and ``i_slice_we_gain`` the gain, and a write of one field leaves the
other field of every copy to its own update of that cycle (its adaptation step,
re-centering, restore, fallback, capture or promote).

Slice adaptation rules
======================

Slice adaptation drives the mean of the corrected samples of every slice to
zero with its offset, and the mean magnitude of every slice to the all-slice
mean magnitude with its gain. It works on the active samples of the words on
``o_word``. Each slice keeps two sums over a window, and at the end of the window every offset and
every gain moves by at most one code. Two cycles after each gain step the
gains are re-centered so that their mean stays at 1.0. A stuck slice therefore
ends at a clamp alone, and the common gain cannot drift.

Window
------

In cycle t the adaptation is active when ``i_adapt_en`` is high,
``i_adapt_hold`` is low and neither ``i_snap.restore`` nor
``i_snap.fallback`` is high. A word on ``o_word`` is taken when ``o_valid``
is high and the adaptation is active in its cycle. With P = A / N_SLICE
(section `Line rates`_) and x'(i) the corrected samples, each taken word adds,
for every slice s,

- S(s) += sum of x'(i) over the P active samples i with i mod N_SLICE = s,
- M(s) += sum of abs(x'(i)) over the same samples (abs(-128) = 128).

The adder tree of each slice spans all ``N_SYM`` / ``N_SLICE`` samples of the
slice, and the inactive samples of an R106 word are zero.

A window closes with the taken word that brings its count of taken words to
2^n or more, with n = ``i_slice_win`` + 4 in the cycle of that word. A lower
``i_slice_win`` therefore closes an open window at the next taken word. The
next taken word starts a new window with zero sums and count.

In a cycle with ``i_adapt_en`` low, ``i_snap.restore`` high or
``i_snap.fallback`` high, the open window is discarded together with every
word taken up to and including that cycle, and no word is taken.
``i_adapt_hold`` alone keeps the open window and takes no word.

Step decisions
--------------

With M = the sum of M(s) over all slices of the closed window and
D = floor(M / 128), the decisions of slice s are listed below.

.. table:: Step decisions at the end of a window

   ==========================================  =========================
   Condition                                   Decision
   ==========================================  =========================
   S(s) > P 2^(n-3)                            offset up one code
   S(s) < -P 2^(n-3)                           offset down one code
   N_SLICE M(s) < M - D                        gain up one code
   N_SLICE M(s) > M + D                        gain down one code
   ==========================================  =========================

The offset dead zone is a slice mean of 1/8 ADC LSB in both rates, so P
2^(n-3) is formed as (``N_SYM`` / 2 ``N_SLICE``) 2^(n-3) shifted left by one
more in R212. The gain dead zone is 1/128 of the all-slice mean magnitude. An offset code is 1/4 ADC LSB and a gain
code is 1/512. Raising the offset lowers the corrected samples, so a positive
mean raises the offset.

Steps and clamps
----------------

The decisions of a window whose last word was on ``o_word`` in cycle t are
applied at the end of cycle t + 4. The window is discarded if ``i_adapt_en``
is low, or a restore or fallback is issued, in any cycle from t + 1 to t + 3.
Its step is dropped if the adaptation is not active in cycle t + 4.
``i_offset_freeze`` in cycle t + 4 drops the offset steps and
``i_gain_freeze`` drops the gain steps. The cycles t + 4 to t + 6 of one
window (step, mean and re-centering) never meet those of another, because
every window is at least 16 words long.

A step never moves a value further out of its clamp range, which is listed
below. A value written outside the range by the host can only move back toward
it.

.. table:: Adaptation clamps

   =========  ==========  ==========  =====================
   Value      Minimum     Maximum     In ADC terms
   =========  ==========  ==========  =====================
   offset     -128        +128        +/-32 ADC LSB
   gain       448         576         0.875 to 1.125
   =========  ==========  ==========  =====================

An offset moves up only if it is below 128 and down only if it is above -128.
A gain moves up only if it is below 576 and down only if it is above 448.

Gain re-centering
-----------------

Re-centering takes two cycles. The mean deviation of the gains is registered
at the end of cycle t + 5 (the mean cycle), and every gain is moved by it at
the end of cycle t + 6 (the re-centering cycle). With g(s) the live gains held
in cycle t + 5, the mean deviation is

   E = sum over s of (g(s) - 512)

   r = rnd(E / N_SLICE)

where rnd() is the rounding of the Lane Interface Specification (half away from
zero) and N_SLICE is a power of two, so the division is a shift.

Re-centering is applied at the end of cycle t + 6 when the gain steps of the
window were applied in cycle t + 4, that is when the adaptation was active and
``i_gain_freeze`` low in that cycle (whether or not any gain moved), and the
adaptation is active and ``i_gain_freeze`` is low in both cycle t + 5 and
cycle t + 6. With g(s) the live gains held in cycle t + 6, every gain is then
replaced by

   g'(s) = min( max( g(s) - r, min(g(s), 448) ), max(g(s), 576) )

so a gain inside the clamps stays inside them, and a gain outside them never
moves further out.

A restore or fallback in the mean cycle leaves the adaptation inactive, and no
step falls in that cycle, so the gains held in cycle t + 6 differ from those
of cycle t + 5 only by a host write of a gain in cycle t + 5. A gain written in
the mean cycle is moved by r from its written value in the re-centering cycle,
and r is the mean deviation of the gains held before the write. Without such a
write and without a clamp, the sum of the deviations is left within
+/-N_SLICE/2, which is a mean within half a code of 512.

A slice stuck at a constant inside the offset range has its offset driven to
the constant, its corrected samples driven to zero and its gain driven to 576.
The other gains then sit about (576 - 512) / (N_SLICE - 1) codes below 512,
which is 2 codes at N_SLICE = 32, and each window they step down once and are
re-centered once.

Snapshots and host writes
-------------------------

Capture, promote, restore, fallback and host writes act on the banks as
described in section Slice banks, and the adaptation changes only the live
copies. A host write of a field of slice s in a step or re-centering cycle
replaces the update of that field of slice s, and the other slices are updated
as usual. A host write of a gain in the mean cycle is described in section
Gain re-centering.
