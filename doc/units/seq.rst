.. ============================================================================
.. seq.rst : start-up and recovery sequencer nt_seq
.. ============================================================================

=================================
nt_seq Start-up and Recovery
=================================

.. sectnum::

Design
======

``nt_seq`` brings the lane up from signal detect to tracking and brings it back
after a loss of signal, a loss of lock or a divergence. It drives the enables
of the CDR, the VGA, the slice adaptation and the coefficient adaptation, and
it issues the snapshot commands that every bank owner obeys. While the lane
has not yet settled on a preset, it also runs the preset search, which steps
the committed bank through the channel-class presets of the rate in force.
Every timeout, window and count is in cycles or words, so they are the same
in both rates, and the rate enters the unit only through the fit window of
its ladder. A rate change resets the unit with the rest of the lane. The sequencer
rules of the Nitre-DSP Lane Interface Specification, section Loops and
sequencer, apply. This document gives the structure and the exact rules.

The unit is one module with three parts:

1. A state machine with one state timer. Every waiting state compares the
   timer with its profile timeout, and every recovery goes through one
   rollback decision that chooses a restore or a fallback.
2. The candidate logic of the tracking state, with an interval counter and a
   clean-period counter, and the preset search with its count of tries, its
   fit check and its count of fit rejections.
3. Limit registers that form the clean period, the stage dwell, the stall
   limit and the MSE health flags from the profile and the programmed window
   sizes. They depend on registers only and are registered before the state
   logic uses them.

The snapshot commands, the preset load, the timeout and link events and the counts are
registered. The state, ``o_link_up`` and the loop controls are decoded from the
state register. Every input is used in the cycle in which it is presented.

Ports
=====

The ports of ``nt_seq`` are listed below.

.. table:: nt_seq ports

   ======================  ===  ================  =====================================================
   Name                    Dir  Type              Function
   ======================  ===  ================  =====================================================
   ``i_clk``               in   logic             DSP clock
   ``i_rst_n``             in   logic             synchronous reset, active low (lane reset)
   ``i_rate``              in   ``rate_e``        rate in force, changed only in reset
   ``i_enable``            in   logic             ``CTRL.SEQ_EN``
   ``i_restart``           in   logic             ``CMD.SEQ_RESTART`` pulse
   ``i_clear``             in   logic             ``CMD.CLR_CNT`` pulse
   ``i_profile``           in   ``profile_t``     active profile
   ``i_max_rollback``      in   4 bits            ``SEQ_CTRL.MAX_ROLLBACK``
   ``i_search_en``         in   logic             ``SEQ_CTRL.SEARCH_EN``
   ``i_search_tries``      in   2 bits            ``SEQ_CTRL.SEARCH_TRIES``
   ``i_preset``            in   logic             preset flag of ``nt_regs``
   ``i_vga_code``          in   6 bits            VGA code of the live bank, ``o_vga_code``
   ``i_committed_vga``     in   6 bits            VGA code of the committed bank
   ``i_manual_cdr_en``     in   logic             ``CTRL.CDR_EN``
   ``i_manual_track``      in   logic             ``CTRL.CDR_TRACK``
   ``i_manual_adapt``      in   logic             ``CTRL.ADAPT_EN``
   ``i_manual_slice``      in   logic             ``CTRL.SLICE_ADAPT_EN``
   ``i_sig_det``           in   logic             signal detect flag of ``nt_rxfe``
   ``i_loop_lock``         in   logic             loop flag of ``nt_cdr``
   ``i_cdr_lock``          in   logic             lock flag of ``nt_cdr``, loop and eye
   ``i_diverged``          in   logic             divergence guard flag of ``nt_adapt``
   ``i_vga_settled``       in   logic             VGA settled flag of ``nt_adapt``
   ``i_mse``               in   16 bits           MSE of the window that ends in this cycle
   ``i_mse_valid``         in   logic             one-cycle pulse at every MSE window end
   ``i_mse_limit``         in   16 bits           ``GUARD.MSE_LIMIT``
   ``i_mse_win``           in   4 bits            ``MON_CTRL.MSE_WIN``
   ``i_lock_win``          in   4 bits            ``CDR_LOCK1.WIN``
   ``i_sd_win``            in   4 bits            ``SIGDET.WIN``
   ``o_cdr_en``            out  logic             CDR loop enable
   ``o_cdr_track``         out  logic             CDR track gains when 1, acquire gains when 0
   ``o_hold``              out  logic             hold of the CDR, VGA and slice adaptation
   ``o_adapt_en``          out  logic             coefficient adaptation enable
   ``o_adapt_stage``       out  2 bits            0 levels and main tap, 1 all taps and h1, 2 tracking
   ``o_vga_en``            out  logic             VGA adaptation enable
   ``o_slice_adapt_en``    out  logic             slice adaptation enable
   ``o_snap``              out  ``snap_cmd_t``    capture, promote, restore and fallback pulses
   ``o_preset_load``       out  logic             one-cycle preset load pulse
   ``o_search``            out  logic             preset search active, ``SEQ_STATUS.SEARCH``
   ``o_link_up``           out  logic             state is TRACK
   ``o_state``             out  4 bits            state, ``SEQ_STATUS.STATE``
   ``o_rollbacks``         out  8 bits            restores, saturating
   ``o_fallbacks``         out  8 bits            fallbacks, saturating
   ``o_timeouts``          out  8 bits            timeouts, saturating
   ``o_timeout_event``     out  logic             one-cycle pulse per timeout
   ``o_link_event``        out  logic             one-cycle pulse in the first TRACK cycle
   ======================  ===  ================  =====================================================

