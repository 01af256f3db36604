.. ============================================================================
.. design_review.rst : review findings and their covering tests
.. ============================================================================

=====================================
Nitre-DSP Design Review Record
=====================================

.. sectnum::

Scope
=====

The lane architecture was reviewed before design work by reviewers who had
only the requirements and the plan. They worked concrete cases through it and
reported faults that they could show. A second reading of the plan against the
requirements added four more cases. Every fault is listed below with its
failing case, its severity, the fix or the reason for none, and the test or run
that covers it. A covering test named here is in the suite. Where the covering
test or run does not exist yet, the entry says so.

Findings
========

The findings of the first review are listed below.

.. list-table:: First review
   :header-rows: 1
   :widths: 5 32 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-1
     - The DFE seed loop ran through 20 chained 4:1 muxes, about 2.4 to 4.4 ns
       at the slow corner against a 3.0 ns cycle, and a loop cannot be
       pipelined.
     - high
     - A look-ahead tree composes the overlap maps of the word into one word
       map, so the loop is one mux. The pre-cell chain is feed-forward from
       the seed register and has its own stage.
     - ``make synth UNIT=nt_lbdfe`` at full size and ``make pnr UNIT=nt_lbdfe``
       at the layout form (Implementation document, sections Synthesis and
       Layout). ``test_lbdfe`` (unit testbench against the serial DFE, with
       the equivalence also as concurrent SVA) and the 16-way proof
       ``nt_lbdfe_eq``.
   * - DR-2
     - With 4- or 8-step look-ahead the sequence detector needed 11 to 17
       cycles, which put MLSE mode at 22 to 28 cycles against a limit of 22.
     - high
     - 16-step look-ahead: block matrices from a four-level (min, +) tree, two
       vector steps per window, trace-back and argmin expansion, 10 cycles.
       The end, block-end and block-start states have a stage of their own,
       because the tail step and the expansion kept less than 300 ps of
       slack with them.
     - ``test_latency::test_latency_per_symbol`` (MLSE mode, worst symbol
       within 22 cycles, the same after three resets).
       ``make synth UNIT=nt_mlse PARAMS="-G N_SYM=32"`` at two blocks (nt_mlse
       Sequence Detector document, section Timing and area).
   * - DR-3
     - The squared branch metric in FFE output LSB, capped at a few bits,
       saturated on the correct branch at the target SNR, so every metric
       tied.
     - high
     - Metric min(((abs(y - E) + round) >> S) squared, 2^W - 1) with S and W
       fixed by a model sweep.
     - ``make sweep`` (40,000,000 symbols per point), recorded in the Channel
       and Receiver Models document: S = 3, W = 8. SER test in MLSE mode
       ``test_ser``.
   * - DR-4
     - A one-step-per-cycle PI limit tracks at most 97.7 ppm, while 200 ppm
       needs 2.05 steps per cycle. The two requirements cannot both hold.
     - high
     - The one-step limit is kept and the integrator covers 200 ppm. While
       the loop acquires, a slip detector steps the integrator against the
       direction of each phase slip, so offsets inside the tracking limit
       pull in at either sign. The 200 ppm acquisition stays in the suite as
       a known issue with its measured limit.
     - ``test_cdr_loop::test_lock_plus_200ppm`` and
       ``test_cdr_loop::test_lock_minus_200ppm`` (in the suite, failing, listed
       as known issues), ``test_cdr::test_integrator_200ppm`` (the integrator
       holds -34,359,738 and +34,359,738), ``test_cdr_loop`` at +/-50 and
       +/-90 ppm, ``test_cdr::test_slipping_loop``,
       ``test_cdr::test_acquisition_handover`` and ``test_cdr::test_false_lock``,
       and ``make cdr-sweep``, which measures the largest offsets that lock.
       The cold starts of ``test_cold_start`` at 0, +/-50 and +/-90 ppm lock
       within 20,000 cycles. ``test_cold_start::test_cold_start_plus_200ppm``
       and ``test_cold_start::test_cold_start_minus_200ppm`` do not lock within
       20,000 cycles (failing, listed as known issues).
   * - DR-5
     - With the slew limit outside the loop, at 90 ppm and a large initial
       error the target ran ahead of the code, the modulo-128 gap passed 64 and
       the code reversed.
     - high
     - The code is the accumulator's integer part. Each increment is clamped
       to one step and the integrator is held in the clamped direction. The
       slip detector acts on the integrator only.
     - ``test_cdr_loop::test_wrap_start_90ppm`` (lock, no reversal, no slip,
       wraps after lock) and ``test_cdr_loop::test_lock_minus_90ppm`` (wraps
       after lock). Step
       property as SVA in every simulation and as the unbounded proof
       ``nt_cdr_step`` (abc pdr) with the slip detector in place.
       ``test_pi_wrap::test_pi_wrap_plus_90ppm`` and
       ``test_pi_wrap::test_pi_wrap_minus_90ppm``: wraps each way with every
       coefficient that may adapt adapting, no error or slip, and the
       testbench's step check in every cycle.
   * - DR-6
     - With c(m-1) adapting in tracking, every phase where the residual first
       pre-cursor is zero is a rest point of both loops, so the phase
       random-walks until c(m-1) reaches its clamp.
     - high
     - c(m-1) is never adapted while the CDR loop is closed.
     - ``test_tracking::test_tracking_plus_90ppm`` and
       ``test_tracking::test_tracking_minus_90ppm``: 150,000 cycles with every
       coefficient but c(m-1) adapting, the sampling phase held to the bound
       of the Verification Plan, section Long tracking run.
   * - DR-7
     - The plan's FFE formula needed the next word, and the main-cursor cycle
       was missing from the latency budget. An adapter following the formula
       would correlate against samples 7 positions off.
     - medium
     - y(j) = sum c(k) x(j - k) from the tail and the current word, regressor
       x(j - k), and one cycle added for the last m symbols of a word.
     - ``test_latency::test_latency_per_symbol`` at m = 0 and m = 7.
       ``test_random_ffe::test_random_ffe_dfe`` at m = 0 to 7. Adaptation
       from random sets at m = 0, 3 and 7 in DFE mode and m = 0 and 3 in MLSE
       mode (``test_adapt::test_adapt_converge_m0``,
       ``test_adapt::test_adapt_converge_m3``,
       ``test_adapt::test_adapt_converge_m7``,
       ``test_adapt::test_adapt_converge_mlse_m0`` and
       ``test_adapt::test_adapt_converge_mlse``), each MSE within the MMSE
       margin.
   * - DR-8
     - Sequence detector windows straddle words. Under a commit the model held
       one set per word while the hardware scored the tail with the next
       word's set.
     - medium
     - Every computation on a symbol uses the set of the symbol's own word,
       and FFE word w uses set w on the tail samples.
     - ``test_commit::test_commit_loopback``,
       ``test_commit::test_commit_back_to_back`` and
       ``test_mlse::test_mlse_commit_under_traffic``, bit-exact.
   * - DR-9
     - A snapshot taken after a fault began but before the detectors saw it
       became last-good, so every rollback restored the bad set and the lane
       looped forever.
     - high
     - Candidate promoted only after a clean period. Restore when signal
       detect returns, with loops held while waiting. Fallback to the committed
       set after repeated rollbacks. The run of rollbacks ends only after one
       clean period in tracking, so a fault that recurs soon after every
       recovery still ends in a fallback.
     - ``test_faults::test_fault_before_capture`` (a signal cut to a quarter
       from 8 cycles before a capture, in place of a forced tap divergence,
       and last-good keeps the earlier set).
       ``test_faults::test_recurring_fault_fallback`` (four restores, then
       the fallback, last-good equal to committed, and a plain restore again
       after a clean period in tracking). ``test_seq::test_seq_streak_fallback``
       (a settled run, then one loss more than ``MAX_ROLLBACK``, ending in the
       fallback). The fault campaign ``test_fault_campaign_a`` to
       ``test_fault_campaign_f``: twenty injections, one kept case and the
       offset runs, the forced tap divergence driven through the adaptation
       step request so that the guard sees it, every one recovered within the
       bound with no hang (Verification Plan, section Fault recovery tests).
   * - DR-10
     - Words left in the pipeline at reset release updated the DFE seed and
       the CDR accumulator, so the first words differed from the model. From X,
       unknowns entered the loops and never left.
     - medium
     - A valid bit travels with every word, and every loop state holds its
       reset value until its input word is valid.
     - ``test_reset::test_reset_mid_traffic``, bit-exact, and the unit tests'
       reset cases. ``make netlist-x``: the synthesized top level, started
       from X in Icarus, has every control output known from the first reset
       edge and no unknown host or DAC word in 60 cycles of traffic
       (Implementation document, section Netlist checks, with the revisions
       run).
   * - DR-11
     - A DFE to MLSE switch repeated 7 words and the reverse lost 7, with valid
       high, and a was stale after a switch from DFE mode.
     - medium
     - The mode travels with the set. Seam words are dropped with host valid
       low. h1 and a are both kept converged in both modes.
     - ``test_mlse::test_mlse_mode_switch`` (7 valid-low cycles, 1 or 13
       words dropped, none repeated) and the seam proof ``nt_dec_seam`` (order,
       no repeat and the path of every valid word for any sequence of modes,
       at 4 symbols). ``test_adapt::test_adapt_converge_mlse`` (MLSE mode)
       checks a and h1, the active and the inactive tap, against the first
       post-cursor of the live taps, and fails its check of a against the
       MMSE solution (listed as a known issue).
       ``test_adapt::test_adapt_converge_m3`` (DFE mode) judges the MSE and
       not the split, because c(m+1) and h1 share the first post-cursor at
       almost no MSE cost on the test channel.
   * - DR-12
     - The divergence guard flagged a tap held at its clamp, which defeated the
       maximum-DFE-tap case. At h1 = 511 the shifted threshold wrapped in 11
       bits.
     - medium
     - The guard uses level order, spacing and MSE. A clamped tap counts only
       with high MSE, and frozen taps are excluded. The doubled shifted
       thresholds saturate exactly and the error is formed at 12 bits.
     - ``test_max_tap::test_max_tap_loopback`` and
       ``test_max_tap::test_max_tap_random`` (precoding on and off),
       ``test_lbdfe::test_max_tap_r106`` and ``_r212``,
       ``test_adapt::test_adapt_max_tap_guard``
       (h1 = 511 frozen, clamp test armed by the MSE, no flag).
       ``test_adapt::test_adapt_guard_acquire`` shows that the guard, which is
       armed only by an MSE window at or below ``GUARD.MSE_LIMIT``, stays quiet
       while an acquiring lane is above the limit and fires on a signal cut to a
       quarter. ``test_seq::test_seq_guard_tests`` fires the level check and
       the clamp check one at a time with the sequencer running, and the
       fault campaign's forced tap divergence reaches the guard through the
       step request.
   * - DR-13
     - The required runs come to about 665,000 full-size cycles, 3.5 to 12
       minutes serially before the build, and mutants and coverage at full size
       add far more.
     - medium
     - Build once per configuration and run every test case as its own
       process, longest first, so the longest case and not the longest module
       sets the test time. Coverage is measured in the same run on coverage
       builds, and the mutants, formal, lint and elab run beside the tests.
     - Simulation speed and CI wall time recorded in the measured results of
       the Nitre-DSP README, step times
       in ``build/ci-times.txt`` of ``make ci``. The full-size top simulates
       well below the assumed speed (``make test`` log), which is a known
       issue.

