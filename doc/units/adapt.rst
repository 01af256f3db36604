.. ============================================================================
.. adapt.rst : adaptation unit nt_adapt
.. ============================================================================

================
Adaptation Unit
================

.. sectnum::

Design
======

``nt_adapt`` owns the live, candidate and last-good coefficient banks of the
lane. The live bank is the set in force. Its coefficient set drives the
``i_live_coef`` input of ``nt_rxfe``, and its VGA and CTLE codes drive
``o_vga_code`` and ``o_ctle_code`` at the top level. The bank rules are those
of the Nitre-DSP Lane Interface Specification, sections Banks and Requests
that meet.

The unit is built around a bank core that takes four kinds of request: a host
commit from ``nt_regs``, the snapshot commands of ``nt_seq``, and coefficient
steps from the update engine. Every bank is a register that is loaded whole
in one cycle, so a word always sees one complete set. A valid flag marks the
candidate that may still be promoted, and a pending flag marks a switch to
MLSE mode that waits for h2 to reach zero (section Pending MLSE switch).

The loops around the bank are sign-sign LMS. ``nt_adapt_corr`` correlates the
error samples of the DFE error stage with the delayed signs of the corrected
samples and with the decisions, and sums the correlations over a window.
``nt_adapt_engine`` visits the window sums one group of four coefficients per
cycle and requests steps of one LSB. ``nt_adapt_guard`` watches the live bank
and the window MSE of ``nt_mon`` for divergence.

Ports
=====

The ports of ``nt_adapt`` are listed below.

.. table:: nt_adapt ports

   ===================  ===  ==================  ==================================================================================
   Name                 Dir  Type                Function
   ===================  ===  ==================  ==================================================================================
   ``N_SYM``            par  int                 symbols per word, a multiple of 32
   ``i_clk``            in   logic               DSP clock
   ``i_rst_n``          in   logic               synchronous reset, active low
   ``i_rate``           in   ``rate_e``          rate in force, static out of reset
   ``i_commit``         in   logic               host commit, one cycle
   ``i_commit_bank``    in   ``bank_t``          committed bank at the end of the cycle
   ``i_snap``           in   ``snap_cmd_t``      capture, promote, restore and fallback
   ``i_adapt_en``       in   logic               ``nt_seq`` ``o_adapt_en``
   ``i_adapt_stage``    in   logic [1:0]         ``nt_seq`` ``o_adapt_stage``
   ``i_vga_en``         in   logic               ``nt_seq`` ``o_vga_en``
   ``i_cdr_en``         in   logic               ``nt_seq`` ``o_cdr_en``
   ``i_link_up``        in   logic               ``nt_seq`` ``o_link_up``
   ``i_hold``           in   logic               ``nt_seq`` ``o_hold``
   ``i_freeze``         in   ``freeze_t``        fields of ``ADAPT_FREEZE``
   ``i_adapt_ctrl``     in   ``adapt_ctrl_t``    fields of ``ADAPT_CTRL``
   ``i_guard``          in   ``guard_t``         fields of ``GUARD``
   ``i_adapt_win``      in   logic [3:0]         ``PROF_ADAPT[p].WIN`` of the active profile
   ``i_dead_zone``      in   logic [7:0]         ``PROF_ADAPT[p].DEAD_ZONE`` of the active profile
   ``i_gear``           in   ``gear_t``          ``PROF_ADAPT[p].TRK_WIN``, ``TRK_DZ`` and ``TRK_SLICE`` of the active profile
   ``i_slice_win``      in   logic [3:0]         ``PROF_ADAPT[p].SLICE_WIN`` of the active profile
   ``i_word``           in   ``sample_t`` x N    ``nt_rxfe`` ``o_word``
   ``i_word_valid``     in   logic               ``nt_rxfe`` ``o_valid``
   ``i_err``            in   ``err_t`` x N       ``nt_lbdfe`` ``o_err``
   ``i_err_dec``        in   ``sym_t`` x N       ``nt_lbdfe`` ``o_err_dec``
   ``i_err_y``          in   ``ffe_out_t`` x N   ``nt_lbdfe`` ``o_err_y``
   ``i_err_valid``      in   logic               ``nt_lbdfe`` ``o_err_valid``
   ``i_err_coef``       in   ``coef_t``          ``nt_lbdfe`` ``o_err_coef``
   ``i_mse``            in   logic [15:0]        ``nt_mon`` ``o_mse``
   ``i_mse_valid``      in   logic               ``nt_mon`` ``o_mse_valid``
   ``o_diverged``       out  logic               divergence flag, sticky
   ``o_vga_settled``    out  logic               VGA loop settled
   ``o_slice_win``      out  logic [3:0]         slice window of the gear in force, to ``nt_rxfe``
   ``o_live``           out  ``bank_t``          live bank
   ``o_candidate``      out  ``bank_t``          candidate bank
   ``o_lastgood``       out  ``bank_t``          last-good bank
   ===================  ===  ==================  ==================================================================================

The live, candidate and last-good banks reset to the reset set of
``i_rate`` (``reset_bank(i_rate)``), and the candidate and pending flags reset
to zero. ``i_rate`` is R106 in every cycle of a block reset, its first
included, and the new rate in the lane reset cycle of a rate change, so the
banks equal the committed bank of ``nt_regs`` after either reset.

Requests
========

Every request acts at the end of its cycle. The live bank takes exactly one
source, chosen in the order below.