The module has three parameters. ``STAGE_WINDOWS`` (default 8) is the dwell
of each adaptation stage in adaptation windows. ``PIPE_DEPTH`` (default 32) is
the detection pipeline allowance in cycles. It must be at least the detection
depth H, the delay from an ADC word to the last health flag that the word can
change, which the unit forms from the package depths:

   H = ``RXFE_LATENCY`` + ``FFE_LATENCY`` + 1 + ``DFE_ERR_LATENCY`` + 6

The first four terms (15 cycles) bring the last error sample of the word out
of the DFE error stage, the 1 being the cycle that the last m symbols of a
word spend in the next FFE word. The CDR lock flags follow 5 cycles later (two
cycles to the update stage, then the flags in the third cycle after the last
counted cycle of a window), and the divergence flag and the sequencer's MSE
fault follow 6 cycles later (the MSE result 5 cycles after the last error word
of its window, then one register). H is 21 cycles, so the default leaves 11
cycles of margin, and a ``PIPE_DEPTH`` below H stops elaboration with an error.
``DRAIN_CYCLES`` (default 16) is the length of RESET. It must be at least the
longest path from a loop enable to the last update that the loop can still
make after the enable falls (section `Restart`_).

Sequencer rules
===============

In this section a cycle is the cycle in which the sequencer sees its inputs
and takes a decision. A decision changes the state and the counters at the end
of that cycle, and its command or event pulse is on the output in the next
cycle, together with the new state. A field written as ``X`` x 256 means the
profile field times 256 cycles.

States
------

The states and their encodings are listed below. The waiting states are
SIGDET, VGA, CDR, STAGE0, STAGE1 and LOS.

.. table:: States

   =====  ==========  =========================================================
   Code   State       Purpose
   =====  ==========  =========================================================
   0      IDLE        sequencer disabled, controls follow the CTRL bits
   1      RESET       first state, ``DRAIN_CYCLES`` cycles with every loop off
   2      SIGDET      wait for signal detect
   3      VGA         wait for the VGA to settle
   4      CDR         CDR acquisition, wait for lock
   5      STAGE0      adaptation of the levels and the main tap
   6      STAGE1      adaptation of all taps and the DFE tap
   7      TRACK       tracking, ``o_link_up`` high, snapshots
   8      LOS         loss of signal, loops held until signal detect returns
   =====  ==========  =========================================================

The state resets to IDLE. Every register of the unit is reset.

Loop controls
-------------

The controls are decoded from the state as follows.

