.. ============================================================================
.. cdr.rst : clock recovery unit nt_cdr
.. ============================================================================

=====================
nt_cdr Clock Recovery
=====================

.. sectnum::

Design
======

``nt_cdr`` turns the error samples and decisions of the DFE error stage into
the interpolator code. The vote, loop filter and lock rules are those of the
Nitre-DSP Lane Interface Specification, section Clock recovery. This document
gives the structure, the cycle in which each input acts and the choices that
the specification leaves to the unit.

The unit is a three-stage pipeline followed by a lock detector:

1. The vote stage (``nt_cdr_vote``) forms the sign-sign Mueller-Muller vote of
   every symbol and sums the votes in groups of 32 symbols (16 where half the
   word is not a multiple of 32). Groups of inactive symbols are held at zero.
   The error and decision signs of the last active symbol of each valid word
   are carried into the next word.
2. The sum stage (``nt_cdr_loop``) adds the group sums, saturates the word vote
   V to the range of the rate in force and shifts it by the active gains into
   the proportional term P and the integrator step dI.
3. The update stage (``nt_cdr_loop``) clamps the increment, advances the phase
   accumulator and updates the integrator. The phase and the integrator are
   the loop state, and both close in this one cycle.

The slip detector (``nt_cdr_slip``) works in the update stage beside the loop
filter. It classifies the word vote of the update stage, keeps its lobe and
quiet counts and hands the loop filter the frequency step F of the cycle, which
the integrator adds with dI.

The eye stage (``nt_cdr_eye``) runs beside the vote and sum stages. It marks
the wide error samples among the first 32 symbols of every word, which are
active in both rates, and counts them, so the count of a word reaches the
update stage together with its vote.

The lock detector (``nt_cdr_lock``) accumulates the word votes and eye counts
of the update stage over blocks of 16 cycles, keeps the largest block balance
and wide share of a window and evaluates the window in two further stages. It
keeps a loop flag and an eye flag, and the lock output is both.

Line rate
=========

The rate in force, ``i_rate``, selects the active symbols of every word:
symbols 0 to ``N_SYM``/2 - 1 in R106 and all ``N_SYM`` symbols in R212. The
rate is static while the unit is out of the lane reset. The vote of an
inactive symbol is zero, and an inactive symbol changes no state of the
unit. Every quantity that is a sum over the symbols of a word, or a threshold
or limit compared with such a sum, follows the rate as listed below. A threshold keeps its
meaning per symbol, so it is doubled in R212 against the same register value.
The balance thresholds are the exception and are four times larger in R212.
The balance of a locked loop grows with the active symbol count and with the
UI fraction of one PI step, and both double in R212.

.. table:: Quantities that follow the rate

   ===============================  ============================  ============================
   Quantity                         R106                          R212
   ===============================  ============================  ============================
   symbols that vote                0 to ``N_SYM``/2 - 1          0 to ``N_SYM`` - 1
   vote pair carried from symbol    ``N_SYM``/2 - 1               ``N_SYM`` - 1
   word vote V                      sum saturated to -128..127    sum saturated to -256..255
   slip threshold T                 8 ``FD_THR``                  16 ``FD_THR``
   good window balance              B <= ``BAL_LOCK``             B <= 4 ``BAL_LOCK``
   bad window balance               B > ``BAL_UNLOCK``            B > 4 ``BAL_UNLOCK``
   ===============================  ============================  ============================

The block balance B is abs(sum of V over the block) >> 4 in both rates, which
is at most 128 in R106 and 256 in R212, so it needs no saturation. Every other
quantity is the same in both rates: the gain exponents, which ``nt_regs``
takes from ``PROF_CDR[p]`` or ``PROF_CDR212[p]`` by the rate in force, the
slip step F, the lobe and quiet counts, the integrator and its limits, the
movement M and its thresholds, the eye count W, the wide share and its
thresholds, and every window and block length in cycles.

Ports
=====

The ports of ``nt_cdr`` are listed below. ``N_SYM`` must be a multiple of 32,
so that the active half of the word holds whole vote groups.