.. table:: Live bank sources, highest priority first

   ============  ============================================================
   Request       Live bank at the end of the cycle
   ============  ============================================================
   fallback      ``i_commit_bank``
   restore       restore merge of ``i_commit_bank`` and last-good
   commit        ``i_commit_bank``
   step          live bank stepped by the masks
   none          unchanged
   ============  ============================================================

The sets of the first three rows are loads. Each is loaded with the mode rule
of section Pending MLSE switch, so a set in MLSE mode with h2 not zero enters
the live bank in DFE mode. A preset load reaches the unit as a commit, or with
a fallback, and a snapshot command or preset load forced at the nets of the
Nitre-DSP Lane Interface Specification, section Test access, reaches it as the
sequencer's own, so every load takes the same rule.

``nt_regs`` holds a commit that meets a restore or fallback, so ``i_commit``
is never high together with either, and an assertion checks this. A step in a
cycle with a commit, restore or fallback is dropped, and ``o_step_taken`` is
low in that cycle.

The candidate and last-good banks are updated as follows.

.. table:: Candidate and last-good updates

   =================================  ======================================================
   Request                            Effect
   =================================  ======================================================
   capture                            candidate takes the live bank of the cycle, flag set
   promote with the flag set          last-good takes the candidate of the cycle
   promote with the flag clear        no effect
   commit or fallback                 last-good takes ``i_commit_bank``, flag cleared
   =================================  ======================================================

A commit or a fallback wins over a capture or promote in the same cycle. The
candidate that a capture in that cycle loads is therefore never promoted,
because it holds the set from before the commit or fallback. A promote and a
capture in one cycle move the old candidate to last-good and load the new one.
A fallback loads last-good from ``i_commit_bank`` and clears the flag, like a
commit. A restore leaves the candidate and last-good banks alone. Because every
commit and fallback also loads last-good and the banks reset together, the
last-good bank equals the committed bank until the first promotion after a
reset, a commit or a fallback.

Restore merge
=============

A restore takes the fields below from ``i_commit_bank`` and every other field
from the last-good bank.

.. table:: Fields taken from the committed bank on a restore

   ===========================  ==================================================
   Field                        Condition
   ===========================  ==================================================
   mode, main position m        always
   FFE tap k                    ``ADAPT_FREEZE.TAP[k]`` set, or k = m - 1
   h1                           ``ADAPT_FREEZE.H1`` set
   h2                           ``ADAPT_FREEZE.H2`` set
   a                            ``ADAPT_FREEZE.A`` set
   the four levels              ``ADAPT_FREEZE.LEVELS`` set
   VGA code                     ``ADAPT_FREEZE.VGA`` set
   CTLE code                    always
   ===========================  ==================================================

Here m is the main position of the committed bank. With m = 0 there is no
first pre-cursor tap, and every tap follows its freeze bit. The CTLE code is
set only by the host, so it is taken from the committed bank like the other
fields that never adapt. The freeze mask is the one in force in the cycle of
the restore. The merged set is the set that the restore loads, so its mode and
its h2 decide whether the switch is pending after it.

Pending MLSE switch
===================

A set in MLSE mode with h2 not zero does not run, because neither the one-tap
tentative DFE nor the 1+aD trellis removes the second post-cursor that h2
cancels (Nitre-DSP Lane Interface Specification, section Detector mode
change). Such a set is loaded in DFE mode with the switch held pending, and
h2 is drained toward zero by the loops while the FFE takes over
the second post-cursor. Every field other than the mode is loaded as the load
gives it. The flag is updated as below, and a load takes priority over a step
in the same cycle as in section Requests.

.. table:: Pending flag at the end of a cycle

   ===================================================  ======================  ==========
   Event                                                Live mode               Flag
   ===================================================  ======================  ==========
   load of a set in MLSE mode with h2 not zero          DFE                     set
   load of a set in DFE mode or with h2 = 0             as loaded               cleared
   step that brings h2 to zero while pending            MLSE                    cleared
   any other step, or no request                        unchanged               unchanged
   ===================================================  ======================  ==========

While the switch is pending, h2 is stepped by one LSB toward zero at every
visit that may step it (section Update engine), except on a window on which
the FFE tap T = c(m + 3) (section DFE span) is allowed and due, that is
with \|A\| > D for its own sum A, and h2 did not wait at its visit of the
window before. h2 then waits, so it gives up the second post-cursor about as
fast as the FFE takes it over, and the lane keeps its margin through the
drain and at the switch. It never waits twice in a row, because T can step
back and forth on every window in the plain tracking gear, and a wait on
every such window would hold the drain for ever. A wait flag records the
wait. It is set at a visit of h2 in which h2 waits, cleared at a visit in
which it does not, and cleared at reset, at the end of a cycle with a
commit, restore or fallback and in every cycle in which no switch is
pending. The step from +1 or -1
reaches zero and puts the live set in MLSE mode in the same cycle. It is a
step of a set coefficient, so it restarts the window (section Window), and the
new mode travels with the set of the next word, where the decoder's seam
rules for a switch of a set with h2 = 0 apply. While the loops do not run,
in adaptation stage 0, or while ``ADAPT_FREEZE.H2`` is set, h2 does not step
and the lane stays in DFE mode. ``o_link_up`` and the sequencer are not
involved.

When every visit may step h2, T is never due and every word is valid, each
window of the drain closes 2^(E+4) + 26 cycles after the one before (section
Loop timing), so the drain takes one window of the gear in force for every
LSB of h2. For a load in cycle c of a set whose h2 has the magnitude n, the
switch then acts at the end of cycle c + n (2^(E+4) + 26), which is
6 x 282 = 1692 cycles after the load for n = 6 and 256-word windows. Every
window on which h2 waits adds one window, and h2 waits at most once per LSB,
so the drain takes between n and 2n windows.

