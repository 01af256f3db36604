.. ============================================================================
.. channel_model.rst : testbench channel, ADC and reference receiver
.. ============================================================================

=============================
Channel and Receiver Models
=============================

.. sectnum::

Design
======

The testbench models everything in front of the ADC port. A far-end
transmitter sends PAM4 symbols through a lossy copper channel and a CTLE.
Gaussian noise is added at the CTLE input, a VGA scales the result, and a
32-slice ADC samples it at the phase set by the interpolator code. A
double-precision receiver with the lane's tap counts (24 FFE taps and two DFE
taps) gives the reference SER of the accuracy target. A fixed-point copy of
the FFE and the sequence detector measures the SER of every branch-metric
scale S and width W.

Every model runs at either line rate of the lane, 53.125 GBd (R106) or
106.25 GBd (R212). Time is counted in UI of the line rate, and the channel,
CTLE, ADC word and interpolator step follow the rate as the sections below
state. R106 is the default, and its figures are those of the one-rate lane.

The models are NumPy classes in ``dv/model``, held in the files below.

.. table:: Model files

   ==================  ===========================================================
   File                Content
   ==================  ===========================================================
   ``nt_fartx.py``     far-end transmitter: sources, Gray map, precoder, FIR
   ``nt_channel.py``   channel, CTLE and VGA responses, noise colouring
   ``nt_adc.py``       time-interleaved ADC, interpolator phase, clock offset
   ``nt_floatrx.py``   MMSE solution with one or two DFE taps, double-precision
                       FFE, one- and two-tap DFE and Viterbi, quantized
                       coefficient set, accuracy operating points, echo channel
   ``nt_sweep.py``     fixed-point FFE, one- and two-tap DFE and block Viterbi,
                       metric sweep, two-tap and echo operating points
   ``nt_cdr_acq.py``   timing loop acquisition on these models
   ==================  ===========================================================

The channel-class presets of both rates are solved by
``dv/tests/cases/solve_presets.py`` on these models (section
`Channel-class presets`_).

Amplitudes in front of the VGA are in TX units, in which the nominal symbols
are -3, -1, +1 and +3. The VGA converts TX units to ADC LSB.


Far-end transmitter
===================

``FarTx`` sends host bits, PRBS-15 or PRBS-31. The PRBS recurrences, the
all-ones start, the bit order within a word, the Gray map and the precoder are
those of the Nitre-DSP Lane Interface Specification, section Transmit path. With
the host source, bits queued by ``push_bits`` are sent first, and random bits
from a seeded NumPy generator fill any gap.

The FIR has three taps (pre, main, post) and acts on the nominal symbols:

   out(n) = c_pre a(n+1) + c_main a(n) + c_post a(n-1)

The taps are used as given, with the default (0, 1, 0). A peak-limited
transmitter uses taps whose magnitudes add up to one. Every sent bit and symbol
is recorded for the checkers.


Channel
=======

The channel is a smooth copper line with skin-effect and dielectric loss. Its
insertion loss in dB is

   IL(f) = 25 (0.4 sqrt(f / fN) + 0.6 f / fN)

with fN = 26.5625 GHz, so the loss is exactly 25 dB at Nyquist, of which 10 dB
is skin effect and 15 dB dielectric loss. The phase is the minimum phase of this
magnitude, computed from the real cepstrum, which keeps the impulse response
causal. The DC gain is one.

The pulse response is the response to a one-UI hold of unit height through the
channel and the CTLE. It is computed by FFT over 1,024 UI at 64 points per UI.
The reference instant of a symbol is the peak of its CTLE code 0 pulse, 2.83 UI
after the start of the hold, and is the same for every CTLE code. The model
keeps the pulse from 8 UI before to 88 UI after the reference instant, which
holds all but -40 dB of its energy. A sample between two grid points is
interpolated linearly.

The loss of the kept impulse response at Nyquist is 24.999 dB, as printed by
``make sweep``. The model checks in ``make test`` hold it to within 0.05 dB of
25 dB.

In R212 a channel class is the same kind of line made shorter, so that its
loss at the R212 Nyquist frequency of 53.125 GHz is the class loss. The curve
keeps its shape in frequency, with the skin-effect share of 0.4 defined at
26.5625 GHz:

   IL(f) = L S(f) / S(fN),   S(f) = 0.4 sqrt(f / 26.5625 GHz) + 0.6 f / 26.5625 GHz

with L the class loss and fN the Nyquist frequency of the rate. In R106 S(fN)
is one and the curve is the one above. At 53.125 GHz the 25 dB class has
8.0 dB of skin effect and 17.0 dB of dielectric loss, and its kept impulse
response has a loss of 25.006 dB there. Times and the echo delay are in UI of
the rate, and the FFT grid is 1,024 UI at 64 points per UI in both rates. The
specification's reset-set paragraph gives the class split as 10 dB of skin
effect at Nyquist. Applied at 53.125 GHz, that reading would make the R212
channel in UI identical to the R106 channel, and every R212 figure below equal
to its R106 figure.