The cases of the second reading are listed below.

.. list-table:: Second reading
   :header-rows: 1
   :widths: 5 32 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-14
     - Levels +/-100 and +/-300 give T3 = 200. With h1 = 150 after a +3 the
       feedback is 450. At y = 511 a serial DFE slices 61 and decides index 2,
       while a shifted threshold saturated to the FFE range (511) is met and
       decides index 3. A model that copies the saturation agrees with the
       hardware, so the tests pass.
     - high
     - The decision is defined on the serial DFE without saturation. The
       hardware compares 2y with doubled thresholds saturated to -1024 ..
       +1024, which is exact because 2y lies in -1024 .. +1022.
     - ``test_max_tap::test_max_tap_rails`` and ``test_lbdfe::test_rail_case_r106``
       and ``_r212``, against the serial DFE reference.
   * - DR-15
     - A rollback restored a last-good set captured before a host commit. The
       mode bit and c(m-1), which never adapts in tracking, went back to the
       old values for good, with no status.
     - high
     - A restore takes the mode, m, every frozen tap and c(m-1) from the
       committed bank. A commit also copies the committed bank to last-good and
       discards the candidate. A sequencer restart drops the pending candidate,
       so no set captured before it is promoted after it.
     - ``test_seq::test_seq_commit_rollback``,
       ``test_seq::test_seq_restart_stages`` (restart in every stage under
       traffic, no command, bank, slice or phase change after the first
       RESET cycle).
   * - DR-16
     - With a 1,024-cycle MSE window, a candidate captured 100 cycles after
       divergence began was promoted before the first fully bad window closed,
       and the good set was overwritten.
     - high
     - The clean period exceeds the worst-case detection time: two full
       windows of the slowest detector, the windows its hysteresis needs and
       the pipeline depth.
     - ``test_seq::test_seq_fault_in_clean_period`` (a fault that starts
       inside the clean period of a pending candidate and one that starts 8
       cycles before a capture, with every promotion and every last-good value
       checked against the capture and fault cycles).
       ``test_faults::test_fault_before_capture`` (a promotion read back
       over APB, then a signal loss inside the next candidate's clean period,
       and a second fault 8 cycles before a capture; last-good keeps the set
       from before each fault).
   * - DR-17
     - A stuck ADC slice lowered the all-slice mean magnitude, so every healthy
       slice kept stepping its gain down to its clamp, and the common gain
       could wander even without a fault.
     - medium
     - After every gain update the mean deviation of the 32 gains from 1.0 is
       removed from all of them.
     - ``test_slice::test_slice_stuck``.