.. table:: Controls by state

   ===========  ======  =====  ====  =====  =====  ===  =====
   State        cdr_en  track  hold  adapt  stage  vga  slice
   ===========  ======  =====  ====  =====  =====  ===  =====
   IDLE         CDR_EN  TRACK  0     ADAPT  2      ADA  SLICE
   RESET        0       0      0     0      0      0    0
   SIGDET       0       0      0     0      0      0    0
   VGA          0       0      0     0      0      1    1
   CDR          1       0      0     0      0      1    1
   STAGE0       1       1      0     1      0      1    1
   STAGE1       1       1      0     1      1      1    1
   TRACK        1       1      0     1      2      1    1
   LOS          0       0      1     0      0      1    1
   ===========  ======  =====  ====  =====  =====  ===  =====

In IDLE, CDR_EN, TRACK, ADAPT and SLICE are ``CTRL.CDR_EN``, ``CTRL.CDR_TRACK``,
``CTRL.ADAPT_EN`` and ``CTRL.SLICE_ADAPT_EN`` of the same cycle, and ADA is
``CTRL.ADAPT_EN`` again, so the VGA adapts with the coefficients.

In LOS the CDR is disabled rather than held. The lock detector counts its
windows while the loop is held, so with no signal it could report a loss of
lock. Disabled, it clears its lock without a loss-of-lock event, and the
phase and the integrator keep their values because a disabled loop does not
update. The VGA and the slice adaptation stay enabled and are frozen by
``o_hold``. The sequencer reads ``i_loop_lock`` in CDR, where it is the exit
condition, and in STAGE0 and STAGE1, where its loss is a fault. It reads
``i_cdr_lock`` in STAGE1, where it gates the exit to TRACK and marks a stall,
and in TRACK, where its loss is a fault. The eye of a set that does not fit
the channel can stay closed at the settled phase until STAGE1 has adapted the
FFE, so the stages watch the loop alone, and a closed eye keeps the lane in
STAGE1 until the stage times out or stalls (section `Stage stall`_).

Priority in a cycle
-------------------

Each cycle applies the first rule that matches:

1. ``i_enable`` low: the next state is IDLE.
2. ``i_restart`` high, or the state is IDLE: the next state is RESET.
3. ``o_snap.restore``, ``o_snap.fallback`` or ``o_preset_load`` high in this
   cycle: the state is kept and no decision is taken. This keeps restores,
   fallbacks and loads at least two cycles apart, so a commit that ``nt_regs``
   holds behind one is always applied in the next cycle.
4. The rule of the current state, below.

Rules 1 and 2 issue no command. A restart leaves the banks, the datapath, the
registers and the counts as they are. It clears the rollback streak and drops
a pending candidate. Section `Restart`_ gives what still lands after it.

State rules
-----------

Within a state the conditions are tested in the order listed, and the first
that holds decides. LOS means ``i_sig_det`` low, LOL means ``i_cdr_lock`` low,
LOOP means ``i_loop_lock`` low and DIV means ``i_diverged`` high while the
guard is armed. A rollback to a
state is described under Rollback.

.. table:: Transitions

   ==========  ==================================  ==================================
   State       Condition                           Action
   ==========  ==================================  ==================================
   RESET       timer >= ``DRAIN_CYCLES``           SIGDET
   SIGDET      ``i_sig_det``                       VGA
   SIGDET      timer >= ``to_sd`` x 256            timeout, stay
   VGA         LOS                                 LOS
   VGA         fit rejection                       rollback to VGA, a try
   VGA         ``i_vga_settled``                   CDR
   VGA         timer >= ``to_vga`` x 256           timeout, CDR
   CDR         LOS                                 LOS
   CDR         fit rejection                       rollback to VGA, a try
   CDR         ``i_loop_lock``                     STAGE0
   CDR         timer >= ``to_cdr`` x 256           timeout, rollback to CDR
   STAGE0/1    LOS                                 LOS
   STAGE0/1    LOOP                                rollback to CDR
   STAGE0/1    DIV                                 rollback to STAGE0
   STAGE0/1    stage done                          STAGE1 from STAGE0, TRACK from STAGE1
   STAGE0/1    timer >= ``to_adapt`` x 256         timeout, rollback to STAGE0
   STAGE1      stall                               timeout, rollback to STAGE0
   TRACK       LOS                                 LOS
   TRACK       LOL                                 rollback to CDR
   TRACK       DIV                                 rollback to STAGE0
   TRACK       otherwise                           candidate rules
   LOS         ``i_sig_det``                       rollback to VGA
   LOS         timer >= ``to_sd`` x 256            timeout, stay
   ==========  ==================================  ==================================