The live bank reads the DFE mode while the switch is pending, and the
committed bank in ``nt_regs`` reads the mode that was committed, so a host
sees a pending switch as a LIVE ``CFG.MODE`` of DFE beside a COMMITTED
``CFG.MODE`` of MLSE. A capture during the drain takes the live set with its
DFE mode and its partly drained h2. A restore takes the mode from the
committed bank and h2 from last-good (from the committed bank while
``ADAPT_FREEZE.H2`` is set). Until a promotion last-good holds the committed
set, so a restore starts the drain again from the committed h2. After the
promotion of a candidate captured during the drain, a restore loads MLSE mode
with the h2 of that candidate and the drain goes on from there.

Engine step
===========

The update engine drives a step request with one mask of coefficients to
raise and one to lower (``coef_mask_t``, one bit for each FFE tap, h1, a,
each level, the VGA code and h2), and the core applies the steps to the live
bank as it stands in that cycle. An engine that read the bank before a commit or restore
therefore never writes a stale value back. A coefficient moves by one LSB and
stops at the end of its range, which is the full range of its format:
-512 to 511 for the taps, h1, h2 and the levels, 0 to 255 for a and 0 to 63
for the VGA code. Frozen coefficients are not stepped. The engine never raises and
lowers one coefficient in the same request. A step in a cycle with a commit,
restore or fallback is dropped.

While the MLSE switch is pending, the core applies a step of h2 only toward
zero, and a requested h2 step away from zero is not taken. The engine
requests no such step, and the core rule keeps a forced step (Nitre-DSP Lane
Interface Specification, section Test access) to the drain as well. The step
of h2 from +1 or -1 to zero also sets the live mode to MLSE and clears the
flag, and it restarts the window like any step of a set coefficient.

Adaptation rules
================

Sign convention
---------------

In this section sgn(v) is +1 for v >= 0 and -1 otherwise, and a word means a
word of the DFE error stage with ``i_err_valid`` high. N is the number of
active symbols of a word, ``N_SYM``/2 in R106 and ``N_SYM`` in R212, and the
symbols n = 0 to N - 1 of this section are the active ones (section Line
rate). For a
decision q, the regressor sign r(q) is +1 for q >= 2 and -1 otherwise, and
s(q) = 2q - 3 is its nominal symbol. Every correlation is signed so that a
positive sum raises its coefficient.

Regressor alignment
-------------------

The error word of FFE word w leaves the DFE error stage ``ERR_DELAY`` = 11
cycles after the corrected word w left ``nt_rxfe`` (section Pipeline depths).
The signs of the corrected samples are delayed by ``ERR_DELAY`` cycles to meet
it. The regressor of tap k for output j is x'(j - k), and an index below zero
reaches the last 23 active corrected samples before word w, that is samples
N - 23 to N - 1 of the previous valid word. Those samples are zero until a valid word has passed, and
sgn(0) = +1. An assertion checks that the delayed ``i_word_valid`` equals
``i_err_valid``.

The decisions are those of the DFE error stage, which in MLSE mode are the
decisions of the one-tap tentative DFE. The seed pair (d(-1), d(-2)) of a word
is the last active decision and the one before it of the previous valid
word (symbols N - 1 and N - 2), and (0, 0) until a valid word has passed. d(n-1) of symbol 0 and d(n-2) of symbols
0 and 1 are taken from it.

Word terms
----------

Every word adds the terms below to the window sums. e(n) is the error sample,
d(n) the decision and y(n) the FFE output of symbol n, all from the error stage.