.. table:: nt_cdr ports

   ================  ===  =======================  ==================================================
   Name              Dir  Type                     Function
   ================  ===  =======================  ==================================================
   ``i_clk``         in   logic                    DSP clock
   ``i_rst_n``       in   logic                    block reset, synchronous, active low
   ``i_lane_rst_n``  in   logic                    lane reset, synchronous, active low
   ``i_rate``        in   ``rate_e``               rate in force, static out of the lane reset
   ``i_err``         in   ``err_t [N_SYM-1:0]``    error samples of the DFE error stage
   ``i_dec``         in   ``sym_t [N_SYM-1:0]``    decisions that go with ``i_err``
   ``i_valid``       in   logic                    word valid of the DFE error stage
   ``i_enable``      in   logic                    loop enable
   ``i_track``       in   logic                    track gains when 1, acquire gains when 0
   ``i_hold``        in   logic                    freeze phase and integrator
   ``i_kp_acq``      in   5 bits                   acquire proportional gain exponent of the rate
   ``i_ki_acq``      in   5 bits                   acquire integral gain exponent of the rate
   ``i_kp_trk``      in   5 bits                   track proportional gain exponent of the rate
   ``i_ki_trk``      in   5 bits                   track integral gain exponent of the rate
   ``i_fd_step``     in   3 bits                   ``FD_STEP`` of the active profile and rate
   ``i_fd_thr``      in   3 bits                   ``FD_THR`` of the active profile and rate
   ``i_bal_lock``    in   8 bits                   ``CDR_LOCK0.BAL_LOCK``
   ``i_bal_unlock``  in   8 bits                   ``CDR_LOCK0.BAL_UNLOCK``
   ``i_mov_lock``    in   8 bits                   ``CDR_LOCK0.MOV_LOCK``
   ``i_mov_unlock``  in   8 bits                   ``CDR_LOCK0.MOV_UNLOCK``
   ``i_lock_win``    in   4 bits                   ``CDR_LOCK1.WIN``
   ``i_eye_thr``     in   8 bits                   ``CDR_EYE.THR``
   ``i_eye_lock``    in   8 bits                   ``CDR_EYE.LOCK``
   ``i_eye_unlock``  in   8 bits                   ``CDR_EYE.UNLOCK``
   ``i_snap``        in   ``snap_cmd_t``           snapshot commands of the sequencer
   ``o_pi_code``     out  ``pi_code_t``            interpolator code, phase bits 30:24
   ``o_loop_lock``   out  logic                    loop flag of the lock detector
   ``o_lock``        out  logic                    lock flag, loop flag and eye flag
   ``o_lol``         out  logic                    one-cycle pulse on loss of lock
   ``o_integ``       out  signed ``INTEG_W``       frequency integrator I
   ``o_vote``        out  signed ``VOTE_W`` (9)    saturated word vote V of the update stage
   ================  ===  =======================  ==================================================

``i_lane_rst_n`` is low whenever ``i_rst_n`` is low, and also in the lane
reset cycle of a rate change. The block reset clears every register of the
unit, including the vote carry, the phase, the integrator and its candidate
and last-good copies, except the slip detector's previous quiet count Q',
which resets to 4095. The lane reset does the same for every register but the
31-bit phase accumulator, which holds its value in the lane reset cycle. The
loop therefore makes no update in that cycle, a word in any stage is dropped,
and ``o_pi_code`` is the same in the lane reset cycle and the cycle after it.
The interpolator step is the same time in both rates, so the kept phase is
valid in the new rate. The state of the unit at the lane reset is listed
below.

.. table:: State at the lane reset

   ===============================================  ===================
   State                                            Lane reset
   ===============================================  ===================
   phase accumulator (``o_pi_code``)                kept
   vote carry, vote and group registers             cleared
   V, P, dI, valid and track of the sum stage       cleared
   integrator I, candidate and last-good copies     cleared
   slip detector S, L and Q                         cleared, Q' to 4095
   eye flags and count                              cleared
   lock detector window, sums, good counts, flags   cleared, no pulse
   ===============================================  ===================

Timing
======

Let a word be presented on ``i_err``, ``i_dec`` and ``i_valid`` in cycle t. The
inputs act in the cycles given below.

.. table:: Cycle in which each input acts on the word of cycle t

   ===================================================  ========  =============================================
   Input                                                Cycle     Effect
   ===================================================  ========  =============================================
   ``i_err``, ``i_dec``, ``i_valid``                    t         votes, carry update on a valid word
   ``i_eye_thr``                                        t         wide samples of the word
   ``i_track``, gain exponents                          t + 1     P and dI of the word, acquire or track
   ``i_enable``, ``i_hold``                             t + 2     whether the word updates the loop
   ``i_fd_step``, ``i_fd_thr``                          t + 2     slip detector class and step F
   ``i_snap``                                           any       acts on the integrator in its own cycle
   ===================================================  ========  =============================================

