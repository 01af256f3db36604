.. ============================================================================
.. mse.rst : MSE estimator nt_mon_mse
.. ============================================================================

==============
MSE Estimator
==============

.. sectnum::

Design
======

``nt_mon_mse`` is the MSE estimator of ``nt_mon``. It squares the error
samples of the DFE error stage and averages them over a window of cycles. The
result feeds the ``MSE`` register, the SNR estimate, the sequencer and the
divergence guard of ``nt_adapt``. The mean is formed without a divider,
because the estimator averages a power-of-two number of symbols of each word
over a power-of-two number of cycles. In R212 the word holds twice the active
symbols of R106, and the estimator averages twice the symbols of each word with
one more right shift, so the MSE has the same per-symbol scale in both rates.

The datapath is a five-stage pipeline: clamped magnitudes, squares, sums of
eight, the word sum and the window accumulator.

Ports
=====

The ports of ``nt_mon_mse`` are listed below.

.. table:: nt_mon_mse ports

   ================  ===  ================  ============================================
   Name              Dir  Type              Function
   ================  ===  ================  ============================================
   ``N_SYM``         par  int               symbols per word
   ``i_clk``         in   logic             DSP clock
   ``i_rst_n``       in   logic             synchronous reset, active low
   ``i_rate``        in   ``rate_e``        rate in force, static out of reset
   ``i_err``         in   ``err_t`` x N     ``nt_lbdfe`` ``o_err``
   ``i_valid``       in   logic             ``nt_lbdfe`` ``o_err_valid``
   ``i_win``         in   logic [3:0]       ``MON_CTRL.MSE_WIN``
   ``o_mse``         out  logic [15:0]      mean squared error of the last window
   ``o_mse_valid``   out  logic             high for one cycle when ``o_mse`` changes
   ================  ===  ================  ============================================

``nt_mon`` passes them on as ``i_err``, ``i_err_valid``, ``i_mse_win``,
``o_mse`` and ``o_mse_valid``.

MSE estimator rules
===================

Cycles are counted at ``i_err``. The first window opens in the first cycle
after reset in which ``i_valid`` is high, and every window is followed
directly by the next. A window is 2^n cycles with n = ``MSE_WIN`` + 4, where
``MSE_WIN`` is read in the first cycle of the window and kept to its end.

The estimator uses the first Q symbols of every word, all of them active. In
R106 Q = P, with P = 128 when ``N_SYM``/2 is at least 128 and P = ``N_SYM``/2
otherwise (P must be a power of two of at least 8). In R212 Q = 2P, so the full
size uses symbols 0 to 127 of 160 active symbols in R106 and symbols 0 to 255 of
320 in R212. The square of symbol n is

   s(n) = min(abs(e(n)), 255)^2

so a symbol with a larger error counts as 255^2. The window sum S adds s(n)
for n = 0 to Q - 1 over every valid word of the window. Words whose valid bit
is low add nothing but still take their cycle. At the end of the window

   MSE = floor( S / 2^(n + log2 Q) )

in FFE output LSB squared, where log2 Q = log2 P + 1 in R212. Because every
square is at most 65025, the result is at most 65025 and fits the 16-bit
register without further saturation. The window length is counted in cycles
and is the same in both rates. In R106 the squares of symbols P to 2P-1 are
gated to zero before the sums.

If the last cycle of a window is cycle c at ``i_err``, ``o_mse`` takes the
result and ``o_mse_valid`` is high in cycle c + 5. ``o_mse`` holds the result
until the next window closes, and it is zero before the first.

Assertions
==========

The module carries the concurrent assertions below.

.. table:: Concurrent assertions

   ==================  ============================================================
   Assertion           Property
   ==================  ============================================================
   ``a_mean_fits``     the mean of a closed window is below 2^16
   ``a_valid_pulse``   ``o_mse_valid`` lasts one cycle
   ``a_mse_known``     ``o_mse`` and ``o_mse_valid`` are never unknown
   ==================  ============================================================

The estimator has no testbench of its own and is tested at the top level.