A reflection can be added to the line. An echo of relative height
``echo_gain``, ``echo_ui`` UI behind the direct path, multiplies the channel
response by 1 + ``echo_gain`` exp(-j 2 pi f ``echo_ui`` / 53.125 GHz), so an
echo 2 UI behind adds a scaled copy of the pulse two symbols later and gives a
strong second post-cursor. The echo channel of section `Echo channel`_ uses it.

The sampled pulse at the accuracy operating point of section
`Double-precision receiver`_ (CTLE code 8, PI code 38) is listed below, in TX
units per unit symbol, with sample 0 the main-cursor sample.

.. table:: Sampled pulse at CTLE code 8, PI code 38

   ======  ======  ======  ======  ======  ======  ======
   -2      -1      0       1       2       3       4
   ======  ======  ======  ======  ======  ======  ======
   0.0174  0.1422  0.0690  0.0249  0.0162  0.0127  0.0102
   ======  ======  ======  ======  ======  ======  ======


CTLE and VGA codes
==================

The CTLE has one zero and two poles:

   H(s) = 10^(-k/20) (1 + s / wz) / ((1 + s / wp1) (1 + s / wp2))

with wp1 = 2 pi fN and wp2 = 2 pi 2 fN, where fN is the Nyquist frequency of
the rate (26.5625 GHz in R106, 53.125 GHz in R212), so the CTLE of R212 is the
CTLE of R106 scaled in frequency. For code k the zero is
placed so that the gain is one at Nyquist and 10^(-k/20) at DC. Code k therefore
gives exactly k dB of peaking at Nyquist over DC, and the high-frequency signal
level does not change with the code. The zero frequency and the largest gain
over DC of each code are listed below for R106. In R212 every frequency of
the table is twice as high.

.. table:: CTLE codes

   ====  ========  ========  ==========  ==========
   Code  DC gain   Zero      Peak gain   Peak
         (dB)      (GHz)     (dB)        (GHz)
   ====  ========  ========  ==========  ==========
   0     0         21.69     0.17        16.5
   1     -1        18.13     1.00        25.3
   2     -2        15.43     2.02        29.3
   3     -3        13.30     3.08        31.7
   4     -4        11.56     4.14        33.3
   5     -5        10.11     5.20        34.3
   6     -6        8.88      6.25        35.1
   7     -7        7.82      7.29        35.7
   8     -8        6.91      8.32        36.1
   9     -9        6.12      9.35        36.4
   10    -10       5.42      10.37       36.7
   11    -11       4.81      11.39       36.9
   12    -12       4.27      12.40       37.0
   13    -13       3.80      13.41       37.1
   14    -14       3.38      14.42       37.2
   15    -15       3.01      15.43       37.3
   ====  ========  ========  ==========  ==========

The VGA gain is linear in its code v:

   G(v) = 2.5 (v + 1) ADC LSB per TX unit

which runs from 2.5 at code 0 to 160 at code 63. The reset code 32 gives 82.5.


Noise
=====

The noise is white Gaussian noise, band-limited to Nyquist, added at the CTLE
input. Its level is the RMS value in TX units over that band (``noise_rms``).
The CTLE shapes it like the signal. The model draws one white sample per ADC
sample and filters it with the CTLE response sampled at UI spacing (48 taps),
which gives the autocorrelation of Nyquist-band noise at the CTLE output at
UI-spaced instants. The filter history carries across words and across CTLE
code changes. The noise is drawn from a NumPy generator on the ADC's seed.


ADC
===

Every cycle the ADC model returns one word of 160 samples in R106 and 320
samples in R212, the active word of the full-size lane, or a word of the size
given by ``syms`` for a reduced build. Sample i of a word
comes from slice s = i mod 32 and is

   x(i) = clip( floor( g(s) G(v) (r(i) + n(i)) + o(s) + 1/2 ), -128, 127 )

where r is the channel and CTLE output, n the coloured noise, G the VGA gain and
g(s) and o(s) the gain (default 1) and offset in ADC LSB (default 0) of the
slice.

Sample k of the stream, counted from the first word, is taken at

   u(k) = T(k) + P(k) / 64 + phi0

in far-end UI, where T(0) = 0 and T(k+1) = T(k) + 1 + 10^-6 ppm, P(k) is the
accumulated PI code and phi0 a fixed phase (default 0). The clock offset may be
changed between words without a phase step. Symbol n contributes its pulse at u - n, and the main-cursor symbol
of sample k is floor(u(k)). With no clock offset, phi0 = 0 and a PI code below
64, the main-cursor sample of symbol n is therefore sample n.