Faults found by the tests after the review changed the design as listed below.

.. list-table:: Later findings
   :header-rows: 1
   :widths: 5 32 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-18
     - With 16-word adaptation windows a step landed up to 10 cycles after its
       window closed and reached the sums 17 cycles later, so each window held
       mostly words of the previous set. Every coefficient was stepped twice
       for one error, and at m = 3 the MSE settled 1.6 times above the margin
       over the double-precision MMSE solution.
     - high
     - Any step that changes a tap, h1, a or a level restarts the window, as
       a commit does, so every window holds only words of the set in force.
       VGA-only steps leave the window running.
     - ``test_adapt`` at m = 0, 3 and 7 and in MLSE mode, each MSE within the
       MMSE margin, and the model check ``test_adapt_loops`` against the MMSE
       margin.
   * - DR-19
     - The reset set matched the near-end loopback. On the reference 25 dB
       channel the outer levels were never decided and stayed at +/-504, and
       at m = 0 with c(0) = 1.0 the FFE needed taps beyond +/-511, so a lane
       never came up without a host commit.
     - high
     - The reset set is the long-reach preset, the rounded double-precision
       MMSE set of the 25 dB channel class. A host that uses the near-end
       loopback commits the loopback set first.
     - ``test_reset_preset`` (model) and ``test_apb::test_apb_reset_values``.
       The cold starts of ``test_cold_start`` at 0, +/-50 and +/-90 ppm come
       up within 20,000 cycles with no host commit and meet the host SER
       check.
   * - DR-20
     - A loop settled at a phase where the eye was closed looked locked. On a
       15 dB channel the sequencer reached tracking with 11,183 host symbol
       errors against 11 for the double-precision receiver, and with the
       channel's own set committed with 35 % of the symbols wrong or six
       slips, because the MSE gate and the lock detector could not see a
       closed eye.
     - high
     - The lock detector has an eye flag beside the loop flag (share of wide
       error samples per block, ``CDR_EYE``), and lock is both. The stages
       watch the loop flag, tracking needs full lock and a steady MSE, and in
       tracking a closed eye or a slip is a loss of lock.
     - ``test_cdr`` eye cases (unit), ``test_bringup_loss``,
       ``test_bringup_own`` and ``test_link_slip``: no link-up with wrong
       data in any case.
   * - DR-21
     - With the reset lock window and the fast profile, lock at 0 ppm was not
       reported within 12,000 cycles although the loop had settled, because
       the noise alone gave block balances of 7 to 12 against a limit of 8.
     - medium
     - ``CDR_LOCK0.BAL_LOCK`` resets to 16.
     - ``test_cold_start::test_cold_start_0ppm`` (lock within the budget) and
       the fault campaign modules, which keep the reset lock window.
   * - DR-22
     - On 20 dB channels the lane reached tracking while adaptation was still
       opening the eye, and made 2 and 9 host errors where the
       double-precision receiver made none.
     - medium
     - Tracking is entered only when the window MSE has fallen by less than
       an eighth from the window before.
     - ``test_bringup_loss::test_bringup_loss_20db_0ppm`` and
       ``test_bringup_loss::test_bringup_loss_20db_minus_90ppm``, no error.
   * - DR-23
     - With the fast profile the taps and the VGA code dithered in tracking,
       and the closed-loop host SER was 1.59 (DFE) and 1.27 (MLSE) times the
       double-precision model, and 1.34 to 1.46 times after the cold starts.
       Part of the excess came from the slice offsets, which walked on noise
       during acquisition because the noise of a slice mean over 2^10 words
       (about 0.45 LSB) is far above the offset dead zone of 1/8 LSB.
     - high
     - Tracking gear fields (``TRK_WIN``, ``TRK_DZ``, ``TRK_SLICE``) lengthen
       the windows and narrow the dead zone in tracking, and the fast
       profile's slice window is 2^14 words.
     - ``test_adapt_gear``, ``test_ser_closed`` and ``test_cold_start``. The
       DFE cases of ``test_ser_closed`` miss the 1.2 times figure for the
       reason of DR-44 and are listed as known failures.
   * - DR-24
     - With the main-cursor tap adapting, no coefficient held the gain, and
       c(m), the peak tap and the levels shrank together by about 8 % in
       100,000 cycles.
     - medium
     - While ``ADAPT_CTRL.MAIN_EN`` is set the outer level L(3) is held as the
       gain reference.
     - ``test_tracking::test_tracking_plus_90ppm``,
       ``test_adapt_gear::test_adapt_main_en_anchor`` and the model test
       ``test_adapt_loops``.
   * - DR-25
     - An APB access phase that met the start of a reset completed in the
       first reset cycle and its write was lost, and a read held across the
       reset left its data on ``o_prdata`` after it.
     - medium
     - ``o_pready``, ``o_tx_ready``, ``o_rx_valid``, ``o_link_up`` and
       ``o_irq`` are gated by the reset input. An access phase presented in
       reset is abandoned and ends with an error if it is still held after
       the reset, and the response outputs are zero until ready.
     - ``test_reset::test_reset_apb_in_flight``.
   * - DR-26
     - With the channel's own set committed on a 15 or 20 dB channel, the VGA
       loop drove the mean ADC magnitude to the reset target of 26 LSB, which
       suits only the long-reach class. At 15 dB it lowered the VGA code from
       32 to about 19, the set's levels sat 40 % above the signal, and lock
       was not held. At 20 dB acquisition slipped for two CDR timeouts.
     - high
     - The Bring-up section gives the host a write of ``ADAPT_CTRL.VGA_TARGET``
       for a set committed for another channel, equal to the channel's mean
       ADC magnitude at the set's VGA and CTLE codes.
     - ``test_bringup_own`` (all six cases).
   * - DR-27
     - The specification gave no bound for the fall of ``o_link_up`` after a
       slip or a closed eye in tracking, so a lane that stayed up on wrong data
       for thousands of cycles could not fail a test.
     - low
     - The Sequencer section bounds it at s + 2^(n+1) + 20 cycles from the
       first ADC word of the fault, n = ``CDR_LOCK1.WIN`` + 4.
     - ``test_link_slip`` (three cases, each within the bound).
   * - DR-28
     - The adaptation windows ran 283 cycles apart against 282 in the
       Adaptation Unit document, because the closed-sums strobe was registered
       twice before the first group visit, so the windows drifted one word
       each against their document.
     - low
     - The update engine visits the first group in the cycle in which the
       closed sums arrive, and the document gives the loop timing as numbers.
     - ``test_probe::test_probe_adapt_exact`` and
       ``test_probe::test_probe_adapt_frozen_levels`` against the
       cycle-level adaptation model.
   * - DR-29
     - The specification gave no cycle in which a SLICE write reaches the
       corrected samples, so host words were not compared with the model after
       the first slice write.
     - low
     - The Slice registers section gives it (the ADC word of the access-phase
       cycle), and the model applies SLICE writes and the slice adaptation.
     - ``test_slice_traffic::test_slice_traffic_frozen`` and
       ``test_slice_traffic::test_slice_traffic_adapting``.