.. table:: Correlation term of one word

   ===============  =====  ==================================================================
   Coefficient      Mode   Term
   ===============  =====  ==================================================================
   FFE tap k        both   - sum_n sgn(e(n)) sgn(x'(n - k))
   h1               DFE    sum_n sgn(e(n)) r(d(n-1))
   h1               MLSE   8 sum_{n mod 8 = 7} sgn(e2(n)) r(d(n-1))
   h2               DFE    sum_n sgn(e(n)) r(d(n-2))
   h2               MLSE   8 sum_{n mod 8 = 7} sgn(e2(n)) r(d(n-2))
   a                DFE    8 sum_{n mod 8 = 7} sgn(e2(n)) r(d(n-1))
   a                MLSE   sum_n sgn(e(n)) r(d(n-1))
   level q          both   4 sum_{n : d(n) = q} sgn(e(n))
   ===============  =====  ==================================================================

The taps in force are h1 and h2 in DFE mode and a in MLSE mode, by the mode
of the word's own set, and their terms use the error sample e(n) of every
symbol. The taps not in force use their own error on every eighth symbol,

   e2(n) = y(n) - F2(d(n-1), d(n-2)) - L(d(n))

where F2(p1, p2) = rnd(a L(p1) / 2^8) in DFE mode and
F2(p1, p2) = h1 s(p1) + h2 s(p2) in MLSE mode, with the word's own a, h1, h2
and levels. In DFE mode a keeps its own one-tap error, without h2, because the
MLSE target 1+aD has no second tap. F2 reaches 3072 in magnitude at the
largest taps, so e2 lies within -4095 .. +4095. It is formed exactly at
14 bits and never saturated, and only its sign is used. The weights 8 and 4
bring the terms of the taps not in force and of a level to the scale of a
full-word term, so one dead zone serves every coefficient.

The tap in force and the FFE tap on the first post-cursor both act on that
post-cursor, and their terms count the same symbols almost alike, so the loops
settle where the tap in force equals the first post-cursor that the FFE
leaves. The split between the two is set by the rest of the error and is
unique only as far as the channel makes it so. On a channel with little ISI
besides the first post-cursor the mean squared error changes by less than
0.05 dB when that FFE tap moves by a tenth of the largest tap, and the split
then depends on the set that adaptation starts from. Which FFE tap acts on
which post-cursor is given in section DFE span.

In DFE mode h2 and the FFE taps behind the cursor share the second
post-cursor in the same way. The rule of section DFE span hands the second
post-cursor to h2 and keeps the FFE taps from stepping with h1 and h2. A set
adapted in DFE mode with h2 not zero leaves part of the second post-cursor to
h2, which neither the tentative DFE nor the 1+aD trellis removes, so such a set
is put in force in MLSE mode only after h2 has been drained (section Pending
MLSE switch). In MLSE mode the error e(n) of the tentative DFE has no second
tap, so the FFE is driven to remove the whole second post-cursor and h2
follows what the FFE leaves.

The VGA term comes from the corrected words at ``i_word``, one per valid word
there. With S the sum of the magnitudes of the N active corrected samples
(the magnitude of -128 is 128) and T the VGA target in force in the cycle
after the word is at ``i_word``, which is the target of the committed preset
while the preset flag is set and ``ADAPT_CTRL.VGA_TARGET`` otherwise
(Nitre-DSP Lane Interface Specification, section Presets), the term is +G if
S < N T, -G if S > N T and 0 otherwise, with G = 16 in R106 and G = 32 in
R212. A raised VGA code is taken to raise the signal.

Line rate
---------

``i_rate`` selects the active symbols: 0 to ``N_SYM``/2 - 1 in R106 and all
``N_SYM`` in R212. It is static while the unit is out of reset. Inactive
symbols of ``i_word``, ``i_err``, ``i_err_dec`` and ``i_err_y`` change no
state of the unit. The rule below gives, for every sum and bound, how the
rate enters.

.. table:: Sums and bounds in the two rates

   ==================================  ===============================  =============================
   Quantity                            R106                             R212
   ==================================  ===============================  =============================
   active symbols N                    ``N_SYM``/2, symbols 0 to N - 1  ``N_SYM``, symbols 0 to N - 1
   FFE tap, h1, h2, a and level terms  over the N active symbols        over the N active symbols
   decimated terms (n mod 8 = 7)       N/8 symbols                      N/8 symbols
   regressor tail                      last 23 active samples           last 23 active samples
   seed pair                           decisions N - 1 and N - 2        decisions N - 1 and N - 2
   VGA comparison                      S over N samples with N T        S over N samples with N T
   VGA term G                          16 per word                      32 per word
   every dead zone D                   Z 2^(E+4)                        Z 2^(E+5)
   ==================================  ===============================  =============================

The correlation terms are raw counts over the active symbols, so their
window sums double in R212 for the same error statistics, and the dead zones
double with them. The VGA term is counted once per word,
not per symbol, so it is doubled in R212 as well, and every loop, the VGA
among them, steps in both rates. Window lengths in words, the weights 8 and
4, the gears, the settle count and every cycle count of section Loop timing
are the same in both rates.

Gears
-----

The loops run in one of two gears, chosen in every cycle by
``i_adapt_stage``. Stages 0 and 1 run the acquisition gear and stage 2 runs
the tracking gear. The sequencer drives stage 2 in tracking and while it is
idle, so manual adaptation with ``CTRL.SEQ_EN`` clear also runs the tracking
gear. Each gear has a window exponent E and a dead zone Z, from the fields of
the active profile.

.. table:: Window exponent and dead zone of each gear

   ============  ===============================  ===================================
   Gear          E                                Z
   ============  ===============================  ===================================
   acquisition   ``WIN``                          ``DEAD_ZONE``
   tracking      min(``WIN`` + ``TRK_WIN``, 15)   floor(``DEAD_ZONE`` / 2^``TRK_DZ``),
                                                  ``DEAD_ZONE`` while the link is up
                                                  and the DFE span rule is active
   ============  ===============================  ===================================

The VGA code uses ``DEAD_ZONE`` in both gears. A VGA step moves every level
at once and the levels take many tracking windows to follow it, so the VGA
band is not narrowed. The slice adaptation of ``nt_rxfe`` shifts with the same gear. Its window
exponent, ``o_slice_win``, is ``SLICE_WIN`` in the acquisition gear and
min(``SLICE_WIN`` + ``TRK_SLICE``, 15) in the tracking gear, in the same cycle.
The offset dead zone of a slice is a mean of 1/8 ADC LSB, below the noise of
the slice mean over a short window, so without the shift the slice offsets
would step on noise in tracking. With ``TRK_WIN``, ``TRK_DZ`` and
``TRK_SLICE`` all zero the two gears are the same.

The tracking gear trades speed for precision. A longer window lowers the
noise of each sum and a smaller dead zone lets every coefficient settle closer
to the point where its correlation is zero, so the set dithers less around
the optimum. Drift of the channel is followed more slowly, by one LSB per
window at most.

Window
------

The sums run while the loops run, that is while (``i_adapt_en`` or
``i_vga_en``) and not ``i_hold``. A window closes with the word that brings the
word count to 2^(E+4), with E read in that cycle (or with the next
word if E has been lowered below the count). The closed sums are handed
to the engine and the next window starts from zero. Each sum is 31 bits,
which holds the largest level sum of the longest window at 320 active
symbols and 4D of the longest window and widest dead zone in R212, so no sum
or bound saturates.

The sums and the word count are cleared in every cycle in which the loops do
not run and in the cycle of a commit, restore or fallback, and no window closes
in those cycles. A commit, restore or fallback also ends the visit round of a
window that has closed (section Update engine). After a commit, restore or
fallback in cycle c, the terms of error words at the error stage output up to
cycle c + 14 and of corrected words at ``i_word`` up to cycle c + 15 are
discarded, because they come from sets older than the new one (section
Pipeline depths). The first error word kept is the first word of the new set,
and the first corrected word whose VGA term is kept is the thirteenth of the
new set (the word presented at the ADC port in cycle c + 13).

A step that changes a coefficient of the set (a tap, h1, h2, a or a level)
restarts the window in the same way. The sums and the word count are cleared
at the end of the cycle in which the bank core applies the step, and the terms
are discarded as after a commit in that cycle, so the next window holds only
words of the stepped set. A step request that moves none of these, because
each coefficient it names is frozen, at the end of its range or the VGA code,
leaves the window running. The VGA code is left out so that the VGA stage of
the sequencer keeps one step per window. The restart is needed because
the update loop, whose cycles are given in section Loop timing, is longer than
the shortest window. Without the restart the next window would be made almost
entirely of words of the old set, each coefficient would be stepped twice for
one error, and the taps with a weak correlation would wander by several LSB.

Update engine
-------------

The engine visits the closed sums in the eight cycles that follow the close,
one group of four coefficients per cycle in the order of the ``coef_mask_t``
bits (taps 0 to 3 first, then taps 4 to 7, and so on, then h1, a, levels 0 and
1, then levels 2 and 3, the VGA code and h2). With A the sum of a coefficient and

   D = Z x 2^(E + 4 + r)

with E and Z of the gear in force in the visit cycle (``DEAD_ZONE`` in place
of Z for the VGA code) and r = 0 in R106 and 1 in R212, the coefficient is
raised by one LSB if A > D and lowered if A < -D. The dead zone is therefore
a bound on the mean correlation per word in R106, and keeps that meaning per
symbol in R212. Every bound of this document written
as a multiple of D (2D and 4D of section DFE span, D of the drain) takes D
with its r. While the MLSE switch is pending, the visit of h2 requests one LSB
toward zero in place of this decision, whatever its sum, unless it waits
for T = c(m + 3) (section Pending MLSE switch), and h2
is stepped only if it is allowed in the visit cycle, as below. While the live bank is in
DFE mode and no switch is pending, the decision is further shaped by the rule
of section DFE span, which also sets Z of the tracking gear. A window that closes in
stage 1 and is visited after the sequencer has entered tracking is compared
against the tracking gear, so its steps are mostly withheld. The request of a visit reaches the bank core in the next
cycle, where the core applies the clamps.

A commit, restore or fallback ends the round in progress. The visit in the
cycle of the bank request is cancelled and the groups after it are not
visited. The request of the visit in the cycle before meets the bank request
at the core and is dropped there. The sums of the round were formed on the set
that the bank request replaces, so none of them steps the new live bank. A
round that ends before its last visit also leaves the VGA code unvisited
(section VGA settled).

Only a bank request ends a round. A visit in a cycle in which the loops do not
run steps nothing, because no coefficient is allowed in that cycle, and the
visits after it go on.

A coefficient is stepped only if it is allowed in the visit cycle.

.. table:: Coefficients allowed to step

   ===================  =================================================================
   Coefficient          Allowed when
   ===================  =================================================================
   c(m)                 loops on, ``ADAPT_CTRL.MAIN_EN`` set, not frozen
   c(m - 1), m > 0      loops on, stage not 0, not frozen, ``i_cdr_en`` low
   other FFE taps       loops on, stage not 0, not frozen
   h1, h2, a            loops on, stage not 0, not frozen
   L(0), L(1), L(2)     loops on, ``ADAPT_FREEZE.LEVELS`` clear
   L(3)                 loops on, ``ADAPT_FREEZE.LEVELS`` clear, ``MAIN_EN`` clear
   VGA code             ``i_vga_en`` high, ``i_hold`` low, not frozen
   ===================  =================================================================

Here loops on means ``i_adapt_en`` high and ``i_hold`` low, m is the main
position of the live bank, and the stage is ``i_adapt_stage``. Stage 0 adapts
the levels and the main tap, and stages 1 and 2 allow the same coefficients.
h1, h2 and a are allowed in both detector modes. The rule of section DFE span
changes the requests of allowed coefficients but not which coefficients are
allowed, so the clamp test of the divergence guard is not affected by it.

DFE span
--------

In DFE mode the FFE taps behind the cursor act on the post-cursors that h1
and h2 cancel. The regressor x'(n - m - j) of c(m + j) holds the main-cursor
sample of symbol n - j. In the reset set and the presets the main-cursor
sample lies about one UI after the peak of the pulse, so c(m + 1) is the
largest tap and c(m) acts as the first pre-cursor tap, and the peaks of
symbols n - 1 and n - 2 fall on the regressors of c(m + 2) and c(m + 3). These
two are the span taps of the rule below, each with its DFE partner.

.. table:: Span taps and their partners

   ============  ================  =========
   Span tap      Post-cursor       Partner
   ============  ================  =========
   c(m + 2)      first             h1
   c(m + 3)      second            h2
   ============  ================  =========

The rule exists for two reasons. First, the one-tap reset set is close to a
stationary point of the two-tap loops. Its FFE already cancels the second
post-cursor, so the correlation of h2 stays inside the dead zone, although the
two-tap split gains about 0.5 dB on the long-reach class. The mean squared
error falls steadily along the path from the one-tap to the two-tap split, but
the correlation along it is below the dead zone of either gear, so plain
sign-sign loops never leave the one-tap split. Second, a loop whose dead zone is
narrower than the effect of its own one-LSB step steps back and forth on
every tracking window. A span tap and its partner also overshoot together when
both step on one window. Each reversal of h1 moves the zero of the clock
recovery vote, and the window MSE swings with the set. The rule therefore
drives the second span tap toward zero, so that h2 takes the second
post-cursor over, keeps a span tap from stepping with its partner, and lets a
coefficient reverse its last step in tracking only on a strong correlation.

The rule is active in every cycle in which the live bank is in DFE mode and
no MLSE switch is pending, and it shapes the requests of the visits in those
cycles. In MLSE mode and during the drain of a pending
switch every coefficient steps as section Update engine gives. The pair and
reversal parts act only while the rule is active and ``i_link_up`` is high,
that is in the tracking state of the sequencer, which runs stage 2. While
they act, the dead zone Z of the tracking gear is ``DEAD_ZONE`` (``TRK_DZ`` is
not applied), and the window exponent of each gear is unchanged. The reversal
part holds the set still, and the transfer needs the wider bound. Manual
adaptation, which also runs stage 2 but with ``i_link_up`` low, keeps the
plain tracking gear and only the transfer part. It starts from any set, and a
reversal bound there would hold each coefficient that overshoots on its way
to the optimum, so the set would climb away from it. In the following, A is the window sum of the coefficient visited, D is
the bound of section Update engine with that Z, and T = c(m + 3) is the second
span tap. The parts apply in the order listed, and each acts on the request
that the part before it leaves.

.. table:: Parts of the DFE span rule

   ==========  ============  ======================================================================
   Part        Acts in       Request of the coefficient visited
   ==========  ============  ======================================================================
   transfer    1 and 2       h2 allowed in the visit cycle. T not zero, with A' = A for T < 0
                             and A' = -A for T > 0: one LSB toward zero for A' >= -2D, none for
                             -4D <= A' < -2D, one LSB away from zero for A' < -4D. T = 0: one
                             LSB up for A > 4D, one LSB down for A < -4D, none otherwise.
   pair        link up       a span tap is not lowered if its partner is due up, and not raised
                             if its partner is due down. The partner is due up for B > D and due
                             down for B < -D, with B its sum in the same window, and counts only
                             if it is allowed in the visit cycle.
   reversal    link up       a request opposite to the recorded direction of the coefficient is
                             dropped unless \|A\| > 4D. T and the VGA code have no recorded
                             direction.
   ==========  ============  ======================================================================

Raising a DFE partner and lowering its span tap both cancel more of the shared
post-cursor, so the pair part withholds the span tap's step that would double
the partner's. The rule never holds a DFE tap through the pair part.

Every coefficient of ``coef_mask_t`` but the VGA code and T records the
direction of its last step request, as a flag and a sign. The direction is
recorded in the visit cycle from the request of the visit, after every part
and the allowed mask, whenever the coefficient is requested up or down. All
directions are cleared at reset, at the end of a cycle with a commit, restore
or fallback, and in every cycle in which the rule is not active or
``i_link_up`` is low, so the first step in tracking and the first step after
a bank request are never held. A request that the bank core then drops
or clamps still records its direction.

The transfer moves T one LSB per window toward zero unless its correlation
pulls it outward by more than twice the bound, so the second post-cursor that
T stops cancelling appears at h2, whose sum then passes its dead zone. It
acts only while h2 may step, so a lane with ``ADAPT_FREEZE.H2`` set keeps T as
the plain rule gives it. Where
the channel needs T, its correlation passes four times the bound and T steps
outward, and between the two bounds T holds, so T never reverses on
alternate windows. The span taps and the partners are fixed by m alone. On a
set whose largest tap is c(m), the rule acts on the second and third
post-cursor taps, which only slows them.

Loop timing
-----------

The term of an error word is added to the sums ``CORR_LATENCY`` = 3 cycles
after the word leaves the error stage, and the VGA term of a corrected word
``VGA_LATENCY`` = 2 cycles after the word is at ``i_word``. The error terms of
a word are added ``SETTLE`` = 17 cycles after the cycle in which the word takes
its set from the live bank, and the VGA term of the word presented at the ADC
port in cycle w is added in cycle w + 5 (``RXFE_LATENCY`` + ``VGA_LATENCY``).
The first word of a set that the bank takes at the end of cycle c therefore
leaves the error stage in cycle c + 15 and adds its error terms in cycle
c + 18.

The cycles of one pass of the update loop are listed below for a window whose
closing term is added in cycle C and whose round no bank request ends, with g
the group (0 to 7) in visit order.

.. table:: Update loop cycles for a window that closes in cycle C

   ==============================================  ============================
   Event                                           Cycle
   ==============================================  ============================
   closing term added, sums handed to the engine   C
   group g visited                                 C + 1 + g
   request of group g at the bank core             C + 2 + g, acts at its end
   set stepped by group g is the live bank         from C + 3 + g
   last visit (levels 2 and 3, VGA code, h2)       C + 8
   last step acts                                  end of C + 9
   first term kept after a restart by group g      C + 20 + g
   ==============================================  ============================

When the last step that restarts the window comes from group g and every word
after it is valid, the next window closes in cycle C + 19 + g + 2^(E+4). A
loop that steps a level or h2 of the last group in every window therefore
closes its windows 2^(E+4) + 26 cycles apart (282 cycles for 256-word
windows). Windows that no step restarts close every 2^(E+4) valid words.

A commit, restore or fallback near the close limits the groups that the window
steps, as listed below.

.. table:: Groups stepped from a window that closes in cycle C

   ======================  ==================================================
   Bank request in cycle   Groups stepped
   ======================  ==================================================
   C                       none, the window does not close
   C + 1 + g, g = 0 to 7   0 to g - 2, none for g < 2
   C + 9                   0 to 6
   C + 10 or later         all
   ======================  ==================================================

Pipeline depths
---------------

Every cycle count of this document that runs through a detector follows from
the latencies of the package ``nt_pkg``, which are ``RXFE_LATENCY`` = 3,
``FFE_LATENCY`` = 6 and ``DFE_ERR_LATENCY`` = ``DFE_LATENCY`` + 1 = 5. The
correlator adds its own depths ``CORR_LATENCY`` = 3 and ``VGA_LATENCY`` = 2
from the package ``nt_adapt_pkg``, which do not depend on the detectors.
``ERR_DELAY`` and ``SETTLE`` are constants of ``nt_adapt_pkg`` formed from
these, and the other numbers follow from them as listed below. The values
hold for ``DFE_LATENCY`` = 4, and a DFE with one more stage adds one cycle to
each of them.

.. table:: Cycle counts derived from the pipeline depths

   ============================================  ======================================================  =================
   Number                                        Derivation                                              Value
   ============================================  ======================================================  =================
   error delay ``ERR_DELAY``                     ``FFE_LATENCY`` + ``DFE_ERR_LATENCY``                   11
   settle count ``SETTLE``                       ``RXFE_LATENCY`` + ``ERR_DELAY`` + ``CORR_LATENCY``     17
   last error word discarded after c             c + ``RXFE_LATENCY`` + ``ERR_DELAY``                    c + 14
   last corrected word discarded after c         c + ``SETTLE`` - ``VGA_LATENCY``                        c + 15
   first word of the new set leaves the          c + 1 + ``RXFE_LATENCY`` + ``ERR_DELAY``                c + 15
   error stage
   first term of the new set added               c + 1 + ``SETTLE``                                      c + 18
   first term kept after a restart by group g    C + 3 + g + ``SETTLE``                                  C + 20 + g
   next window after a restart by group g        C + 2 + g + ``SETTLE`` + 2^(E+4)                        C + 19 + g
                                                                                                         + 2^(E+4)
   window spacing with a step from group 7       2^(E+4) + 9 + ``SETTLE``                                2^(E+4) + 26
   ============================================  ======================================================  =================

Here c is the cycle of a commit, restore or fallback, at whose end the bank
takes the new set, so the first word of that set is presented at the ADC port
in cycle c + 1. C is the cycle in which the closing term of a window is added,
and a step of group g acts at the end of cycle C + 2 + g. The settle count is
loaded at the end of the cycle of the bank request or of the step and holds
the terms off for the next ``SETTLE`` cycles.

Gain reference
--------------

The FFE taps and the levels can be scaled together at no cost in error, so
one of them must hold the gain. With ``ADAPT_CTRL.MAIN_EN`` clear the main tap
c(m) is held and the levels follow the gain of the lane. With ``MAIN_EN`` set
c(m) adapts and the outer level L(3) is held instead, so c(m) takes the gain
and the other three levels keep their place against L(3).

VGA settled
-----------

``o_vga_settled`` is updated at the visit of the VGA code. It is set if no VGA
step was due (-D <= A <= D), if the code is frozen, or if the due step points
past the end of the range (up at 63 or down at 0), and cleared otherwise. It is
also cleared, and stays low, while ``i_vga_en`` is low or ``i_hold`` is high.
A commit, restore or fallback clears it at the end of its cycle. Because the
bank request ends the round in progress, the flag then stays low until the
visit of the VGA code in a window that closes after the request.

Divergence guard
----------------

A lane that is still acquiring runs above ``GUARD.MSE_LIMIT``, so the guard
flags nothing until it is armed by a window at or below the limit. It is
disarmed at reset, in every cycle in which ``i_adapt_en`` is low and at the end
of a cycle with a commit, restore or fallback. It is armed at the end of a
cycle in which ``i_adapt_en`` is high, ``i_hold`` is low, ``i_mse_valid`` is
high with ``i_mse`` <= ``GUARD.MSE_LIMIT``, and ``i_mse_valid`` was also high in
an earlier cycle after the last cycle in which the guard was disarmed. The MSE
window that is open when the guard is disarmed therefore never arms it. A lane
that never comes below the limit is left to the stage timeouts of the
sequencer.

``o_diverged`` is set at the end of a cycle in which the guard was armed at the
start of the cycle, ``i_adapt_en`` is high, ``i_hold`` is low and one of the
conditions below holds. It stays set until the end of a cycle with a commit,
restore or fallback, which clears it.

.. table:: Divergence conditions

   ===========================  ===============================================================
   Condition                    Test
   ===========================  ===============================================================
   levels                       L(q+1) - L(q) <= 0 or < ``GUARD.MIN_SPACING`` for some q,
                                on the live bank of the previous cycle, unless the levels
                                are frozen
   MSE                          ``i_mse_valid`` and ``i_mse`` > ``GUARD.MSE_LIMIT``
   clamp                        ``i_mse_valid``, ``i_mse`` > ``GUARD.MSE_LIMIT`` / 2 (rounded
                                down), and in the live bank of the previous cycle a tap
                                that may step is at -512 or 511, an unfrozen h1 or h2 at
                                -512 or 511, or an unfrozen a at 255
   ===========================  ===============================================================

For the clamp test a tap may step unless it is frozen, it is c(m) with
``ADAPT_CTRL.MAIN_EN`` clear, or it is c(m - 1) with ``i_cdr_en`` high. A
committed maximum DFE tap with its freeze bit set (``ADAPT_FREEZE.H1`` for
h1, ``ADAPT_FREEZE.H2`` for h2) therefore never counts, and the levels and the
VGA code have no clamp test.

Assertions
==========

The modules carry the concurrent assertions below, which run in Verilator
with ``--assert``. They are left out where ``SYNTHESIS`` is defined. The rules
of the engine's own requests read its step registers, because a step can be
forced at the engine outputs (Nitre-DSP Lane Interface Specification, section
Test access), and ``a_frozen_still`` and ``a_frozen_tap_still`` check the
live bank under any step.

.. table:: Concurrent assertions

   ==========================  ============================================================
   Assertion                   Property
   ==========================  ============================================================
   ``a_commit_alone``          no commit together with a restore or fallback
   ``a_step_exclusive``        no coefficient raised and lowered in one request
   ``a_step_dropped``          no step taken in a cycle with a bank request
   ``a_step_bounded``          a taken step moves every coefficient by at most one, and
                               changes no mode but DFE to MLSE
   ``a_h2_bounded``            h2 moves by at most one LSB without a bank request, with no
                               wrap between -512 and 511
   ``a_h2_restore``            a restore takes h2 from the committed bank while
                               ``ADAPT_FREEZE.H2`` is set and from last-good otherwise
   ``a_live_hold``             live bank unchanged without a request
   ``a_frozen_still``          no frozen h1, h2, a, level or VGA code of the live bank moves
                               without a bank request, whatever the step request
   ``a_frozen_tap_still``      the same for each frozen FFE tap
   ``a_commit_load``           live and last-good equal the committed bank after a commit,
                               the live mode DFE for an MLSE set with h2 not zero
   ``a_fallback_load``         live equals the committed bank after a fallback, with the
                               mode rule of a commit
   ``a_restore_config``        m comes from the committed bank on a restore, and the mode
                               too unless the switch is pending
   ``a_drain_load``            the pending flag after a load is set exactly when the
                               committed mode is MLSE and the loaded h2 is not zero
   ``a_drain_dfe``             while pending, the live mode is DFE and live h2 not zero
   ``a_drain_switch``          the live mode goes from DFE to MLSE only by a load, or by
                               the step that clears the flag with h2 at zero
   ``a_drain_toward_zero``     while pending, h2 never moves away from zero without a load
   ``a_drain_direction``       a pending h2 step of the engine points toward zero
   ``a_drain_paced``           no pending h2 step of the engine on a window on which
                               T is allowed and due unless h2 waited at its last visit,
                               and never two waits in a row
   ``a_lastgood_hold``         last-good changes only on a commit or a valid promotion
   ``a_lastgood_committed``    last-good equals the committed bank before a promotion
   ``a_err_aligned``           delayed sample valid equals the error word valid
   ``a_corr_depth``            a term is added ``CORR_LATENCY`` cycles after its error word
   ``a_vga_depth``             a VGA term is added ``VGA_LATENCY`` cycles after its word
   ``a_seed_pair``             the seed pair holds the last two decisions of the previous
                               valid error word
   ``a_sums_pulse``            closed-window strobe lasts one cycle
   ``a_clear_sums``            no window closes and the sums are zero after a bank request
   ``a_window_min``            no window is shorter than 16 words
   ``a_visit_done``            a window never closes while the previous one is visited
   ``a_first_pre_held``        no step of c(m - 1) from the engine while the CDR loop is
                               enabled
   ``a_frozen_held``           no step of a frozen coefficient from the engine
   ``a_outer_level_held``      no step of L(3) from the engine while ``ADAPT_CTRL.MAIN_EN``
                               is set
   ``a_h2_staged``             no step of h2 from a visit in adaptation stage 0
   ``a_span_pair``             with the rule active and the link up, no request of a span tap
                               against its due, allowed partner
   ``a_span_transfer``         with the rule active and h2 allowed, no request of T away
                               from zero unless its sum signed toward zero is below -4D,
                               and none of T = 0 unless \|A\| > 4D
   ``a_span_reversal``         with the rule active and the link up, no request opposite to a
                               recorded direction unless the sum exceeds 4D in magnitude
   ``a_span_cleared``          no recorded direction after a bank request or in a cycle
                               with the rule inactive or the link down
   ``a_step_known``            step strobe and settled flag are never unknown
   ``a_rate_stable``           ``i_rate`` unchanged between two cycles out of reset
   ``a_diverged_sticky``       the flag holds until a bank request
   ``a_diverged_clear``        a bank request clears the flag
   ``a_diverged_cause``        the flag rises only after a condition held
   ``a_diverged_armed``        the flag rises only while the guard is armed
   ==========================  ============================================================

The unit has no testbench of its own. Its banks and loops are tested at the
top level through the register map and the sequencer.