While the preset search is active, a rollback of this table can become a
preset load (section `Preset search rules`_). A VGA timeout moves on to CDR rather than rolling back. The VGA stays enabled
in every later state up to TRACK, so a VGA that needs more steps than its
timeout allows finishes them there and keeps the steps already taken. A VGA
that is truly lost shows as a CDR timeout, which rolls back.

A stage is done when the timer has reached the stage dwell, the guard is
armed and ``i_diverged`` is low. STAGE1 also needs the MSE flag and the
steady flag set and ``i_cdr_lock`` high, and STAGE0 needs none of them. STAGE0 adapts only the levels
and the main tap, so the window MSE and the eye of the unequalized FFE can
stay bad until STAGE1 adapts the taps, and both gates sit on the way into
TRACK. The dwell
is ``STAGE_WINDOWS`` x 2^(``adapt_win`` + 4) cycles. The profile must give
``to_adapt`` x 256 above the dwell, or every stage times out.

Every timeout, a stall included, sets ``o_timeout_event`` for one cycle and adds one to
``o_timeouts``. TRACK is the only state without a timeout. IDLE does not wait,
RESET leaves after a fixed time, and every state is entered only from RESET or
from a waiting state, so the sequencer never hangs.

Stage stall
-----------

STAGE1 stalls in a cycle in which the timer is at or above the stall limit,
the guard is armed, the steady flag is set and ``i_cdr_lock`` is low. The MSE
flag takes no part, so a stall is decided whether the window MSE is above
``i_mse_limit`` or not. The stall limit is the larger of twice the dwell,
``STAGE_WINDOWS`` x 2^(``adapt_win`` + 5) cycles, and half the stage timeout,
``to_adapt`` x 128 cycles. The dwell and the stall limit are registers loaded
in every cycle, so the values that a decision in cycle t uses are formed from
``i_profile`` of cycle t - 1, and both hold the all-ones timer value in the
first cycle after reset. The stall reads the steady flag as registered at the
start of the cycle, as the stage-done rule reads its flags, and ``i_cdr_lock``
of the cycle. A stall is decided exactly as the STAGE1 timeout: it sets
``o_timeout_event``, adds one to ``o_timeouts`` and is a rollback to STAGE0,
which the search rules can turn into a load. It is tested in the place of the
timeout, after the LOS, LOOP, DIV and stage-done rules. STAGE0 never stalls.

The steady flag describes a window MSE that has fallen by less than an eighth
from the window before it, or has risen. A set whose eye is still closed
halfway through the stage timeout, with the MSE no longer falling at that
rate, is not being opened by the adaptation in a useful time. A set that a
restore loaded and that a fault then moved, with one FFE tap tens of LSB off
while the adaptation was off in CDR acquisition, is such a set. The adaptation
moves the tap back by one LSB per adaptation window, which at the fast-acquire
profile is about 85 windows, far past the timeout, so the stall restores the
set instead. A tap pushed much further raises the window MSE above the limit.
The divergence guard of ``nt_adapt``, disarmed by the restore, is not armed
again by such windows, so the stall is then the only early exit. A set that
opens its eye before the stall limit, or whose MSE still falls by an eighth or
more per window, is left to the timeout. The limit follows the timeout because
the profile sets the timeout to the time that its adaptation needs. A set that
needs more adaptation windows than twice the dwell gives, as with short
adaptation windows, is therefore not cut short. With the fast-acquire profile
and the reset values the stall limit is 8,192 cycles (the timeout is 16,384,
the dwell 2,048).

State timer
-----------