The preset ladder was reviewed in the same way before its merge. The faults
found and their fixes are listed below.

.. list-table:: Preset ladder review
   :header-rows: 1
   :widths: 5 32 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-33
     - Only a CDR acquisition timeout counted as a try at a preset. A preset
       whose loop flag rose and which then failed in STAGE0, STAGE1 or in
       tracking before settling only rolled back, so the ladder moved on at
       the fallback after ``MAX_ROLLBACK`` + 1 rollbacks, about 104,600
       cycles on P0 with the fast-acquire reset values, against a stated
       12,290 per preset.
     - medium
     - Every rollback to CDR or STAGE0 decided while the search is active is
       a try, and the try that reaches ``SEARCH_TRIES`` loads the next preset
       in place of its restore. The bound per class is derived from the
       longest failed try, 34,818 cycles, and kept apart from the measured
       bring-up on the own set.
     - ``test_seqprog::test_stage_failure_steps`` and
       ``test_seqprog::test_track_failure_steps`` (a load every 388 and 270
       cycles as the rules give), the progress proof ``nt_seq_progress``
       (``a_try_restore_allowed``) and ``test_bringup_loss``.
   * - DR-34
     - With ``SEARCH_TRIES`` 1, a 25 dB lane whose first CDR acquisition
       times out is loaded with P1 and returns to P0 only after P1 and P2
       have failed, so it misses the 20,000 cycles that a retry on P0 met.
     - low
     - ``SEARCH_TRIES`` stays 1, because the 15 dB bound needs it, and the
       Bring-up section states that the 25 dB target holds for a lane whose
       first try at P0 succeeds. The fit check in CDR acquisition makes P1
       and P2 leave the 25 dB lane from VGA or CDR acquisition. A second try
       for a preset that passes the fit check would repeat a CDR timeout at
       +90 ppm and bring the 20 and 15 dB lanes to lock past 20,000 cycles.
     - ``test_bringup_retry::test_bringup_retry_25db_freq_step`` (a
       frequency step fails the first CDR acquisition on P0, the fit check
       rejects P1 and P2, and the lane is in VGA on P0 again by
       v0 + 59,398) and ``test_bringup_retry::test_bringup_retry_25db_stage_step``
       (the same after lock, the try lost in STAGE0).
   * - DR-35
     - The register document keyed ``INT_STATUS.COMMIT_DONE`` and the commit
       copy assertion to ``o_commit``, which a preset load also raises, while
       the interface said that a load never sets COMMIT_DONE.
     - low
     - A host commit applied is its own term, shown by ``nt_regs_bank`` on
       ``o_host_commit``. COMMIT_DONE, the copy assertion and the flag rules
       follow it, and ``o_commit`` is the live-bank load strobe.
     - The commit proof ``nt_commit`` (``a_load_not_commit``), the
       assertions ``a_commit_done`` and ``a_load_no_done`` in every top-level
       test, and the cover points of the preset search.
   * - DR-36
     - With ``MAX_ROLLBACK`` below ``SEARCH_TRIES`` - 1 the streak reached the
       fallback before the try count reached its limit, and the write to the
       try count in a try that was also a fallback with a load was not
       stated.
     - low
     - The clear of the load wins, and a preset gets
       min(max(``SEARCH_TRIES``, 1), ``MAX_ROLLBACK`` + 1) tries when no loss
       of signal falls between them.
     - ``test_seqprog::test_tries_per_preset`` (eight pairs of the two
       fields on a loop that never locks).