The word updates the phase and the integrator in cycle t + 2 when it is valid,
``i_enable`` is high and ``i_hold`` is low in that cycle. ``o_pi_code`` and
``o_integ`` show the result from cycle t + 3. ``o_vote`` shows V of the word in
cycle t + 2, whether or not the word is valid.

Loop arithmetic
===============

P and dI are computed in units of 2^-24 PI step from the 9-bit V and
saturated before the update stage, P to the signed 29-bit range (magnitude
2^28) and dI to the signed 28-bit range (magnitude 2^27). Both limits lie beyond the values that
can change a result, because the integrator is bounded by 2^26 and the clamp
acts at 2^24. The loop therefore follows the rules of the specification exactly
for every gain from 0 to 31.

The increment P + I is compared with +/-2^24 beside a three-input sum of the
phase, P and I, and the clamp selects between that sum and the phase plus or
minus one step. The 31-bit accumulator wraps modulo 2^31.

The increment clamp also gates the two integrator terms, each on its own sign:
dI is dropped when ``clamp_up`` and dI > 0 or ``clamp_down`` and dI < 0, and F
likewise. The kept terms enter one three-input sum with I before the
saturation to the signed 27-bit range, so the slip detector adds no stage.

Snapshot commands act on the integrator in the cycle in which they are given,
in place of that cycle's integrator update:

.. table:: Snapshot commands

   =============  ==================================================================
   Command        Effect at the end of the cycle
   =============  ==================================================================
   ``capture``    candidate takes the integrator value of the cycle (before update)
   ``promote``    last-good takes the candidate value of the cycle (before capture)
   ``restore``    integrator takes the last-good value
   ``fallback``   integrator takes zero, and wins over ``restore``
   =============  ==================================================================

The phase is never loaded by a command. A restore or fallback in an update
cycle still advances the phase by the clamped increment formed with the
integrator value before the command.

Slip detector
=============