The interpolator code follows the specification: a step of +1 delays the
sampling instant by 1/64 of the 53.125 GBd UI, so the model adds P(k) / 64 UI
in R106 and P(k) / 32 UI in R212, and the code counts modulo 128 in both. The
model adds the signed difference ((c - c_prev + 64) mod 128) - 64 of consecutive codes to P, so a
wrap from 127 to 0 is one step of +1 and the phase has no seam. P starts at the
initial code. A positive ppm means a fast far-end clock. The sampling instants
then move later against the symbols by ppm 10^-6 UI per UI, and the lane must
step the code down by 0.01024 steps per cycle for every ppm to follow (2.05
steps per cycle at +200 ppm), in R212 as in R106, because a cycle holds twice
the UI and a step is twice the fraction of a UI.

The PI, VGA and CTLE codes driven in cycle t set the word presented in cycle
t + 2. The parameters of the model are listed below.

.. table:: ADC model parameters

   =============  ========  ======================================================
   Parameter      Default   Meaning
   =============  ========  ======================================================
   ``delay``      2         cycles from a driven code to the word it samples
   ``ppm``        0         far-end clock offset
   ``phase``      0         fixed phase phi0 in UI
   ``pi_code``    0         code before the first driven code, and P at start
   ``vga_code``   32        VGA code before the first driven code
   ``ctle_code``  0         CTLE code before the first driven code
   ``offset``     0         per-slice offset in ADC LSB (32 values)
   ``gain``       1         per-slice gain (32 values)
   ``seed``       1         noise generator seed
   ``rate``       0         line rate, 0 R106 and 1 R212
   ``syms``       --        samples per word in place of that of the rate
   =============  ========  ======================================================

``set_rate`` moves the model to another rate between words, as the PHY
follows ``o_rate``. The symbol stream, the noise filter history and P
continue, and the following words take the size and the step of the new rate.
Without a channel of its own the model makes the channel of the same class,
noise and echo at the new baud rate.

For fault injection, ``signal_on`` removes the signal and keeps the noise, and
``stuck`` forces the samples of chosen slices to a fixed code. Symbols before
the first transmitted symbol are zero. A word costs one UI-spaced convolution
per 1/64 UI grid offset in use, about 0.3 ms.


Double-precision receiver
=========================

The reference receiver has the lane's tap counts: a 24-tap symbol-spaced FFE
with the main cursor at position m, followed by a two-tap DFE or a four-state
Viterbi detector for a 1+aD target. It works in double precision on the ADC
codes, so the ADC quantization is common to the model and the lane, and the
comparison measures the fixed-point datapath alone. A receiver with a one-tap
DFE is kept beside it, for the release figures and for the comparison on the
echo channel.

The FFE taps c(k) and the post-cursor weights b1 and b2 are solved jointly for
minimum mean squared error

   E[ ( sum c(k) x(n + m - k) - b1 a(n-1) - b2 a(n-2) - a(n) )^2 ]

from the sampled pulse, the noise autocorrelation at the ADC and the ADC
quantization noise (1/12 LSB^2). The one-tap receiver solves the same cost
without b2, so its FFE also removes the second post-cursor. The one-tap
solution is also the MMSE 1+aD target, so MLSE mode always uses it. Detection
uses the equalized response of the solved taps. With g the response to the
main cursor, f1 the response to the first post-cursor and f2 that to the
second, the levels are g (-3, -1, +1, +3), the DFE feedback is f1 s(d(n-1)) +
f2 s(d(n-2)) with two taps and f1 s(d(n-1)) with one, and a = f1 / g. At the
optimum b1 = f1 and b2 = f2. The sampling phase (the PI codes of one UI, 64
in R106 and 32 in R212) and m (0 to 7) with the highest unbiased SNR are
used.

The DFE decides serially against thresholds halfway between the levels, from
the previous decision pair (0, 0). The
Viterbi detector runs over the whole record with the squared Euclidean metric,
starts from equal metrics, breaks ties toward the lower state index and traces
back from the best final state.

The noise is set per mode for a model SER near 1e-4, in DFE mode once for the
two-tap receiver of the accuracy target and once for the one-tap receiver of
release 1.0. The operating points and the measured SER are listed below. Each
SER is counted over 40,000,000 symbols of PRBS-31 with precoding off
(20,000,000 symbols on each of two noise seeds), after two words of start-up.
The fixed-point rows use the quantized set of section `Quantized coefficient
set`_, the DFE-mode rule of the specification (with both taps in the two-tap
columns) and, for MLSE, the block-parallel detector with S = 3 and W = 8.