The timer holds the number of cycles spent in the state, including the current
cycle. It is 1 in the first cycle of a state and restarts at 1 after every
change of state and after every timeout, restore, fallback or restart,
including those that return to the same state. It saturates at its maximum. A waiting state
with timeout field T therefore leaves, or retries, after exactly T x 256
cycles, unless STAGE1 stalls before then. With T = 0 it times out in its first cycle, or in its second when it
was entered by a restore or fallback (rule 3).

Rollback
--------

A rollback to state S takes the streak count, the number of restores since
the lane last settled in TRACK:

- streak below ``i_max_rollback``: a restore, ``o_rollbacks`` plus one, the
  streak plus one, and the next state is S;
- streak at or above ``i_max_rollback``: a fallback, ``o_fallbacks`` plus one,
  the streak cleared, and the next state is SIGDET.

With ``i_max_rollback`` zero every rollback is a fallback. While the search is
active, a fallback also issues a preset load, and a restore that ends the
last try is replaced by a load (section `Preset search rules`_). After a loss of
signal the rollback is taken when signal detect returns, so the restore is
applied with the signal present and the lane starts again from VGA. The streak
saturates at 15.

Reaching TRACK does not clear the streak. The lane settles when it has spent P
cycles in TRACK in a row with no MSE fault, where P is the clean period of
section `Candidate rules`_. The run count R is 1 in the first TRACK cycle and in
the TRACK cycle after an MSE fault, and rises by one per TRACK cycle,
saturating. The streak is cleared at the end of every TRACK cycle with R >= P
and no LOS, LOL, DIV or MSE fault, so with no fault it is cleared at the end of
the P-th TRACK cycle. A fault that recurs before then counts toward the
fallback, so a fault that returns after every recovery ends in a fallback to
the committed set after at most ``i_max_rollback`` restores. The streak is
also cleared by a fallback, by a preset load and in every cycle whose next
state is IDLE or RESET.

Counts
------

``o_rollbacks``, ``o_fallbacks`` and ``o_timeouts`` saturate at 255. They
change at the end of the decision cycle, so they show the new value together
with the command or event pulse. ``i_clear`` clears all three, and an increment
in the same cycle is lost. Neither a restart nor ``i_enable`` clears them.

MSE flag
--------

At the end of a cycle with ``i_mse_valid`` high the MSE flag is set if
``i_mse`` <= ``i_mse_limit`` and cleared otherwise. A window above the limit
also raises an MSE fault for the next cycle. The flag is cleared instead, and
the window of that cycle dropped, at the end of every cycle whose next state
is STAGE0, STAGE1 or TRACK and which enters it, retries it or restores into
it. The flag therefore describes the last window that ended in the current
state.

The steady flag is set at the end of a cycle with ``i_mse_valid`` high when a
window has ended since the MSE flag was last cleared and ``i_mse`` >=
L - (L >> 3), where L is the MSE of the last such window, and cleared at the end of a cycle with
``i_mse_valid`` high otherwise. It is cleared, and the earlier window
forgotten, whenever the MSE flag is. A lane therefore enters TRACK only once
its MSE has stopped falling by an eighth or more per window, so a lane whose
adaptation is still opening the eye does not report link-up early.

Guard arming
------------

``i_diverged`` can still describe the bank from before a restore, so the
guard is disarmed by every restore, fallback and preset load decision and
while the next state is IDLE or RESET. After a disarm the sequencer waits ``PIPE_DEPTH``
cycles, then counts ``i_mse_valid`` pulses, and the guard is armed from the
cycle after the second counted pulse. A disarmed guard makes DIV false and
also keeps the stages from finishing, so a divergence that persists after a
restore ends in a fallback.

Candidate rules
---------------

A candidate is pending from its capture until its promotion or discard, and
leaving TRACK drops it. The rules in a TRACK cycle with no LOS, LOL or DIV are:

- pending, with an MSE fault in this cycle: discard, with no command;
- pending, with the clean count at or above P: promote;
- not pending, with the interval count at or above ``snap_interval`` x 256
  and the MSE flag set: capture.

The interval count is 1 in the first TRACK cycle and in the cycle of each
capture pulse, and rises by one per cycle, saturating at 65,535. A capture
pulse therefore comes at least ``snap_interval`` x 256 cycles after the
previous capture pulse or after the first TRACK cycle, and never while a
candidate is pending.

