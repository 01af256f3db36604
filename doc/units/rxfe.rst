===================================
Receive Front End Microarchitecture
===================================

.. sectnum::

Design
======

``nt_rxfe`` registers the ADC word or the loopback word, corrects every sample
with the offset and gain of its ADC slice, and passes the word with its valid
bit and coefficient set to ``nt_ffe``. It also counts rail samples, runs signal
detect and holds the slice banks. The datapath latency is 3 cycles.

.. table:: Source files

   ======================  ==========================================================
   File                    Content
   ======================  ==========================================================
   ``nt_rxfe.sv``          input register, correction, rail counter
   ``nt_rxfe_slice.sv``    live, host, candidate and last-good slice banks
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
   ``i_adc_word``         in   ``sample_t [N_SYM-1:0]``         ADC samples
   ``i_dac_word``         in   ``dac_t [N_SYM-1:0]``            DAC codes for loopback
   ``i_loopback``         in   ``logic``                        ``CTRL.LOOPBACK``
   ``i_live_coef``        in   ``coef_t``                       live set, captured with the word
   ``o_word``             out  ``sample_t [N_SYM-1:0]``         corrected samples
   ``o_valid``            out  ``logic``                        word valid
   ``o_coef_next``        out  ``coef_t``                       set of the word on ``o_word`` next cycle
   ``i_slice_we``         in   ``logic``                        APB write of ``SLICE[i_slice_idx]``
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
   1      loopback mux (DAC code times 2)               sample, valid, live set
   2      4x - o(s), times g(s)                         21-bit signed product, valid, set
   3      rnd(p / 2^11), sat_8                          ``o_word``, ``o_valid``
   =====  ============================================  ==========================================

The input valid is zero in reset and one from the first clock edge after reset.
The set on ``i_live_coef`` is registered with the word in stage 1 and leaves on
``o_coef_next`` from stage 2. The difference 4x - o(s) takes 11 bits and the
product with the 10-bit gain takes 21 bits, so the product is exact.

The word in stage 1 is corrected with the live offsets and gains held in that
cycle. An APB write of a slice presented in cycle t therefore applies from the
word presented in cycle t on.

Rail counter
============

In cycle 1 the samples of stage 1 at -128 or +127 are counted, and the count of
a valid word is registered. In cycle 2 the count is added to ``o_sat_cnt``,
which saturates at 2^32 - 1. A rail sample of the word presented in cycle t is
in ``o_sat_cnt`` in cycle t + 3. ``o_sat_event`` is high in the cycle in which
``o_sat_cnt`` shows a larger value than in the cycle before. When
``i_clr_cnt`` is high in a cycle, the counter is zero in the next cycle and the
count registered in that cycle is lost.

Signal detect
=============

Signal detect works on the words on ``o_word``. Stage 1 sums the magnitudes of
each group of ``N_SLICE`` samples and stage 2 adds the word sum to the window
accumulator. The window counter counts valid words, and the word that brings
it to 2^n, with n = ``i_sd_win`` + 4, closes the window. The sum A of the
window is then compared in stage 3 with the thresholds as floor(A / 2^n)
against ``N_SYM`` ``i_sd_on`` and ``N_SYM`` ``i_sd_off``, which is exact and
needs no multiply by 2^n. The flag is set when the set test holds and cleared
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
   APB write of slice s  live, host, candidate and last-good take the written value
   ``i_snap.fallback``   live takes the host copy
   ``i_snap.restore``    live takes the last-good copy
   ``i_snap.capture``    candidate takes the live copy
   ``i_snap.promote``    last-good takes the candidate copy
   ====================  ==========================================================

Capture and promote act independently of the live-bank updates in the same
cycle and read the values held before the clock edge.