.. table:: Accuracy operating points (``make sweep``)

   ===========================  ==========  ==========  ==========  ==========
   Quantity                     DFE, two    DFE, one    MLSE mode   DFE, two
                                taps        tap                     taps, echo
   ===========================  ==========  ==========  ==========  ==========
   CTLE code                    8           8           8           8
   VGA code                     32          32          32          32
   noise RMS (TX units)         0.045       0.042       0.0485      0.040
   PI code                      38          38          38          38
   main-cursor position m       1           1           1           2
   unbiased SNR (dB)            19.21       19.26       18.06       19.20
   unbiased SNR, one tap (dB)   18.69       19.26       --          17.90
   mean ADC magnitude (LSB)     25.5        25.4        25.4        30.3
   ADC samples at a rail        0           0           0           3.3e-6
   float two-tap DFE SER        9.59e-5     --          --          8.16e-5
   float one-tap DFE SER        2.82e-4     9.28e-5     7.98e-4     4.94e-4
   float MLSE SER               --          6.3e-6      1.02e-4     --
   fixed-point DFE SER          1.044e-4    9.85e-5     --          8.82e-5
   fixed-point MLSE SER         --          --          1.12e-4     --
   ===========================  ==========  ==========  ==========  ==========

The fixed-point lane is 1.088 times the double-precision model with two DFE
taps (1.063 and 1.115 on the two seeds alone), 1.061 times the one-tap model
with h2 = 0, 1.095 times the Viterbi detector in MLSE mode and 1.081 times
the two-tap model on the echo channel. On the echo channel the one-tap
receiver is 6.0 times worse than the two-tap receiver. On the 25 dB line
without an echo the second tap gains 0.5 dB of unbiased SNR, so at the same
noise the one-tap receiver is about three times worse. The one-tap column of
release 1.0 keeps its noise of 0.042. The ``make sweep`` run that measured
these figures took 31 minutes with its two seeds side by side.

The R212 operating points were set in the same way on the 25 dB class at
53.125 GHz (``operating_point`` with ``rate=1``), with the noise searched in
steps of 0.0005 TX units over 40,000,000 symbols each (20,000,000 on each of
seeds 1 and 2) for a double-precision SER near 1e-4. They are listed below
with the fixed-point SER on the same records (``nt_sweep.py --rate R212``,
MLSE at S = 3 and W = 8). The metric sweep was not run in R212.

.. table:: Accuracy operating points in R212

   ===========================  ==========  ==========  ==========
   Quantity                     DFE, two    DFE, one    MLSE mode
                                taps        tap
   ===========================  ==========  ==========  ==========
   CTLE code                    8           8           8
   VGA code                     32          32          32
   noise RMS (TX units)         0.0465      0.0435      0.050
   PI code (32 per UI)          19          19          19
   main-cursor position m       1           1           1
   unbiased SNR (dB)            19.25       19.24       18.08
   unbiased SNR, one tap (dB)   18.68       19.24       --
   mean ADC magnitude (LSB)     26.9        26.9        26.9
   ADC samples at a rail        0           0           0
   float two-tap DFE SER        9.18e-5     --          --
   float one-tap DFE SER        2.99e-4     1.03e-4     --
   float MLSE SER               --          --          1.02e-4
   fixed-point DFE SER          9.67e-5     1.090e-4    --
   fixed-point MLSE SER         --          --          1.103e-4
   ===========================  ==========  ==========  ==========

The fixed-point lane is 1.053 times the double-precision model with two DFE
taps, 1.056 times the one-tap model and 1.078 times the Viterbi detector in
R212, so the margins to the limit of 1.2 are those of R106. The two-tap set
of R212 is FFE 2, -23, 175, 78, -1, -29, -6, -8, -5, -4, -3, -2, -2, then -1
to tap 21, 0, -1, with levels -200, -67, 67, 200, h1 61, h2 23 and a 235, and
the MLSE set is FFE 2, -26, 205, 47, -54, 0, -10, -5, -4, -3, -2, -2, then -1
to tap 21, 0, -1, with levels -228, -76, 76, 228, h1 52 and a 176, both at
m = 1. The run took 3.3 minutes with two seeds side by side on a loaded
machine.

The R212 SER cases of the lane use the two-tap and MLSE columns: the 25 dB
class at 53.125 GHz, CTLE code 8, VGA code 32, the ADC phase fixed at PI code
19 of 32 with the CDR off, and noise of 0.0465 TX units with the two-tap set
in DFE mode or 0.050 with the MLSE set in MLSE mode. Over 2,000,000 symbols
the double-precision model then makes about 184 errors in DFE mode and 205 in
MLSE mode.

The neighbouring noise levels gave 1.25e-4 (one tap, 0.044), 1.09e-4 (two
taps, 0.047) and 8.36e-5 (MLSE, 0.0495). The R212 line has a larger share of
dielectric loss than the R106 line of the same class, which leaves less
inter-symbol interference after the FFE, so the same SER needs about 4 %
more noise. The sampled pulse at CTLE code 8 and PI code 19 is listed below
in the units and positions of the R106 pulse table.