The clean count is 1 in the cycle of the capture pulse and rises by one per
pending cycle. With no fault, the promote pulse comes exactly P cycles after
the capture pulse. Any LOS, LOL, DIV or MSE fault in the cycles from the
capture pulse to the cycle before the promote pulse discards the candidate.
``nt_adapt`` ignores a promote of a candidate that a host commit has discarded.

The clean period P is

   P = max( ``snap_clean`` x 256, 2^(E + 5) + ``PIPE_DEPTH`` )

where E = max(``i_mse_win``, ``i_lock_win``, ``i_sd_win``) is the largest
window field, so 2^(E + 5) is two windows of the slowest detector.
Each detector reports a fault at the end of its first bad window (the lock
detector clears lock after one bad window, signal detect clears its flag at one
window below the clear threshold, and the MSE is compared at every window end),
so the hysteresis adds no window. A fault present at the ADC input at the
capture is seen at the latest two windows plus the pipeline later, which is
before the promotion. A fault that begins inside the clean period of a pending
candidate either discards it or, when it is seen only after the promotion,
leaves in last-good that candidate, which was captured before the fault. Any
later capture falls after the fault began and is never promoted, by the rule above,
so after a fault last-good always holds a set captured before it. P is formed from the register fields with a shift and an
add, and a change of a field reaches P within two cycles. It is at most
2^20 + ``PIPE_DEPTH`` cycles.

Snapshot commands
-----------------

``o_snap`` carries at most one command per cycle. Capture and promote are
issued only in TRACK. Restore and fallback are issued only by a rollback, and
never in consecutive cycles. Before the first promotion after a reset or a
commit, the last-good bank is the committed bank, so an early rollback
restores the committed set. The rules use the unit's own command register, so
a command forced on the shared net in simulation reaches the bank owners and
leaves the sequencer's decisions alone.

Preset search rules
-------------------

The search is active in a cycle when the state is not IDLE, ``i_search_en``
and ``i_preset`` are high and the found flag is clear. ``o_search`` is this
condition in the same cycle. The found flag is set at the end of every cycle
that clears the streak by settling in TRACK (section `Rollback`_), and it is
cleared at the end of every cycle whose next state is IDLE or RESET, so a
restart or a rise of ``i_enable`` starts the search again.

A try is a rollback to CDR or to STAGE0 decided while the search is active,
which covers the CDR timeout, the loss of the loop flag, the stage timeout and
the loss of lock or divergence in TRACK before the lane settles, and a fit
rejection, which rolls back to VGA. The rollback to VGA after a loss of
signal is not a try. The try count T counts the tries
at the preset in the committed bank. With N = max(``i_search_tries``, 1), a
rollback decided while the search is active acts as listed below, in the
order listed.

.. table:: Rollback while the search is active

   ==========================  ====================================================
   Rollback                    Action
   ==========================  ====================================================
   streak >= max rollback      fallback and preset load, next state SIGDET
   try with T + 1 >= N         preset load with no restore, next state SIGDET
   try with T + 1 < N          restore as in section `Rollback`_, T plus one
   after a loss of signal      restore as in section `Rollback`_, T unchanged
   ==========================  ====================================================

A fit rejection that restores returns to VGA with the live bank restored, so
the VGA starts again from the code of the last-good bank. A load clears the
streak and disarms the guard. T is cleared at the end of
every cycle with a load decision, which wins over the rise of a try that is
also a fallback, and at the end of every cycle in which the search is not
active. T therefore never exceeds 2. Because a try raises the streak and T
together, a preset gets min(N, ``i_max_rollback`` + 1) tries when no loss of
signal falls between them.

``o_preset_load`` is high in the cycle after the decision, together with the
new state and any fallback, and it is never high together with a restore,
capture or promote. A load decision increments neither ``o_rollbacks`` nor
``o_fallbacks`` by itself. A load that ends a try by a CDR or stage timeout
raises ``o_timeout_event`` and ``o_timeouts`` as its timeout, and a load with
a fallback raises ``o_fallbacks`` as its fallback.