The detector follows the rules of the specification, section Frequency
acquisition. A cycle acquires when the update stage holds a valid word,
``i_enable`` is high, ``i_hold`` is low, the word was given the acquire gains
(``i_track`` low in cycle t + 1) and ``o_loop_lock`` is low. A vote is strong
when V >= T or V <= -T, with T of section Line rate. The detector is cleared
(S, L and Q to zero, Q' to 4095) in every cycle in which ``i_enable`` is low,
``o_loop_lock`` is high or the update stage holds the track selection, whether or
not a word is valid. In any other cycle that does not acquire the detector
keeps its state. F is formed from the registered counts and the vote of the
update stage in the cycle in which it is added, and the counts change at the
end of that cycle.

The counts need 12 bits because a lobe lasts 1,000 cycles or more only when the
phase slips by less than 1/64 UI per 16 cycles, where the loop pulls in without
help. The bound Q <= 8 L rejects a pair of opposite strong votes after a long
quiet spell, which is what noise looks like at the lock point.

Eye count
=========

A sample is wide when abs(e) > ``i_eye_thr``, with abs(-2048) = 2048. The
stage compares the first min(32, ``N_SYM``/2) error samples of the word of
cycle t with the threshold of that cycle and registers the flags, and the
count is registered in cycle t + 1, so it is presented with ``o_vote`` of the
same word in cycle t + 2. These symbols are active in both rates, and the
first 32 come from the 32 ADC slices, one each, so a stuck slice raises the
count of a word by at most one. The count is formed
for every word, valid or not, and only counted cycles use it.

Lock detector
=============

A cycle counts in the window when the update stage holds a valid word and
``i_enable`` is high, whatever the state of ``i_hold``. With n = ``i_lock_win`` + 4,
a window ends at the first counted cycle in which the low n bits of the counted
cycle number are all ones, and the count then restarts from zero. A change of
``i_lock_win`` therefore applies to the window that is running.

I_start is ``o_integ`` in the first counted cycle of the window, and I_end is
``o_integ`` in the cycle after the last counted cycle, so it includes the last
update. The movement M is formed as in the specification. The vote sum and the
eye count sum of each block of 16 counted cycles are registered at the block's
last counted cycle, and their balance and wide share are compared with the
largest of the window so far in the next cycle. The balance is formed and
compared as section Line rate gives. With 32 eye symbols a word the
share is the block sum shifted right by one, and with 16 it is the sum itself,
so the share is in units of 1/256 in both cases. A window always ends with a
block, because its length is a multiple of 16, so B and S are ready in the
same cycle as M.

The window is then judged for the loop flag on B and M and for the eye flag on
S, with ``i_eye_thr`` = 0 turning the eye test off. For each flag:

.. table:: Window outcome for one flag

   ========================  ==================================================
   Window                    Effect on the flag
   ========================  ==================================================
   bad                       flag cleared, good count cleared
   good and not bad          flag set if the previous window was also good
   neither                   good count cleared, flag kept
   ========================  ==================================================

``o_lock`` is the AND of the two flags, and ``o_lol`` pulses for one cycle
when ``o_lock`` falls while ``i_enable`` is high. The flags, ``o_lock`` and the
loss-of-lock pulse change in the third cycle after the last counted cycle of
the window. Windows stay consecutive across cycles that do not count. While
``i_enable`` is low the window count, the sums, the evaluation pipeline, the
good counts and both flags are cleared, and no pulse is given.

Assertions and proof
====================

The modules carry the concurrent assertions below, which run in Verilator with
``--assert``. They are left out where ``SYNTHESIS`` is defined.

.. table:: Concurrent assertions

   =========================  ===========  =======================================================
   Assertion                  Module       Property
   =========================  ===========  =======================================================
   ``a_pi_step``              nt_cdr_loop  PI code moves by -1, 0 or +1 modulo 128 after a cycle
                                           out of the block reset, lane reset included
   ``a_lane_phase``           nt_cdr_loop  phase unchanged after a lane reset cycle
   ``a_hold_phase``           nt_cdr_loop  phase unchanged after a held or disabled cycle
   ``a_hold_integ``           nt_cdr_loop  integrator unchanged likewise, unless restored
   ``a_integ_range``          nt_cdr_loop  saturated integrator sum within the signed 27-bit range
   ``a_windup_up``            nt_cdr_loop  integrator does not rise while clamped upward
   ``a_windup_down``          nt_cdr_loop  integrator does not fall while clamped downward
   ``a_slip_quiet``           nt_cdr_slip  no step while the loop does not acquire
   ``a_slip_sign``            nt_cdr_slip  a step opposes the sign of the strong vote
   ``a_slip_clear``           nt_cdr_slip  counts cleared after a locked or disabled cycle
   ``a_vote_exclusive``       nt_cdr_vote  no symbol votes both ways
   ``a_group_range``          nt_cdr_vote  each group sum within +/- the group size
   ``a_lol_on_fall``          nt_cdr_lock  a pulse comes only with lock falling
   ``a_lol_pulse``            nt_cdr_lock  the pulse lasts one cycle
   ``a_disable_unlock``       nt_cdr_lock  no lock and no pulse after a disabled cycle
   ``a_lock_needs_window``    nt_cdr_lock  lock rises only after a window evaluation
   ``a_lock_needs_loop``      nt_cdr_lock  lock only with the loop flag
   ``a_balance_range``        nt_cdr_lock  block balance at most 256
   ``a_count_range``          nt_cdr_eye   eye count at most the number of eye symbols
   ``a_pi_known``             nt_cdr       PI code never unknown out of reset
   ``a_status_known``         nt_cdr       flags and pulse never unknown out of the lane reset
   ``a_rate_stable``          nt_cdr       ``i_rate`` unchanged between two cycles out of the
                                           lane reset
   ``a_lane_in_block_reset``  nt_cdr       the lane reset low whenever the block reset is low
   =========================  ===========  =======================================================

The step property is also proved with SymbiYosys at ``N_SYM`` = 32. The
harness ``nt_cdr_step_fv`` starts the design from any state with the block
reset low in the first cycle and high in every cycle after it. The lane reset
and the rate are free, and the rate is assumed only to hold between two
cycles out of the lane reset, so both rates are covered, and rate changes at
any lane reset too. It checks with immediate assertions that the code moves by
-1, 0 or +1 modulo 128 in every cycle after the first, lane reset cycles and
the cycles after them included, and that it does not move after a cycle with
``i_enable`` low, ``i_hold`` high or the lane reset low. The proof is
unbounded (abc pdr) and is run from the repository root as
``sby -f -d <build>/nt_cdr_step dv/formal/cdr/nt_cdr_step.sby``.