.. table:: Sampled pulse in R212 at CTLE code 8, PI code 19

   ======  ======  ======  ======  ======  ======  ======
   -2      -1      0       1       2       3       4
   ======  ======  ======  ======  ======  ======  ======
   0.0199  0.1482  0.0729  0.0252  0.0158  0.0123  0.0098
   ======  ======  ======  ======  ======  ======  ======


Quantized coefficient set
=========================

The set committed to the lane is scaled so that the largest expected value
3 (g + f1) is 384 FFE output LSB, which leaves room below the rail of 511 for
noise. With that scale factor K, the codes in the formats of the specification
are:

- FFE taps rnd(32 K c(k)), clamped to -512 .. 511;
- levels rnd(g' s(q)), h1 = rnd(f1') and, for a two-tap set, h2 = rnd(f2'),
  where g', f1' and f2' are the responses of the quantized taps;
- a = rnd(256 f1' / g').

A one-tap set has h2 = 0. The scale of a two-tap set is also fixed by
3 (g + f1), so the largest expected value 3 (g + f1 + f2) of the FFE output
lies above 384 (about 455 at the two-tap operating point and 505 on the echo
channel). An output at the rail of 511 or -512 still lies beyond the outer
threshold for every feedback pair (511 - 3 (h1 + h2) is at least 241 against
thresholds of at most 157), so the rail changes no decision.

The sets of the two operating points are listed below. The bank also holds the
CTLE code 8, the VGA code 32 and the main-cursor position 1.

.. table:: Quantized coefficient sets

   ===========  ==============================================================
   Mode         Codes
   ===========  ==============================================================
   DFE          FFE 2, -25, 215, 47, -57, -2, -11, -5, -4, -3, -3, -2, -2, -1,
                -1, -1, -1, -1, -1, -1, -1, -1, 0, -1
                levels -230, -77, 77, 230, h1 51, a 172
   MLSE         FFE 2, -24, 215, 47, -56, -2, -11, -5, -4, -3, -3, -2, -2, -1,
                -1, -1, -1, -1, -1, -1, -1, -1, 0, -1
                levels -230, -77, 77, 230, h1 52, a 172
   DFE, two     FFE 2, -21, 185, 79, -2, -31, -8, -9, -6, -4, -3, -2, -2, -2,
   taps         -1, -1, -1, -1, -1, -1, -1, -1, -1, -1
                levels -203, -68, 68, 203, h1 61, h2 23, a 229
   DFE, two     FFE -1, 4, -27, 222, 36, -41, -77, 18, 26, -14, -18, 3, 6, -4,
   taps, echo   -5, 0, 1, -1, -2, -1, 0, 0, -1, -1 (m = 2)
                levels -235, -78, 78, 235, h1 50, h2 40, a 162
   ===========  ==============================================================

The DFE and MLSE sets are those of the one-tap operating point (noise 0.042 and
0.0485), and the first of them is the reset set. The two-tap sets are those of
the two-tap operating point (noise 0.045) and of the echo channel.


Echo channel
============

The echo channel tests the second DFE tap where it matters. It is the 25 dB
line of section `Channel`_ with an echo of height 0.5 two UI behind the direct
path, at CTLE code 8 and VGA code 32. The echo adds half the main cursor to the
second post-cursor, so the equalized f2 is 0.51 g against f1 = 0.63 g. A
one-tap receiver must cancel it with the FFE, which raises the noise, and the
two-tap MMSE solution is 1.3 dB better in unbiased SNR. Because the echo adds
in phase at Nyquist, the loss of the line with its echo is 21.48 dB there. The
sampled pulse at PI code 38 is listed below, in the units and positions of the
pulse table of section `Channel`_.

.. table:: Sampled pulse of the echo channel at CTLE code 8, PI code 38

   ======  ======  ======  ======  ======  ======  ======
   -2      -1      0       1       2       3       4
   ======  ======  ======  ======  ======  ======  ======
   0.0174  0.1422  0.0777  0.0961  0.0507  0.0251  0.0183
   ======  ======  ======  ======  ======  ======  ======

The noise of 0.040 TX units RMS puts the two-tap double-precision SER near
1e-4, where the one-tap receiver is six times worse, so the case shows a clear
gain of the second tap while the lane's SER can still be measured over
2,000,000 symbols. The ADC stays inside its range (mean magnitude 30.3 LSB,
3.3e-6 of the samples at a rail). The operating point and its SER are listed
in section `Double-precision receiver`_.


Branch-metric sweep
===================

The branch metric of the sequence detector (Nitre-DSP Lane Interface
Specification, section Sequence detector) has a scale S and a width W. The
sweep measures the SER of every pair on the fixed-point lane at the MLSE
operating point. Every pair decodes the same ADC records, so the points differ
only in the metric.

1. An ADC record of 20,000,000 symbols is generated at the MLSE operating
   point for each of two noise seeds, and the quantized set is applied.
2. The fixed-point FFE computes y(j) = sat_10(rnd(sum c(k) x(j - k) / 32)).
3. For every S from 0 to 5 and W from 6 to 12 the block-parallel detector of
   the specification decides every symbol: 48-symbol windows, (min, +) block
   tree, warm-up from equal metrics, lowest index on ties.
4. The double-precision Viterbi detector decodes the same record.
5. The error counts of the two seeds are added. The recommended pair is the
   one of smallest W, then lowest SER, whose SER is within 1.05 times the best
   fixed-point point and within 1.2 times the double-precision model.

The measured SER of every point is listed below (rows S, columns W).

.. table:: Fixed-point MLSE SER (``make sweep``)

   =====  ========  ========  ========  ========  ========  ========  ========
   S      6         7         8         9         10        11        12
   =====  ========  ========  ========  ========  ========  ========  ========
   0      4.53e-01  3.36e-01  2.41e-01  1.41e-01  7.50e-02  2.19e-02  3.06e-03
   1      2.59e-01  1.44e-01  7.87e-02  2.36e-02  3.23e-03  3.30e-04  1.08e-04
   2      8.12e-02  2.39e-02  3.30e-03  3.35e-04  1.08e-04  1.08e-04  1.08e-04
   3      3.54e-03  3.60e-04  1.12e-04  1.12e-04  1.12e-04  1.12e-04  1.12e-04
   4      1.23e-04  1.23e-04  1.23e-04  1.23e-04  1.23e-04  1.23e-04  1.23e-04
   5      2.06e-04  2.06e-04  2.06e-04  2.06e-04  2.06e-04  2.06e-04  2.06e-04
   =====  ========  ========  ========  ========  ========  ========  ========

The double-precision Viterbi detector has an SER of 1.02e-4 on the same
records, and the best fixed-point point 1.08e-4 (S = 2, W = 11 and 12). The
recommended pair is S = 3, W = 8, with an SER of 1.12e-4, which is 1.041 times
the best point and 1.095 times the double-precision model. At S = 3 every
width from 8 to 12 gives the same SER to within 4 errors, because the metric
seldom reaches 255 on a branch that competes for the survivor. S = 4 costs
15 percent and S = 5 a factor of two, while S = 2 needs W = 10 and S = 1 needs
W = 12.

Note that the margin of S = 3 against the 1.05 limit is small. The first seed
alone puts S = 3 at 1.057 times its best point and would select S = 2, W = 10.
The second seed alone gives 1.026 and selects S = 3, W = 8. On both seeds
together S = 2, W = 10 is 1.001 times the best point and 1.053 times the
double-precision model.

The sweep is run by ``make sweep``, which prints the operating points, the
coefficient sets, the SER of the two-tap and echo points and the table and
writes them to ``build/sweep/sweep.json``. It runs the two seeds as two
processes. With the two-tap and echo points it took 31 minutes at low priority
on a shared machine, and the metric table alone had taken about 21 minutes.
The detector and the fixed-point FFE of the sweep are checked against the
written algorithm of the specification and against the lane's reference model
in ``make test``.


Channel-class presets
=====================

The reset set and the presets of each rate's ladder are solved by
``dv/tests/cases/solve_presets.py`` (``--rate R106`` or ``--rate R212``, and
``--rtl`` to print the rows of the package tables). For each class of 25, 20
and 15 dB at the rate's Nyquist frequency, at the noise of the rate's
one-tap DFE operating point (0.042 TX units in R106, 0.0435 in R212), it
takes the MMSE setting of section `Double-precision receiver`_ with one DFE
tap at VGA code 32: P0 at CTLE code 8 and P1 and P2 at the code from 0 to 15
of highest unbiased SNR, each at the PI code and m of highest SNR over one UI.
The set is quantized as in section `Quantized coefficient set`_, and the VGA
target is the mean ADC magnitude over 2,000 words of PRBS-31 at the set's
phase, rounded to a whole LSB. The runs of both rates give the sets, targets
and SNR of the Nitre-DSP Lane Interface Specification, section Presets. In R212
the three settings are at PI codes 19, 22 and 26 of 32 per UI, and their mean
ADC magnitudes are 26.85, 32.30 and 47.69 LSB.

The script also prints the VGA code that each preset's target reaches on
each class, 33 T / M - 1 for a target T on a class of mean magnitude M at
code 32, which the fit check of the preset search compares with the fit
window. The codes of both rates are listed below.

.. table:: VGA code reached with the target of each preset

   =====  ============  ============  ============  ============  ============  ============
   Class  R106, P0      R106, P1      R106, P2      R212, P0      R212, P1      R212, P2
   =====  ============  ============  ============  ============  ============  ============
   25 dB  32            41            59            32            38            58
   20 dB  25            32            46            27            32            48
   15 dB  17            22            32            18            21            32
   =====  ============  ============  ============  ============  ============  ============

In R106 the window of 5 codes below and 7 above rejects every preset of
another class. In R212 the 20 dB class brings P0 to 27 (26.6 before
rounding) and the 25 dB class brings P1 to 38, both inside that window. A
window that rejects them must reach at most 4 codes below and 5 above, and
then leaves the magnitudes from 37.1 to 41.1 LSB, between the ranges of P1
and P2, with no fitting preset.


Timing loop acquisition
=======================

``dv/model/nt_cdr_acq.py`` closes the timing loop on the channel and ADC
models with the bit-accurate parts of the lane model: the committed DFE set of
the accuracy operating point, the serial DFE, the word vote, the loop filter,
the slip detector and the lock detector of the specification. The ADC word of
cycle t updates the loop 16 cycles later and samples with the code of cycle
t + 17, as in ``nt_top``. ``make cdr-acq`` runs it at the accuracy noise of
0.042 TX units with seed 5 and a start error of 16 PI steps.

The word vote averages -7.74 over a UI, with a positive lobe peak of +41.4 and
a negative lobe peak of -59.9. The negative lobe and the weak region around
half a UI outweigh the positive lobe, so a slipping loop integrates a negative
vote whatever the sign of its offset. Without the slip detector
(``--fd-step 0``) the fast-acquire loop locks at 0, +50, +90 and +95 ppm, while
at -50, -90 and -95 ppm its integrator walks to about -15,570,000, the value
for +90 ppm, and no lock follows in 12,000 cycles.

Two other ways to correct the integrator were tried on the same models before
the slip detector was chosen, with scripts that are not kept. A bidirectional
sweep of the integrator must move faster than the -7.74 mean to make progress
against it, and then holds the captured loop at a phase error that the lock
detector sees as imbalance, so at most offsets no lock came within 12,000
cycles. A stepped search through frequency bins must let the loop settle in
every bin, about 500 cycles, which puts the worst case of 17 bins past the CDR
timeout of the fast-acquire profile. A third, removing the mean of the vote
over a slip, was not tried, because it also removes the pull-in term that
carries the direction. The slip detector reads the direction of each slip from
the order of the lobes, so the integrator moves toward the offset by one step
per slip and no search is needed.

The results of ``make cdr-acq`` with the reset profile fields and the reset
lock window of 256 cycles are given below. The lock cycle is counted from the
first ADC word, and the first vote reaches the loop 16 cycles later.

.. table:: Acquisition on the channel models (``make cdr-acq``)

   ========  ===========  ===========  ===========  ===========
   Offset    Fast, lock   Fast, steps  Normal,      Normal,
             cycle        up/down      lock cycle   steps
   ========  ===========  ===========  ===========  ===========
   -95 ppm   4,111        9/1          4,623        16/0
   -90 ppm   2,575        8/0          5,391        16/0
   -50 ppm   3,087        5/1          5,903        9/0
   0 ppm     1,039        0/0          1,295        0/0
   +50 ppm   2,319        0/2          5,135        0/6
   +90 ppm   3,087        0/4          8,719        1/11
   +95 ppm   2,575        0/5          6,415        0/11
   ========  ===========  ===========  ===========  ===========

Every run ends with the integrator within 0.2 ppm of the offset. Lock comes
well inside the CDR timeouts of the two profiles (8,192 and 16,384 cycles).

In R212 (``--rate R212``) the model runs 320-sample words with the PI step of
1/32 UI, the vote sum saturating at -256 and 255, the slip threshold 16
``FD_THR`` and the balance thresholds four times, at the noise of the R212 DFE
operating point (0.0435) and a start error of a quarter UI (8 PI steps). The
gains of ``PROF_CDR212`` at reset are two less than those of ``PROF_CDR``
(13 and 6 fast, 12 and 4 normal). A vote is twice as large for the same
phase error, and a PI step is twice the fraction of a UI, so each gain two
less moves the phase and the integrator by the same fraction of a UI per
cycle as in R106. The word vote averages -17.46 over a UI, with lobe peaks of
+83.5 and -122.7. The results are listed below.

.. table:: Acquisition on the channel models in R212

   ========  ===========  ===========  ===========  ===========
   Offset    Fast, lock   Fast, steps  Normal,      Normal,
             cycle        up/down      lock cycle   steps
   ========  ===========  ===========  ===========  ===========
   -95 ppm   1,807        8/0          3,599        16/0
   -90 ppm   1,807        8/0          2,831        15/0
   -50 ppm   1,295        4/0          3,599        9/1
   0 ppm     1,039        0/0          1,295        0/0
   +50 ppm   2,319        0/3          4,623        0/7
   +90 ppm   2,063        0/7          3,599        0/14
   +95 ppm   1,807        0/7          3,599        0/15
   ========  ===========  ===========  ===========  ===========

Every R212 run ends with the integrator within 0.1 ppm of the offset. With a
start error of half a UI (16 steps) the fast profile locks at 2,063, 1,295
and 2,063 cycles at -90, 0 and +90 ppm. With the R106 gains (15 and 8) in
R212 the fast profile locks at -90, 0 and +90 ppm in 4,111, 7,183 and 2,063
cycles, and with gains one less than R106 (14 and 7) in 1,551, 1,039 and
1,295 cycles. Without the slip detector only 0 and +50 ppm lock.

Measured lane figures
=====================

The full-size ``nt_top`` was run against these models by the closed-loop and
accuracy tests of the Nitre-DSP Verification Plan. The SER figures below were
measured by the four cases of ``test_ser`` (``make test``), run two at a time,
over 2,000,000 symbols each, with the ADC phase fixed at PI code 38 and the CDR
off, on the lane with the two-tap DFE. In every case the host words were also
equal to those of the lane model over the whole run.

.. table:: Lane SER against the double-precision receiver (``test_ser``)

   ====================  ======  =====  =======  ======  ========  =====  ========  ===
   Test                  Noise   Noise  h1, h2   Lane    Model     Ratio  One-tap   CPU
                         (TX)    seed            errors  errors           model     (s)
   ====================  ======  =====  =======  ======  ========  =====  ========  ===
   test_ser_dfe          0.045   908    61, 23   251     215       1.167  --        28
   test_ser_dfe_one_tap  0.042   908    51, 0    212     194       1.093  --        28
   test_ser_mlse         0.0485  909    52, 0    280     236       1.186  --        49
   test_ser_echo_dfe     0.040   911    50, 40   219     189       1.159  1,010     33
   ====================  ======  =====  =======  ======  ========  =====  ========  ===

The model errors are those of the double-precision receiver with the lane's
tap counts (two DFE taps in the two-tap cases, one in test_ser_dfe_one_tap and
the 1+aD Viterbi detector in MLSE mode), and the ratio limit is 1.2. The
one-tap model column gives the errors of the one-tap receiver on the echo
channel, which the lane must beat. The lane SER of the four rows is 1.26e-4,
1.06e-4, 1.40e-4 and 1.10e-4.

All four cases pass. On the one-tap RTL of release 1.0 the two cases with
h2 = 0 pass as well, while the two-tap cases fail their first alignment,
because that lane ignores h2.

The clock recovery figures below were measured by ``make cdr-sweep`` on
45729cb, before the lock detector required an open eye, with the
fast-acquire gains and slip detector fields at reset, the reset lock window of
256 cycles and 0.02 TX units of noise. The lock cycle is counted from
``CTRL.CDR_EN``.

.. table:: Clock offset sweep (``test_cdr_sweep_plus`` and ``test_cdr_sweep_minus``)

   ========  ==========  ====  =========================  ========  ==========  ====  =========================
   Offset    Lock cycle  Held  Integrator at lock         Offset    Lock cycle  Held  Integrator at lock
   ========  ==========  ====  =========================  ========  ==========  ====  =========================
   +20 ppm   2,306       yes   -3,425,472                 -20 ppm   1,282       yes   3,429,056
   +40 ppm   2,050       yes   -6,860,480                 -40 ppm   2,306       yes   6,854,592
   +60 ppm   2,562       yes   -10,296,512                -60 ppm   2,306       yes   10,287,424
   +80 ppm   3,586       yes   -13,769,280                -80 ppm   2,562       yes   13,755,328
   +90 ppm   2,818       yes   -15,486,784                -90 ppm   3,330       yes   15,453,632
   +95 ppm   7,682       yes   -16,247,104                -95 ppm   5,890       yes   16,266,048
   +97 ppm   none        no    -16,478,656 at the budget  -97 ppm   none        no    16,515,904 at the budget
   +100 ppm  none        no    -16,339,392 at the budget  -100 ppm  none        no    16,604,992 at the budget
   +120 ppm  none        no    -16,416,832 at the budget  -120 ppm  none        no    16,765,632 at the budget
   ========  ==========  ====  =========================  ========  ==========  ====  =========================

Every offset that locked was also held (no loss of lock, slip or symbol error
in 300 words). The largest offset held within the lock budget of 17,952 cycles
is 95 ppm at both signs in that run. With the open eye required, the largest
offsets held are +90 and -95 ppm (Verification Plan, section Results). From
97 ppm on the one-step limit of 97.7 ppm leaves
the proportional path too little room, and the integrator stays near one step.