Fit check
---------

The fit window reaches ``PRESET_FIT_BELOW`` codes below the committed code and
``PRESET_FIT_ABOVE`` codes above it, taken from ``nt_preset_pkg`` for the rate
``i_rate`` (5 and 7 in both rates), and the round R is the number of presets, 3. ``i_committed_vga`` is the VGA code of
the committed bank in force in the cycle, which ``nt_top`` registers from
``o_commit_bank`` of ``nt_regs``, so it changes at the end of the cycle in
which a load or a host commit is applied, together with the live bank.

A fit rejection is decided in a cycle in which the state is VGA or CDR, no
loss of signal is seen, the search is active, the fit count F is below R and
either ``i_committed_vga`` - ``i_vga_code`` > ``PRESET_FIT_BELOW`` or
``i_vga_code`` - ``i_committed_vga`` > ``PRESET_FIT_ABOVE``. It is a rollback
to VGA and a try. In VGA it decides ahead of ``i_vga_settled`` and the VGA
timeout, and in CDR ahead of ``i_loop_lock`` and the CDR timeout. It raises no
timeout event.

F is updated at the end of every cycle by the first rule that holds:

1. next state IDLE or RESET: F is cleared;
2. a fit rejection with a load: F plus one;
3. any other try with F below R: F is cleared.

F therefore never exceeds R, and once it is R it holds until the next state is
IDLE or RESET. A fit rejection that restores leaves F as it is. At most R loads
in a row are decided for fit rejections. A load brought by a fallback after a
loss of signal leaves F as it is and can fall between them.

With the fast-acquire profile and the reset values, a fit rejection is decided
at the latest in the cycle in which CDR would time out, CDR timer 8,192, and
the next preset is in VGA three cycles later.

Fit check and second try
~~~~~~~~~~~~~~~~~~~~~~~~

``i_vga_settled`` is set by a single adaptation window with no VGA step due,
so VGA can end while the code is still on its way out of the window. At
+/-90 ppm the open loop turns the sampling phase through several UI per
window, and a preset ahead of the class can then go on to a CDR attempt.
The VGA stays enabled in CDR with the same window, so the code keeps moving
toward the level of the channel there, and the check follows it. A preset
that does not fit is then left at the latest at its CDR timeout, which costs
no more than a try that ends in a CDR timeout, so the hold of a rejected
preset stays within that of a CDR try (12,290 cycles with the fast-acquire
profile).

The check stops at the loop flag. Carried into the stages it would bound a
rejection only by the stage timeout, so the bound per rejected preset would
rise from that of a CDR try to that of a STAGE1 timeout, and it would throw
away a lane whose loop has already locked. The code of a preset ahead of the
class moves at least 6 codes, 6 windows, before it leaves the window. A
misfit preset whose loop flag rises before that is not rejected, and it is
left to the stage rules, which keep a lane with a closed eye or a falling MSE
out of tracking.

A preset that passes the check gets no second try before a load. The open
loop of CDR acquisition at a frequency offset changes the mean magnitude that
the VGA sees, so at +90 ppm P0 keeps its code inside the window on the 20 dB
channel, and its loop cannot acquire there. A second try at such a preset
would repeat a CDR timeout of 8,192 cycles on the 20 and 15 dB channels at
+90 ppm and take both lanes past the cold-start target. A 25 dB lane whose
first try at P0 fails is therefore loaded with P1 and P2. The check rejects
both in CDR acquisition as well as in VGA, so the lane returns to P0 sooner
than through two CDR timeouts.

The search still progresses. A try at or past N loads, F reaches R after at
most R loads in a row for fit rejections, and the fit check adds no wait to
any state, so every waiting state keeps its timeout.

Restart
-------

A restart (``i_restart`` in cycle t) and the rise of ``i_enable`` out of IDLE
both lead to RESET, which lasts ``DRAIN_CYCLES`` cycles (t + 1 to t + 16 for a
restart at the default). A restart in RESET starts the count again. In RESET
every loop control is low and no command is issued, and the state that follows
is SIGDET.