The cold starts of the preset ladder found the fault below after the review.

.. list-table:: Preset ladder, fault found by the tests
   :header-rows: 1
   :widths: 5 32 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-37
     - On the 15 dB testbench channel at 0 ppm the lane came up and settled
       on P0, whose VGA target of 26 lowered the VGA code from 32 to about
       19, and then lost lock at 64,786, 89,106 and 128,530 cycles, each time
       rolling back to P0. On the 20 dB channel at 0 ppm the lane stayed on
       P0 at VGA code 26 with 2 host symbol errors where the double-precision
       receiver made none.
     - high
     - Fit check while the search is active: a live VGA code more than 5
       codes below or 7 codes above the code of the committed bank, in VGA or
       CDR acquisition, is a try, so the preset is left before its stages,
       and one round of three such rejections in a row turns the check off
       until the search starts again. A window of 6 codes either side would
       keep P0 on the 20 dB lane at exactly 6 codes, and a check in VGA alone
       would let the VGA state end on the settled flag at +/-90 ppm before
       the code has left the window. The asymmetric window rejects P0 on the
       20 dB lane and still tiles the mean magnitudes of the three classes
       with no gap (Lane Interface Specification, section Fit check).
     - ``test_seqprog::test_fit_rejection_round``,
       ``test_seqprog::test_fit_window_edge`` (both edges),
       ``test_seqprog::test_fit_rejection_in_cdr``,
       ``test_seqprog::test_fit_two_tries``,
       ``test_seqprog::test_fit_count_cleared``,
       ``test_seqprog::test_fit_off_with_host_set``, the progress proof
       ``nt_seq_progress`` (``a_fit_allowed``, ``a_fits_match``),
       ``test_bringup_ladder::test_ladder_fit_rejection_15db`` against the
       closed lane model, and the cold starts of ``test_bringup_ladder``:
       every class comes up on its own preset with one link-up and no wrong
       host word, and ``test_bringup_ladder_20db_0ppm_long`` runs 87,040
       cycles on P1 with no host error.

The pipelined gain re-centering of ``nt_rxfe`` was reviewed in the same way.
The fault found is listed below.

.. list-table:: Slice gain pipeline review
   :header-rows: 1
   :widths: 5 32 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-38
     - With the mean gain deviation registered in the cycle after the gain
       steps and applied in the cycle after that, a window with a mean
       deviation of one code re-centered one cycle later than the model and
       the test plan gave, so the word presented in that cycle and a SLICE
       read of the gains differed by one code, and a gain written in the
       mean cycle read back one code apart.
     - low
     - The Receive Front End document gives the two-cycle rule (the mean
       taken from the gains held in the mean cycle, a gain written in that
       cycle moved by it from its written value), and the slice model and the
       test plan follow it.
     - ``test_slice_recenter`` (host writes, restores, fallbacks, captures,
       freezes and a stuck slice in every cycle from the step to the
       re-centering), ``test_slice_traffic`` and the model test
       ``test_ref_slice``; ``make synth UNIT=nt_rxfe`` for the path.

The asymmetric fit window and the fit check in CDR acquisition were reviewed
against the specification, the model and the tests before release. The fault
found in the RTL is listed below. The other findings were wording and number
slips in the documents, fixed with them.

.. list-table:: Fit check review
   :header-rows: 1
   :widths: 5 32 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-39
     - A window above ``GUARD.MSE_LIMIT`` that ended in the cycle that
       entered STAGE0, STAGE1 or TRACK still raised the MSE fault in the next
       cycle, where the unit document and the model drop that window. In
       TRACK the clean-period count then restarted once more, so settling,
       a promote or a discard could come one cycle later than the model.
     - low
     - The MSE fault register is cleared together with the MSE flag at the
       end of every cycle that enters, retries or restores into STAGE0,
       STAGE1 or TRACK.
     - ``test_seqprog::test_random_against_model`` and
       ``test_seqprog::test_random_against_model_fast`` (random loop status
       and MSE windows around the limit, half of them in cycles of a state
       change or command, every output compared with the sequencer model in
       every cycle, 150,000 cycles each; both fail when the model keeps the
       fault), the progress proof
       ``nt_seq_progress`` and ``test_seq``.

A probe of bank requests inside a visit round of the adaptation engine found
the gap below before release.

