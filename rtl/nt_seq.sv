// =============================================================================
// nt_seq.sv : start-up and recovery sequencer
// =============================================================================

module nt_seq
  import nt_pkg::*;
  import nt_regs_pkg::SEQ_STATE_W;
  import nt_regs_pkg::SEQ_COUNT_W;
  import nt_regs_pkg::MSE_W;
  import nt_regs_pkg::SEARCH_TRIES_W;
  import nt_preset_pkg::N_PRESETS;
  import nt_preset_pkg::PRESET_FIT_BELOW;
  import nt_preset_pkg::PRESET_FIT_ABOVE;
#(
    parameter int STAGE_WINDOWS = 8,
    parameter int PIPE_DEPTH    = 32,
    parameter int DRAIN_CYCLES  = 16
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  rate_e                          i_rate,
    input  logic                           i_enable,
    input  logic                           i_restart,
    input  logic                           i_clear,
    input  profile_t                       i_profile,
    input  logic      [               3:0] i_max_rollback,
    input  logic                           i_search_en,
    input  logic      [SEARCH_TRIES_W-1:0] i_search_tries,
    input  logic                           i_preset,
    input  logic      [         VGA_W-1:0] i_vga_code,
    input  logic      [         VGA_W-1:0] i_committed_vga,
    input  logic                           i_manual_cdr_en,
    input  logic                           i_manual_track,
    input  logic                           i_manual_adapt,
    input  logic                           i_manual_slice,
    input  logic                           i_sig_det,
    input  logic                           i_loop_lock,
    input  logic                           i_cdr_lock,
    input  logic                           i_diverged,
    input  logic                           i_vga_settled,
    input  logic      [         MSE_W-1:0] i_mse,
    input  logic                           i_mse_valid,
    input  logic      [         MSE_W-1:0] i_mse_limit,
    input  logic      [               3:0] i_mse_win,
    input  logic      [               3:0] i_lock_win,
    input  logic      [               3:0] i_sd_win,
    output logic                           o_cdr_en,
    output logic                           o_cdr_track,
    output logic                           o_hold,
    output logic                           o_adapt_en,
    output logic      [               1:0] o_adapt_stage,
    output logic                           o_vga_en,
    output logic                           o_slice_adapt_en,
    output snap_cmd_t                      o_snap,
    output logic                           o_preset_load,
    output logic                           o_search,
    output logic                           o_link_up,
    output logic      [   SEQ_STATE_W-1:0] o_state,
    output logic      [   SEQ_COUNT_W-1:0] o_rollbacks,
    output logic      [   SEQ_COUNT_W-1:0] o_fallbacks,
    output logic      [   SEQ_COUNT_W-1:0] o_timeouts,
    output logic                           o_timeout_event,
    output logic                           o_link_event
);

  // ===========================================================================
  // States, widths and limits
  // ===========================================================================
  typedef enum logic [SEQ_STATE_W-1:0] {
    ST_IDLE   = 4'd0,
    ST_RESET  = 4'd1,
    ST_SIGDET = 4'd2,
    ST_VGA    = 4'd3,
    ST_CDR    = 4'd4,
    ST_STAGE0 = 4'd5,
    ST_STAGE1 = 4'd6,
    ST_TRACK  = 4'd7,
    ST_LOS    = 4'd8
  } state_e;

  localparam int FIELD_W = 8;
  localparam int UNIT_SHIFT = 8;  // timeouts, interval and clean in 256 cycles
  localparam int WIN_BASE = 4;  // window 2^(field + 4) cycles
  localparam int WIN_FIELD_W = 4;
  localparam int WIN_EXP_W = WIN_FIELD_W + 1;
  localparam int WIN_EXP_MAX = (1 << WIN_FIELD_W) - 1 + WIN_BASE;
  localparam int STAGE_COUNT_W = $clog2(STAGE_WINDOWS + 1);
  localparam int TIMER_W = WIN_EXP_MAX + STAGE_COUNT_W + 1;
  localparam int SPAN_W = FIELD_W + UNIT_SHIFT;
  localparam int CLEAN_W = WIN_EXP_MAX + 2;
  localparam int STREAK_W = 4;
  localparam int ARM_COUNT = 2;
  localparam int ARM_W = 2;
  localparam int SETTLE_W = $clog2(PIPE_DEPTH + 1);

  localparam logic [1:0] STAGE_LEVELS = 2'd0;
  localparam logic [1:0] STAGE_ALL = 2'd1;
  localparam logic [1:0] STAGE_TRACK = 2'd2;

  localparam logic [TIMER_W-1:0] TIMER_MAX = '1;
  localparam logic [SPAN_W-1:0] SPAN_MAX = '1;
  localparam logic [CLEAN_W-1:0] CLEAN_MAX = '1;
  localparam logic [STREAK_W-1:0] STREAK_MAX = '1;
  localparam logic [SEQ_COUNT_W-1:0] COUNT_MAX = '1;

  // ===========================================================================
  // Detection depth
  // ===========================================================================
  // Cycles from an ADC word to the last health flag that the word can change.
  // The error samples of the last m symbols of a word leave the DFE one cycle
  // later than the rest, because those symbols are equalized in the next FFE
  // word. PIPE_DEPTH is the allowance for this depth in the clean period and
  // the guard arming, so it must cover it.
  localparam int ERR_DEPTH = RXFE_LATENCY + FFE_LATENCY + 1 + DFE_ERR_LATENCY;
  localparam int LOCK_FLAG_DELAY = 5;  // CDR update stage 2, window judgement 3
  localparam int GUARD_FLAG_DELAY = 6;  // MSE result 5, divergence flag 1
  localparam int FLAG_DELAY = (LOCK_FLAG_DELAY > GUARD_FLAG_DELAY) ? LOCK_FLAG_DELAY
                                                                     : GUARD_FLAG_DELAY;
  localparam int HEALTH_DEPTH = ERR_DEPTH + FLAG_DELAY;

  if (PIPE_DEPTH < HEALTH_DEPTH) begin : g_pipe_depth_short
    $fatal(1, "PIPE_DEPTH %0d is below the detection depth %0d", PIPE_DEPTH, HEALTH_DEPTH);
  end

  state_e                   state_r;
  state_e                   state_nxt;

  // ===========================================================================
  // Profile limits
  // ===========================================================================
  // The limits depend on registers only, so they are registered once and the
  // state logic never sees the shifters or the window maximum.
  logic   [WIN_FIELD_W-1:0] win_slowest;
  logic   [  WIN_EXP_W-1:0] adapt_exp;
  logic   [  WIN_EXP_W-1:0] bound_exp;
  logic   [    CLEAN_W-1:0] bound_nxt;
  logic   [    CLEAN_W-1:0] clean_floor;
  logic   [    TIMER_W-1:0] dwell_nxt;
  logic   [    TIMER_W-1:0] stall_nxt;
  logic   [    TIMER_W-1:0] half_timeout;

  logic   [    CLEAN_W-1:0] bound_r;
  logic   [    CLEAN_W-1:0] period_r;
  logic   [    TIMER_W-1:0] dwell_r;
  logic   [    TIMER_W-1:0] stall_limit_r;

  always_comb begin
    win_slowest = i_mse_win;
    if (i_lock_win > win_slowest) win_slowest = i_lock_win;
    if (i_sd_win > win_slowest) win_slowest = i_sd_win;
  end

  // Two full windows of the slowest detector plus the pipeline
  assign bound_exp   = WIN_EXP_W'(win_slowest) + WIN_EXP_W'(WIN_BASE + 1);
  assign bound_nxt   = (CLEAN_W'(1) << bound_exp) + CLEAN_W'(PIPE_DEPTH);
  assign clean_floor = CLEAN_W'({i_profile.snap_clean, UNIT_SHIFT'(0)});

  assign adapt_exp   = WIN_EXP_W'(i_profile.adapt_win) + WIN_EXP_W'(WIN_BASE);
  assign dwell_nxt   = TIMER_W'(STAGE_WINDOWS) << adapt_exp;

  // Stall limit, the larger of twice the dwell and half the stage timeout
  assign half_timeout = TIMER_W'({i_profile.to_adapt, (UNIT_SHIFT - 1)'(0)});
  assign stall_nxt    = (dwell_nxt << 1) > half_timeout ? dwell_nxt << 1 : half_timeout;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_r       <= '0;
      period_r      <= CLEAN_MAX;
      dwell_r       <= TIMER_MAX;
      stall_limit_r <= TIMER_MAX;
    end else begin
      bound_r       <= bound_nxt;
      period_r      <= (bound_r > clean_floor) ? bound_r : clean_floor;
      dwell_r       <= dwell_nxt;
      stall_limit_r <= stall_nxt;
    end
  end

  // ===========================================================================
  // MSE health
  // ===========================================================================
  // The MSE is steady when a window has fallen by less than an eighth from
  // the window before it in the same state.
  localparam int STEADY_SHIFT = 3;

  logic             mse_ok_r;
  logic             mse_high_r;
  logic             mse_seen_r;
  logic             mse_steady_r;
  logic [MSE_W-1:0] mse_last_r;
  logic             clear_mse;
  logic             steady;

  assign steady = mse_seen_r && i_mse >= mse_last_r - (mse_last_r >> STEADY_SHIFT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mse_ok_r     <= 1'b0;
      mse_high_r   <= 1'b0;
      mse_seen_r   <= 1'b0;
      mse_steady_r <= 1'b0;
      mse_last_r   <= '0;
    end else begin
      mse_high_r <= i_mse_valid && (i_mse > i_mse_limit) && !clear_mse;
      if (clear_mse) begin
        mse_ok_r     <= 1'b0;
        mse_seen_r   <= 1'b0;
        mse_steady_r <= 1'b0;
      end else if (i_mse_valid) begin
        mse_ok_r     <= i_mse <= i_mse_limit;
        mse_seen_r   <= 1'b1;
        mse_steady_r <= steady;
        mse_last_r   <= i_mse;
      end
    end
  end

  // ===========================================================================
  // Divergence arming
  // ===========================================================================
  // The guard flag can still describe the bank from before a restore, so it
  // is ignored until two MSE windows have closed after the restored words
  // reached the monitor. A stage cannot finish before then either, so a
  // lasting divergence ends in a fallback rather than a brief link-up.
  logic                disarm;
  logic [SETTLE_W-1:0] settle_r;
  logic [   ARM_W-1:0] windows_r;
  logic                armed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || disarm) begin
      settle_r  <= '0;
      windows_r <= '0;
    end else if (settle_r != SETTLE_W'(PIPE_DEPTH)) begin
      settle_r <= settle_r + 1'b1;
    end else if (i_mse_valid && windows_r != ARM_W'(ARM_COUNT)) begin
      windows_r <= windows_r + 1'b1;
    end
  end

  assign armed = windows_r == ARM_W'(ARM_COUNT);

  // ===========================================================================
  // State timer and timeouts
  // ===========================================================================
  // The timer holds the number of cycles spent in the state including the
  // current one, so a state times out after exactly its limit. STAGE0 does
  // not wait for the MSE or the eye, because only STAGE1 adapts the FFE and
  // an unequalized channel can stay above the limit until then.
  logic [TIMER_W-1:0] timer_r;
  logic [FIELD_W-1:0] timeout_field;
  logic [TIMER_W-1:0] timeout_limit;
  logic               time_up;
  logic               drained;
  logic               link_gate;
  logic               stage_done;
  logic               stall;
  logic               restart_timer;

  always_comb begin
    case (state_r)
      ST_SIGDET, ST_LOS:    timeout_field = i_profile.to_sd;
      ST_VGA:               timeout_field = i_profile.to_vga;
      ST_CDR:               timeout_field = i_profile.to_cdr;
      ST_STAGE0, ST_STAGE1: timeout_field = i_profile.to_adapt;
      default:              timeout_field = '1;
    endcase
  end

  assign timeout_limit = TIMER_W'({timeout_field, UNIT_SHIFT'(0)});
  assign time_up       = timer_r >= timeout_limit;
  assign drained       = timer_r >= TIMER_W'(DRAIN_CYCLES);
  assign link_gate     = (mse_ok_r && mse_steady_r && i_cdr_lock) || state_r == ST_STAGE0;
  assign stage_done    = timer_r >= dwell_r && link_gate && armed && !i_diverged;

  // A closed eye at the stall limit, with an MSE that no longer falls by an
  // eighth per window, is not being opened by the adaptation in time, so
  // STAGE1 ends as at its timeout rather than waiting for it.
  always_comb begin
    stall = state_r == ST_STAGE1 && timer_r >= stall_limit_r && armed && mse_steady_r
        && !i_cdr_lock;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart_timer) begin
      timer_r <= TIMER_W'(1);
    end else if (timer_r != TIMER_MAX) begin
      timer_r <= timer_r + 1'b1;
    end
  end

  // ===========================================================================
  // Candidate timers
  // ===========================================================================
  logic               pending_r;
  logic [ SPAN_W-1:0] since_r;
  logic [CLEAN_W-1:0] clean_r;
  logic [ SPAN_W-1:0] interval_limit;
  logic               interval_due;
  logic               clean_due;

  assign interval_limit = {i_profile.snap_interval, UNIT_SHIFT'(0)};
  assign interval_due   = since_r >= interval_limit;
  assign clean_due      = clean_r >= period_r;

  // ===========================================================================
  // Preset search
  // ===========================================================================
  // The search runs until the lane first settles in TRACK after a reset,
  // restart or enable. The try count stops at 2, because with at most three
  // tries the third always loads the next preset and clears it.
  localparam int TRIES_W = SEARCH_TRIES_W + 1;

  logic                      found_r;
  logic [SEARCH_TRIES_W-1:0] tries_r;
  logic [       TRIES_W-1:0] tries_limit;
  logic                      searching;
  logic                      last_try;

  assign searching   = state_r != ST_IDLE && i_search_en && i_preset && !found_r;
  assign tries_limit = (i_search_tries == '0) ? TRIES_W'(1) : TRIES_W'(i_search_tries);
  assign last_try    = TRIES_W'(tries_r) + 1'b1 >= tries_limit;

  // Fit check
  localparam int FIT_COUNT_W = $clog2(N_PRESETS + 1);
  localparam logic [FIT_COUNT_W-1:0] FIT_ROUND = FIT_COUNT_W'(N_PRESETS);

  // Fit window of the rate's ladder
  logic [VGA_W-1:0] fit_below;
  logic [VGA_W-1:0] fit_above;

  assign fit_below = i_rate == RATE_R212 ? VGA_W'(PRESET_FIT_BELOW[RATE_R212]) :
      VGA_W'(PRESET_FIT_BELOW[RATE_R106]);
  assign fit_above = i_rate == RATE_R212 ? VGA_W'(PRESET_FIT_ABOVE[RATE_R212]) :
      VGA_W'(PRESET_FIT_ABOVE[RATE_R106]);

  logic [FIT_COUNT_W-1:0] fit_count_r;
  logic                   fit_on;
  logic                   vga_low;
  logic                   vga_high;
  logic                   misfit;

  assign fit_on   = searching && fit_count_r != FIT_ROUND;
  assign vga_low  = i_vga_code < i_committed_vga && i_committed_vga - i_vga_code > fit_below;
  assign vga_high = i_vga_code > i_committed_vga && i_vga_code - i_committed_vga > fit_above;
  assign misfit   = fit_on && (vga_low || vga_high);

  // ===========================================================================
  // Next state
  // ===========================================================================
  snap_cmd_t                snap_r;
  logic                     load_r;
  logic                     load;
  logic                     snap_busy;
  logic                     los;
  logic                     lol;
  logic                     loop_lost;
  logic                     diverged;
  logic                     rollback;
  logic                     attempt;
  logic                     fit_reject;
  state_e                   rollback_to;
  logic                     timeout;
  logic                     capture;
  logic                     promote;
  logic                     discard;
  logic                     restore;
  logic                     fallback;
  logic                     entering;
  logic      [STREAK_W-1:0] streak_r;

  assign snap_busy = snap_r.restore || snap_r.fallback || load_r;
  assign los       = !i_sig_det;
  assign lol       = !i_cdr_lock;
  assign loop_lost = !i_loop_lock;
  assign diverged  = i_diverged && armed;

  always_comb begin
    state_nxt   = state_r;
    rollback    = 1'b0;
    rollback_to = ST_SIGDET;
    timeout     = 1'b0;
    fit_reject  = 1'b0;
    capture     = 1'b0;
    promote     = 1'b0;
    discard     = 1'b0;
    load        = 1'b0;

    if (!i_enable) begin
      state_nxt = ST_IDLE;
    end else if (i_restart || state_r == ST_IDLE) begin
      state_nxt = ST_RESET;
    end else if (!snap_busy) begin
      case (state_r)
        // Every loop stays off until the requests of the adaptation engine
        // and the slice and CDR pipelines from before the restart have drained.
        ST_RESET: begin
          if (drained) state_nxt = ST_SIGDET;
        end

        ST_SIGDET: begin
          if (i_sig_det) state_nxt = ST_VGA;
          else if (time_up) timeout = 1'b1;
        end

        // A preset whose VGA runs out of the fit window is tried no further,
        // because its set cannot match the signal at that gain.
        ST_VGA: begin
          if (los) begin
            state_nxt = ST_LOS;
          end else if (misfit) begin
            fit_reject  = 1'b1;
            rollback    = 1'b1;
            rollback_to = ST_VGA;
          end else if (i_vga_settled) begin
            state_nxt = ST_CDR;
          end else if (time_up) begin
            // The VGA adapts on through the later states, so a slow VGA keeps
            // its progress rather than going back to the last-good code.
            timeout   = 1'b1;
            state_nxt = ST_CDR;
          end
        end

        // The VGA keeps adapting in CDR, so the fit check follows its code
        // here and leaves a misfit preset before the loop flag can pass it.
        ST_CDR: begin
          if (los) begin
            state_nxt = ST_LOS;
          end else if (misfit) begin
            fit_reject  = 1'b1;
            rollback    = 1'b1;
            rollback_to = ST_VGA;
          end else if (i_loop_lock) begin
            state_nxt = ST_STAGE0;
          end else if (time_up) begin
            timeout     = 1'b1;
            rollback    = 1'b1;
            rollback_to = ST_CDR;
          end
        end

        // The eye may stay closed until the FFE has adapted, so the stages
        // watch the loop alone and STAGE1 waits for the full lock to finish.
        ST_STAGE0, ST_STAGE1: begin
          if (los) begin
            state_nxt = ST_LOS;
          end else if (loop_lost) begin
            rollback    = 1'b1;
            rollback_to = ST_CDR;
          end else if (diverged) begin
            rollback    = 1'b1;
            rollback_to = ST_STAGE0;
          end else if (stage_done) begin
            state_nxt = (state_r == ST_STAGE0) ? ST_STAGE1 : ST_TRACK;
          end else if (time_up || stall) begin
            timeout     = 1'b1;
            rollback    = 1'b1;
            rollback_to = ST_STAGE0;
          end
        end

        ST_TRACK: begin
          if (los) begin
            state_nxt = ST_LOS;
          end else if (lol) begin
            rollback    = 1'b1;
            rollback_to = ST_CDR;
          end else if (diverged) begin
            rollback    = 1'b1;
            rollback_to = ST_STAGE0;
          end else if (pending_r) begin
            if (mse_high_r) discard = 1'b1;
            else if (clean_due) promote = 1'b1;
          end else if (interval_due && mse_ok_r) begin
            capture = 1'b1;
          end
        end

        ST_LOS: begin
          if (i_sig_det) begin
            rollback    = 1'b1;
            rollback_to = ST_VGA;
          end else if (time_up) begin
            timeout = 1'b1;
          end
        end

        default: begin
          state_nxt = ST_RESET;
        end
      endcase
    end

    // Rollback or, after too many in a row, fallback
    attempt  = rollback && (rollback_to != ST_VGA || fit_reject);
    restore  = rollback && (streak_r < i_max_rollback);
    fallback = rollback && (streak_r >= i_max_rollback);

    // A fallback while searching, or the last try at a preset, steps the
    // ladder, and the load then takes the place of the restore.
    if (searching && (fallback || (attempt && last_try))) load = 1'b1;
    if (load) restore = 1'b0;

    if (restore) state_nxt = rollback_to;
    if (fallback || load) state_nxt = ST_SIGDET;
  end

  assign entering = state_nxt != state_r;
  assign restart_timer = entering || timeout || restore || fallback || load
      || (i_enable && i_restart);
  assign clear_mse = restart_timer && (state_nxt inside {ST_STAGE0, ST_STAGE1, ST_TRACK});
  assign disarm = restore || fallback || load || state_nxt inside {ST_IDLE, ST_RESET};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // ===========================================================================
  // Candidate and rollback streak
  // ===========================================================================
  logic               track_next;
  logic [CLEAN_W-1:0] run_r;
  logic               settled;

  assign track_next = state_nxt == ST_TRACK;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !track_next) begin
      pending_r <= 1'b0;
      clean_r   <= '0;
    end else if (capture) begin
      pending_r <= 1'b1;
      clean_r   <= CLEAN_W'(1);
    end else if (promote || discard) begin
      pending_r <= 1'b0;
      clean_r   <= '0;
    end else if (pending_r && clean_r != CLEAN_MAX) begin
      clean_r <= clean_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (track_next && state_r != ST_TRACK) || capture) begin
      since_r <= SPAN_W'(1);
    end else if (since_r != SPAN_MAX) begin
      since_r <= since_r + 1'b1;
    end
  end

  // The streak is kept until TRACK has run one clean period with no MSE
  // fault, so a fault that recurs soon after TRACK still ends in a fallback.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !track_next) begin
      run_r <= '0;
    end else if (state_r != ST_TRACK || mse_high_r) begin
      run_r <= CLEAN_W'(1);
    end else if (run_r != CLEAN_MAX) begin
      run_r <= run_r + 1'b1;
    end
  end

  assign settled = state_r == ST_TRACK && track_next && !mse_high_r && run_r >= period_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || fallback || load || settled || state_nxt inside {ST_IDLE, ST_RESET}) begin
      streak_r <= '0;
    end else if (restore && streak_r != STREAK_MAX) begin
      streak_r <= streak_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_nxt inside {ST_IDLE, ST_RESET}) begin
      found_r <= 1'b0;
    end else if (settled) begin
      found_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || load || !searching) begin
      tries_r <= '0;
    end else if (attempt) begin
      tries_r <= tries_r + 1'b1;
    end
  end

  // Presets rejected in a row by the fit check. A full round turns the check
  // off until the search starts again, so a channel that no preset fits still
  // gets CDR attempts.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_nxt inside {ST_IDLE, ST_RESET}) begin
      fit_count_r <= '0;
    end else if (fit_reject && load) begin
      fit_count_r <= fit_count_r + 1'b1;
    end else if (searching && attempt && !fit_reject && fit_count_r != FIT_ROUND) begin
      fit_count_r <= '0;
    end
  end

  // ===========================================================================
  // Commands, events and counts
  // ===========================================================================
  snap_cmd_t                   snap_nxt;
  logic                        timeout_event_r;
  logic                        link_event_r;
  logic      [SEQ_COUNT_W-1:0] rollbacks_r;
  logic      [SEQ_COUNT_W-1:0] fallbacks_r;
  logic      [SEQ_COUNT_W-1:0] timeouts_r;

  always_comb begin
    snap_nxt          = '0;
    snap_nxt.capture  = capture;
    snap_nxt.promote  = promote;
    snap_nxt.restore  = restore;
    snap_nxt.fallback = fallback;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_r          <= '0;
      load_r          <= 1'b0;
      timeout_event_r <= 1'b0;
      link_event_r    <= 1'b0;
    end else begin
      snap_r          <= snap_nxt;
      load_r          <= load;
      timeout_event_r <= timeout;
      link_event_r    <= track_next && state_r != ST_TRACK;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rollbacks_r <= '0;
      fallbacks_r <= '0;
      timeouts_r  <= '0;
    end else begin
      if (restore && rollbacks_r != COUNT_MAX) rollbacks_r <= rollbacks_r + 1'b1;
      if (fallback && fallbacks_r != COUNT_MAX) fallbacks_r <= fallbacks_r + 1'b1;
      if (timeout && timeouts_r != COUNT_MAX) timeouts_r <= timeouts_r + 1'b1;
    end
  end

  // ===========================================================================
  // Loop controls
  // ===========================================================================
  always_comb begin
    o_cdr_en         = 1'b0;
    o_cdr_track      = 1'b0;
    o_hold           = 1'b0;
    o_adapt_en       = 1'b0;
    o_adapt_stage    = STAGE_LEVELS;
    o_vga_en         = 1'b0;
    o_slice_adapt_en = 1'b0;

    case (state_r)
      ST_IDLE: begin
        o_cdr_en         = i_manual_cdr_en;
        o_cdr_track      = i_manual_track;
        o_adapt_en       = i_manual_adapt;
        o_adapt_stage    = STAGE_TRACK;
        o_vga_en         = i_manual_adapt;
        o_slice_adapt_en = i_manual_slice;
      end

      ST_VGA: begin
        o_vga_en         = 1'b1;
        o_slice_adapt_en = 1'b1;
      end

      ST_CDR: begin
        o_cdr_en         = 1'b1;
        o_vga_en         = 1'b1;
        o_slice_adapt_en = 1'b1;
      end

      ST_STAGE0, ST_STAGE1, ST_TRACK: begin
        o_cdr_en         = 1'b1;
        o_cdr_track      = 1'b1;
        o_adapt_en       = 1'b1;
        o_vga_en         = 1'b1;
        o_slice_adapt_en = 1'b1;
        if (state_r == ST_STAGE1) o_adapt_stage = STAGE_ALL;
        if (state_r == ST_TRACK) o_adapt_stage = STAGE_TRACK;
      end

      // The CDR is disabled rather than held, so its lock clears without a
      // loss-of-lock event while the held loop counts windows of no signal.
      ST_LOS: begin
        o_hold           = 1'b1;
        o_vga_en         = 1'b1;
        o_slice_adapt_en = 1'b1;
      end

      default: begin
      end
    endcase
  end

  // The rules read the command registers of this unit, never the command
  // net that the bank owners share.
  assign o_snap          = snap_r;
  assign o_preset_load   = load_r;
  assign o_search        = searching;
  assign o_link_up       = state_r == ST_TRACK;
  assign o_state         = state_r;
  assign o_rollbacks     = rollbacks_r;
  assign o_fallbacks     = fallbacks_r;
  assign o_timeouts      = timeouts_r;
  assign o_timeout_event = timeout_event_r;
  assign o_link_event    = link_event_r;

  logic unused_profile;
  assign unused_profile = ^{i_profile.kp_acq, i_profile.ki_acq, i_profile.kp_trk,
                            i_profile.ki_trk, i_profile.dead_zone, i_profile.slice_win,
                            i_profile.fd_step, i_profile.fd_thr};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic waiting;

  assign waiting = state_r inside {ST_SIGDET, ST_VGA, ST_CDR, ST_STAGE0, ST_STAGE1, ST_LOS};

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {ST_IDLE, ST_RESET, ST_SIGDET, ST_VGA, ST_CDR, ST_STAGE0, ST_STAGE1, ST_TRACK,
                    ST_LOS});

  a_snap_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(snap_r));

  a_restore_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    snap_r.restore || snap_r.fallback |=> !snap_r.restore && !snap_r.fallback);

  a_link_up_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_link_up == (state_r == ST_TRACK));

  a_snapshot_in_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    snap_r.capture || snap_r.promote |-> state_r == ST_TRACK);

  a_capture_healthy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snap_r.capture |-> $past(
      i_cdr_lock && i_sig_det && mse_ok_r
  ));

  a_promote_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snap_r.promote |-> $past(
      pending_r && clean_r >= period_r && !mse_high_r
  ));

  a_waiting_leaves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_enable && !i_restart && waiting && time_up && !snap_busy
    |=> state_r != $past(
      state_r
  ) || o_timeout_event || snap_r.restore || snap_r.fallback);

  a_stall_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_STAGE1 && timeout && !time_up |-> !i_cdr_lock && mse_steady_r && armed
        && timer_r >= stall_limit_r);

  a_disabled_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |=> state_r == ST_IDLE);

  a_idle_manual :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_IDLE |-> {o_cdr_en, o_cdr_track, o_adapt_en, o_slice_adapt_en, o_hold}
        == {i_manual_cdr_en, i_manual_track, i_manual_adapt, i_manual_slice, 1'b0});

  a_streak_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_TRACK && track_next && !settled |=> $stable(
      streak_r
  ));

  a_reset_drains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_RESET |-> !o_cdr_en && !o_adapt_en && !o_vga_en && !o_slice_adapt_en && !o_hold
        && snap_r == '0);

  a_reset_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_RESET && state_nxt == ST_SIGDET |-> timer_r == TIMER_W'(DRAIN_CYCLES));

  a_link_needs_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != ST_TRACK && state_nxt == ST_TRACK |-> i_cdr_lock && mse_ok_r && mse_steady_r);

  a_hold_only_los :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold |-> state_r == ST_LOS);

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {snap_r, load_r, o_search, o_state, o_link_up, o_cdr_en, o_adapt_en, o_hold}
  ));

  a_load_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_r |-> !snap_r.restore && !snap_r.capture && !snap_r.promote);

  a_load_searching :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> searching);

  a_load_to_sigdet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_r |-> state_r == ST_SIGDET);

  a_load_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_r |=> !snap_r.restore && !snap_r.fallback && !load_r);

  a_found_no_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) found_r |-> !load);

  a_fallback_loads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fallback && searching |-> load);

  a_last_try_loads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    attempt && searching && last_try |-> load && !restore);

  a_tries_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tries_r <= SEARCH_TRIES_W'(2));

  a_fit_in_acquisition :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fit_reject |-> state_r inside {ST_VGA, ST_CDR} && searching);

  a_fit_round :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fit_reject |-> fit_count_r != FIT_ROUND);

  a_fit_round_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fit_count_r == FIT_ROUND && !(state_nxt inside {ST_IDLE, ST_RESET}) |=> fit_count_r == FIT_ROUND);

  a_fit_is_try :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fit_reject |-> rollback && rollback_to == ST_VGA && attempt && (load || restore));

  // The rate changes only while the unit is held in reset
  a_rate_stable :
  assert property (@(posedge i_clk) i_rst_n && $past(i_rst_n) |-> $stable(i_rate));
`endif

endmodule