A command on ``o_snap`` or a load on ``o_preset_load`` in cycle t was decided
in cycle t - 1 and is applied at the end of cycle t, together with the
restart. A restart in the cycle of a load decision takes priority, and no load
is issued. No command is issued in
cycle t + 1, and a capture or promote after the restart needs a new capture
decision in TRACK, because the restart drops the pending candidate. A promote
therefore never moves a candidate captured before the restart to last-good.

The loops stop updating once their enables fall in cycle t + 1. The CDR loop
and the slice adaptation test their enables in the cycle of every update, and
a slice window is discarded while its enable is low. The adaptation engine of
``nt_adapt`` registers its steps, so a step decided in cycle t lands at the end
of cycle t + 1, and a group visit of a window that closed by cycle t ends by
cycle t + 9 with its enables low, so it steps nothing. Every request decided
before the restart has therefore landed by the end of cycle t + 1, and none
lands after it. The correlator windows and the MSE flag start again from
empty, and the guard is disarmed until two MSE windows have closed. A restart
leaves the live bank and the divergence flag of ``nt_adapt`` as they are, so a
set that diverged before the restart keeps the stages from finishing and is
restored as soon as the guard is armed again in STAGE0.

A reset of ``i_rst_n`` returns the whole lane to its reset state, so nothing
from before it lands after it either.

Assertions
==========

The module carries the concurrent assertions below, which run in Verilator
with ``--assert``. They are left out where ``SYNTHESIS`` is defined.

.. table:: Concurrent assertions

   =========================  ==================================================================
   Assertion                  Property
   =========================  ==================================================================
   ``a_state_legal``          the state is one of the nine encodings
   ``a_snap_one``             at most one snapshot command per cycle
   ``a_restore_gap``          no restore or fallback in the cycle after either
   ``a_link_up_track``        ``o_link_up`` high exactly in TRACK
   ``a_snapshot_in_track``    capture and promote only in TRACK
   ``a_capture_healthy``      a capture follows a cycle with lock, signal and the MSE flag
   ``a_promote_clean``        a promote follows a full clean period with no MSE fault
   ``a_waiting_leaves``       a waiting state at its timeout changes state, times out or rolls back
   ``a_stall_closed``         a STAGE1 timeout before ``to_adapt`` x 256 comes with a closed eye,
                              the steady flag set, the guard armed and the stall limit met
   ``a_disabled_idle``        IDLE in the cycle after ``i_enable`` is low
   ``a_idle_manual``          in IDLE the controls equal the CTRL bits
   ``a_streak_kept``          the streak holds in a TRACK cycle that does not settle the lane
   ``a_reset_drains``         in RESET every loop control and command is low
   ``a_reset_length``         RESET leaves for SIGDET after exactly ``DRAIN_CYCLES`` cycles
   ``a_link_needs_lock``      TRACK is entered only with lock, the MSE flag and the steady flag
   ``a_hold_only_los``        ``o_hold`` only in LOS
   ``a_outputs_known``        commands, state and controls never unknown out of reset
   ``a_load_alone``           no preset load with a restore, capture or promote
   ``a_load_searching``       a load follows a cycle with the search active
   ``a_load_to_sigdet``       the state is SIGDET in the cycle of a load
   ``a_load_gap``             no restore, fallback or load in the cycle after a load
   ``a_found_no_load``        no load while the found flag is set
   ``a_fallback_loads``       a fallback decided while searching comes with a load
   ``a_last_try_loads``       a try with T + 1 >= N while searching is a load and no restore
   ``a_tries_legal``          T is at most 2
   ``a_fit_in_acquisition``   a fit rejection only in VGA or CDR while the search is active
   ``a_fit_round``            no fit rejection is decided at F = R
   ``a_fit_round_held``       F stays R until a cycle whose next state is IDLE or RESET
   ``a_fit_is_try``           a fit rejection is a rollback to VGA that counts as a try
   ``a_rate_stable``          ``i_rate`` holds in every cycle that follows a cycle out of reset
   =========================  ==================================================================

The unit has no testbench of its own. Its rules are tested at the top level
and in the harness of its progress proof, where random loop status and MSE
windows drive the unit and the sequencer model together and every output is
compared in every cycle.