.. list-table:: Visit round probe
   :header-rows: 1
   :widths: 5 32 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-40
     - The Adaptation Unit document did not say what happens to the groups
       of a round not yet visited when a commit, restore or fallback lands.
       The design ends the round, and the closed lane model went on stepping
       the new live bank with sums formed on the old one, so a request at
       the visit of groups 0 to 6 left the two one LSB apart in the
       coefficients of the groups left.
     - low
     - The Update engine section gives the rule of the design: a bank request
       ends the round in progress, the groups not yet visited are not
       stepped and the VGA settled flag waits for the next visit of the VGA
       code. The model follows it.
     - ``test_visit_round::test_visit_round_manual`` (each request at every
       cycle from the close to the cycle after the round) and
       ``test_visit_round::test_visit_round_sequencer`` (each request in
       rounds of STAGE0, STAGE1 and TRACK), every cycle against the closed
       lane model, and the model tests of ``test_ref_closed``.

The two-tap DFE changed the architecture, so its plan was reviewed in the
same way before design work, and the specification was read again by a
reviewer with only the requirements, the plan and the specification. The
faults found and their fixes are listed below.

.. list-table:: Two-tap DFE review
   :header-rows: 1
   :widths: 5 32 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-30
     - A lane tracking in DFE mode with h2 = 20, the FFE post-cursor c(m+2)
       having left the second post-cursor to h2, is switched to MLSE mode by
       a commit of its live set. Neither the one-tap tentative DFE nor the
       1+aD trellis removes h2 s(d(n-2)), so about half the error samples
       pass the eye threshold, lock is lost and the rollback restores the
       same taps. A cold start in MLSE mode from a preset solved with two DFE
       taps fails the same way.
     - high
     - The reset set and the presets are solved with h2 = 0 and suit both
       modes. A set in MLSE mode with h2 not zero is loaded in DFE mode with
       the MLSE mode pending, h2 steps one LSB toward zero at each of its
       visits while c(m+2) takes the post-cursor over, and the step that
       reaches zero makes the switch, which is then the seamless switch of a
       set with h2 = 0 (Lane Interface Specification, section Detector mode
       change). The plan's fix, a link drop and a STAGE1 re-run in MLSE
       mode, does not converge (DR-41).
     - ``test_mode_switch`` (switches in both directions with h2 zero and not
       zero on the echo channel, with the sequencer running),
       ``test_h2_drain`` (six cases), ``test_mlse::test_mlse_mode_switch_h2``,
       ``test_probe::test_probe_adapt_h2_drain`` and
       ``test_cold_start`` in MLSE mode from the reset set.
   * - DR-31
     - h1 = 511 and h2 = 200, both legal and frozen, give F(3, 3) = 2,133,
       past a 12-bit F. Saturated, the error of y = 200 at d = 0 is -1,617
       instead of -1,703. Wrapped, every threshold saturates low and the
       decision is 3 instead of 0.
     - medium
     - F is formed at 13 bits and never saturated, and only the thresholds
       saturate. The error is formed exactly (-4,095 to +4,095) before its
       12-bit saturation, in ``nt_lbdfe`` and for the inactive-mode error in
       ``nt_adapt``.
     - ``test_lbdfe::test_feedback_past_12_bits_r106`` and ``_r212``,
       ``test_max_tap::test_max_tap_wide_feedback`` (four commits whose first
       symbol meets F past 12 bits), the h2 cases of ``test_max_tap`` with
       precoding on and off and no rollback, and the proof ``nt_lbdfe_eq``.
   * - DR-32
     - If the 16-state select cell took its allowed extra stage, the
       adaptation's error delay and settle count, the seam length and the
       lock and pipeline-depth bounds of the specification, all typed in,
       would be one cycle off, and the settle count would admit one word of
       the old set after every step.
     - low
     - The depths are constants of ``nt_pkg`` and every such number is
       derived from them (``ERR_DELAY``, ``SETTLE``, the seam length of
       ``nt_dec``, the detection depth of ``nt_seq``, checked at elaboration
       against ``PIPE_DEPTH``, and the model's depths). ``nt_lbdfe`` checks
       its stage count against ``DFE_LATENCY`` at elaboration. The select
       cell met the clock at four stages, so the depths are unchanged.
     - ``test_probe`` (cycle-exact adaptation probes), the seam cases of
       ``test_mlse`` and ``test_mode_switch``, ``test_latency``, and lints
       of ``nt_adapt`` and ``nt_seq`` with ``DFE_LATENCY`` raised to 5, which
       give an error delay of 12, a settle count of 18 and a seam length of
       5.
   * - DR-41
     - The plan's STAGE1 re-run after a DFE to MLSE commit with h2 not zero
       does not converge. On the reference channel with the normal profile,
       a lane with h2 = 22 committed in MLSE mode reaches an MSE of 636 at
       the STAGE1 timeout (32,768 cycles) with the eye share above its lock
       threshold in every window, so lock never returns. The timeout
       restores the committed set, which the commit also copied to
       last-good, and after ``MAX_ROLLBACK`` restores the fallback loads it
       again, so the lane never links up. The fast-acquire profile fails the
       same way on the echo channel (h2 = 40).
     - high
     - The drain of DR-30 replaces the re-run. The lane stays in DFE mode,
       where the set works, until h2 has moved to the FFE.
     - ``test_mode_switch::test_mode_switch_h2_drain`` (link held, no wrong
       host word) and the drain cases listed under DR-30.
   * - DR-42
     - A reacquire rule keyed to a DFE to MLSE change of the live mode misses
       a commit of an MLSE set with h2 not zero while the lane is already in
       MLSE mode (a shadow bank left holding a DFE-adapted set), which puts
       that set in force with the link up until loss of lock, about 518
       cycles at the reset lock window.
     - medium
     - The drain acts on every load of an MLSE set with h2 not zero, whatever
       the mode before it (commit, restore and fallback). A host that clears
       h2 of a DFE-adapted set before committing it in MLSE mode commits a
       set whose FFE does not suit MLSE mode, which the specification does
       not guard against, and the lane recovers from it as from any set that
       does not fit.
     - ``test_h2_drain`` (restore and fallback during the drain) and
       ``test_mode_switch::test_mode_switch_h2_drain`` (MLSE to DFE with h2
       not zero).

The rule that shares the post-cursors between the FFE and the DFE taps in DFE
mode changed how the loops adapt, so its specification was read by two
reviewers with only the requirements and the specification, first in an
earlier form in which the FFE taps only gave way to their DFE partners and
then in its final form. A verification finding from the loop model is
included. The faults and their fixes are listed below.

.. list-table:: DFE span review
   :header-rows: 1
   :widths: 5 32 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-43
     - On the 25 dB line in tracking, a residual of 0.29 LSB of the first
       post-cursor already passes the dead zone of h1, while one LSB of h1
       moves the residual by a full LSB. h1 steps up on one window and back
       on the next, on every tracking window, and each reversal moves the
       zero of the clock recovery vote. The same holds for h2, and a rule that
       only keeps the FFE taps from stepping with their partners leaves it.
     - high
     - Reversal part of the DFE span rule. While the link is up, a
       coefficient reverses its last step only when its sum exceeds four
       times the bound, and the dead zone of the tracking gear is
       ``DEAD_ZONE``. The directions are cleared on every bank request and
       whenever the link is down. A direction left from an old step holds
       its coefficient only inside four times the bound (listed as a
       weakness in the known issues).
     - ``test_tracking`` (15 dB on P2 at 0 ppm, 25 dB at +90 and -90 ppm,
       150,000 cycles, step reversals of h1, h2 and their FFE partners in the
       results), the assertion ``a_span_reversal`` and the model tests of
       ``test_adapt_loops`` and ``test_ref_closed``.
   * - DR-44
     - From the reset set, whose FFE cancels the second post-cursor, the sum
       of h2 stays inside its dead zone, so the loops never leave the one-tap
       split (218 errors against 96 of the two-tap receiver). A rule that only
       withholds FFE steps creates no drive.
     - high
     - Transfer part. T = c(m + 3) steps toward zero unless its sum pulls it
       outward by more than twice the bound, so h2 takes the second
       post-cursor over. One LSB per window is still too slow to reach the
       two-tap split before the SER count of the cold start, so the 1.2 times
       figure is missed (known issues).
     - ``test_ser_closed`` DFE cases at 0, +90 and -90 ppm (listed as known
       failures with their figures), the assertion ``a_span_transfer`` and
       the model tests.
   * - DR-45
     - c(m + 2) paired with both h1 and h2 is held in both directions on
       every window on which h1 and h2 step in opposite senses. T at zero
       stepped by the plain bound goes to -1 on a sum in [-2D, -D) and the
       transfer brings it back on the next window.
     - medium
     - Each span tap has one partner (c(m + 2) with h1, T with h2). T at zero
       steps only beyond four times the bound.
     - Model tests of the pair and of T at zero at exactly 4D, and
       ``a_span_pair`` and ``a_span_transfer``.
   * - DR-46
     - With h2 free from reset, a set promoted in MLSE mode carries h2 not
       zero, so a restore loads it in DFE mode with the switch pending, and
       a lane that came up alone and whose live set is committed in MLSE mode
       drains h2 while the FFE takes the second post-cursor back. h2 drains at
       one LSB per window, and T = c(m + 3), which the transfer had moved
       toward zero, needs about three of its LSB for each. After the switch
       the FFE still lacks part of the second post-cursor: the MLSE SER after
       a cold start and a switch rose to 1.50 times the model, and on the echo
       channel a switch back to DFE mode with h2 = 5 lost the link.
     - medium
     - The drain waits for T. h2 does not step on a window on which T is
       allowed and due. A drain that waited on every such window would never
       end on the echo channel, where T steps on every window, so h2 never
       waits twice in a row and a drain of n LSB takes between n and 2n
       windows.
     - ``test_h2_drain::test_drain_paced``,
       ``test_ser_closed::test_ser_closed_mlse``, the assertions
       ``a_drain_paced`` and ``a_drain_wait_once`` and the model tests. On the
       echo channel
       ``test_mode_switch::test_mode_switch_h2_drain`` and ``_h2_frozen``
       still lose the link during the drain and are listed as known failures.
   * - DR-47
     - The rule was defined as active in a visit cycle, so the directions,
       cleared in every cycle in which it is not active, would be cleared
       between rounds, and the text also paired the wrong FFE taps with h1
       and h2 in two places and left the tracking dead zone without its
       exception. A partner's due is judged at the visit of the FFE tap with
       the gear in force then.
     - low
     - The rule is active per cycle, the pairings and the dead zone are
       stated once, and the due of a partner at the span tap's own visit is
       stated as the rule.
     - The assertions ``a_span_cleared`` and ``a_span_pair`` and the model
       tests that compare the two models over random windows.
   * - DR-48
     - With ``ADAPT_FREEZE.H2`` set, the transfer still drives T toward zero
       and nothing takes the second post-cursor over.
     - medium
     - The transfer acts only while h2 may step in the visit cycle.
     - Model tests with h2 frozen and in stage 0, and ``a_span_transfer``.
   * - DR-49
     - Manual adaptation runs stage 2 from its first window. With the
       reversal part acting there, a coefficient that overshoots on its way
       from a random set is held, and the set climbs away from the optimum
       (``test_adapt_converge_m7`` reached an MSE of 172 against a limit of
       154.2). The span taps and partners also assume the alignment of the
       presets, in which the largest tap is c(m + 1).
     - high
     - The pair and reversal parts and the tracking dead zone act only while
       the link is up, once the sequencer has converged the lane. Manual
       adaptation keeps the plain tracking gear and the transfer. The
       alignment is stated, and on a set whose largest tap is c(m) the rule
       only slows the second and third post-cursor taps.
     - ``test_adapt`` at m = 0, 3 and 7 and in MLSE mode and
       ``test_adapt_gear::test_adapt_main_en_anchor``.

The 212.5 Gb/s mode changed the architecture, so its plan was reviewed in the
same way before design work. The faults found and their fixes are listed
below. The covering tests and runs that do not exist yet are marked as
planned.

.. list-table:: 212.5 Gb/s mode review
   :header-rows: 1
   :widths: 5 32 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-50
     - A rate change loaded only the live bank. After a change to R212 the
       committed and last-good banks still held the R106 reset set, so a
       restore before the first promotion, a restore of the frozen fields and
       c(m - 1), or a fallback after repeated rollbacks put a 53 GBd set in
       force at 106 GBd. With the preset search over, no R212 preset came
       back until the next reset.
     - high
     - A rate change is a lane restart. From the change on, the lane is as
       after a reset in the new rate, with the configuration registers and
       the shadow bank kept. The committed, live and last-good banks load the
       new rate's reset set, the candidate is discarded, the preset search
       restarts, and the slice and integrator copies reset. The load is the
       top row of the bank arbitration, above restore, fallback, preset load,
       commit and step. A commit during the change is held, and a status bit
       shows the change.
     - ``test_rate`` (changes in both directions under traffic, a commit in
       every cycle of a change, a reset in every cycle of a change, restore,
       fallback and preset load forced in every cycle, every host word taken
       leaving the DAC once in its own rate), ``test_rate_faults`` (a stuck
       slice and a diverged tap after a change forcing restores and a
       fallback, the old rate's set never in force again), the proofs
       ``nt_rate_seam`` and ``nt_commit``, and the cover points of the
       change and its meetings.
   * - DR-51
     - The VGA term is counted once per word. With dead zones kept per
       symbol, the largest R212 VGA sum equals the threshold and a step needs
       more, so the VGA never steps in R212, and the preset fit check, which
       relies on the VGA moving, never rejects a preset.
     - medium
     - Every sum whose term is counted per word is scaled with the active
       symbol count, so every loop and dead zone steps in both rates.
     - The closed lane model's R212 cold starts on the three classes and its
       fit-window checks (which show the R212 fit check weak, listed in the
       known issues). Planned: the same cold start and the preset ladder in
       R212 on the top level.
   * - DR-52
     - The pre-cell of the DFE grows with the word. With the grouping rule of
       the one-rate design, 40 segments put 13 chained 16:1 muxes (about
       4.4 ns) in the seed stage against 3.01 ns.
     - medium
     - The groups are re-cut to at most seven segments (about 2.5 ns), and
       the decision stage's group chain grows to about six muxes.
     - Full-size synthesis of the 320-symbol ``nt_lbdfe`` at the slow corner,
       split into its modules (Implementation document, section Two-rate
       forms), and
       ``test_rate_figures::test_rate_latency_r106`` and ``_r212``.
   * - DR-53
     - A PHY interpolator built at 64 steps per UI in either rate caps R212
       tracking at 48.8 ppm, and 200 ppm would need 4.10 steps per cycle,
       past the frequency integrator.
     - medium
     - The interpolator step is a fixed time, 1/64 of the 53.125 GBd UI, so
       32 steps per UI in R212 and 97.7 ppm at one step per cycle in both
       rates. The Lane Interface Specification states it as a requirement on
       the PHY, to be confirmed by the customer.
     - The acquisition model in R212 at 0 and +/-90 ppm with 32 steps per
       UI (Channel and Receiver Models document). Planned: cold start and
       tracking in R212 on the top level and the CDR sweep in R212.
   * - DR-54
     - No layout form of ``nt_mlse`` with both rates legal fits under 40,000
       cells, because a word of two 16-symbol blocks is 32 symbols, about
       192,000 cells.
     - low
     - The layout form of ``nt_mlse`` uses smaller blocks or is laid out by
       sub-module with the tail rate mux, and the README says which.
     - ``make pnr`` of ``nt_mlse`` at 4 symbols in blocks of 2, clean at
       both corners (Implementation document).

The tests and the model study of the two-rate block found two more faults,
listed below.

.. list-table:: Two-rate block, faults found by the tests and the model
   :header-rows: 1
   :widths: 5 32 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-55
     - A block reset of one cycle while R212 was in force: the rate register
       still showed R212 in that cycle, so ``nt_adapt`` loaded the R212 reset
       set into the live, candidate and last-good banks while the committed
       bank took the R106 set, and the host words that followed were wrong.
     - high
     - Every unit sees R106 while ``i_rst_n`` is low (``nt_top``), so every
       bank takes the reset set of the rate in force after the reset.
     - ``test_rate::test_rate_commit_each_cycle`` and
       ``test_rate::test_rate_reset_mid_change`` (resets of one to four
       cycles), and the assertion ``a_lastgood_committed``.
   * - DR-56
     - With the lock detector's balance thresholds doubled in R212, the R212
       lane never locked on the 15 dB class and on the 20 dB class for two of
       three seeds: with one PI step 1/32 UI, the balance of a locked loop is
       about four times its R106 value.
     - high
     - The R212 balance thresholds are four times ``BAL_LOCK`` and
       ``BAL_UNLOCK``. The lock margin on the 15 dB class stays thin, and a
       slip in R212 takes the lock away through the eye and movement tests
       (known issues).
     - The closed lane model's R212 cold starts on the three classes and the
       ``nt_cdr`` unit test in R212.
