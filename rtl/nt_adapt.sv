// =============================================================================
// nt_adapt.sv : live, candidate and last-good coefficient banks
// =============================================================================

module nt_adapt
  import nt_pkg::*;
  import nt_regs_pkg::*;
  import nt_adapt_pkg::*;
#(
    parameter int N_SYM = NT_SYMS
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  rate_e                   i_rate,
    // Host commit
    input  logic                    i_commit,
    input  bank_t                   i_commit_bank,
    // Sequencer
    input  snap_cmd_t               i_snap,
    input  logic                    i_adapt_en,
    input  logic        [      1:0] i_adapt_stage,
    input  logic                    i_vga_en,
    input  logic                    i_cdr_en,
    input  logic                    i_link_up,
    input  logic                    i_hold,
    // Configuration
    input  freeze_t                 i_freeze,
    input  adapt_ctrl_t             i_adapt_ctrl,
    input  guard_t                  i_guard,
    input  logic        [      3:0] i_adapt_win,
    input  logic        [      7:0] i_dead_zone,
    input  gear_t                   i_gear,
    input  logic        [      3:0] i_slice_win,
    // Corrected samples from nt_rxfe
    input  sample_t     [N_SYM-1:0] i_word,
    input  logic                    i_word_valid,
    // DFE error stage
    input  err_t        [N_SYM-1:0] i_err,
    input  sym_t        [N_SYM-1:0] i_err_dec,
    input  ffe_out_t    [N_SYM-1:0] i_err_y,
    input  logic                    i_err_valid,
    input  coef_t                   i_err_coef,
    // Window MSE
    input  logic        [MSE_W-1:0] i_mse,
    input  logic                    i_mse_valid,
    // Status
    output logic                    o_diverged,
    output logic                    o_vga_settled,
    output logic        [      3:0] o_slice_win,
    // Banks
    output bank_t                   o_live,
    output bank_t                   o_candidate,
    output bank_t                   o_lastgood
);

  // ===========================================================================
  // Coefficient ranges
  // ===========================================================================
  localparam tap_t TAP_MAX = tap_t'((1 << (TAP_W - 1)) - 1);
  localparam tap_t TAP_MIN = tap_t'(-(1 << (TAP_W - 1)));
  localparam h1_t H1_MAX = h1_t'((1 << (H1_W - 1)) - 1);
  localparam h1_t H1_MIN = h1_t'(-(1 << (H1_W - 1)));
  localparam h2_t H2_MAX = h2_t'((1 << (H2_W - 1)) - 1);
  localparam h2_t H2_MIN = h2_t'(-(1 << (H2_W - 1)));
  localparam level_t LEVEL_MAX = level_t'((1 << (LVL_W - 1)) - 1);
  localparam level_t LEVEL_MIN = level_t'(-(1 << (LVL_W - 1)));
  localparam target_t A_MAX = '1;
  localparam logic [VGA_W-1:0] VGA_MAX = '1;
  localparam logic [VGA_W-1:0] VGA_ONE = VGA_W'(1'b1);

  // ===========================================================================
  // Banks
  // ===========================================================================
  bank_t live_r;
  bank_t live_nxt;
  bank_t candidate_r;
  bank_t candidate_nxt;
  logic  candidate_valid_r;
  logic  candidate_valid_nxt;
  bank_t lastgood_r;
  bank_t lastgood_nxt;

  // ===========================================================================
  // Pending MLSE switch and DFE span rule
  // ===========================================================================
  logic  pending_r;
  logic  pending_nxt;
  logic  span_on;

  assign span_on = live_r.coef.mode == MODE_DFE && !pending_r;

  // ===========================================================================
  // Gear
  // ===========================================================================
  // Tracking (stage 2) runs longer windows with a smaller dead zone, so the
  // set settles closer to the optimum and dithers less. The VGA code keeps
  // the acquisition dead zone, because a VGA step moves every level at once
  // and the levels take many tracking windows to follow it. The slice window
  // of nt_rxfe shifts with the same gear, because its offset dead zone is far
  // below the noise of a short window and the offsets would wander. While the
  // DFE span rule is on with the link up, the tracking dead zone stays at
  // DEAD_ZONE, because the rule's reversal bound already holds the set still
  // and its transfer needs the wider bound.
  localparam logic [1:0] STAGE_TRACK = 2'd2;
  localparam logic [WIN_EXP_W-1:0] WIN_FIELD_MAX = WIN_EXP_W'(WIN_EXP_MAX - WIN_BASE);

  logic                 tracking;
  logic [WIN_EXP_W-1:0] trk_win_sum;
  logic [WIN_EXP_W-1:0] trk_slice_sum;
  logic [          3:0] adapt_win;
  logic [          7:0] dead_zone;
  logic [          3:0] slice_win;

  assign tracking      = i_adapt_stage == STAGE_TRACK;
  assign trk_win_sum   = WIN_EXP_W'(i_adapt_win) + WIN_EXP_W'(i_gear.trk_win);
  assign trk_slice_sum = WIN_EXP_W'(i_slice_win) + WIN_EXP_W'(i_gear.trk_slice);

  always_comb begin
    adapt_win = i_adapt_win;
    dead_zone = i_dead_zone;
    slice_win = i_slice_win;
    if (tracking) begin
      adapt_win = (trk_win_sum > WIN_FIELD_MAX) ? 4'(WIN_FIELD_MAX) : 4'(trk_win_sum);
      dead_zone = (span_on && i_link_up) ? i_dead_zone : i_dead_zone >> i_gear.trk_dz;
      slice_win = (trk_slice_sum > WIN_FIELD_MAX) ? 4'(WIN_FIELD_MAX) : 4'(trk_slice_sum);
    end
  end

  assign o_slice_win = slice_win;

  // ===========================================================================
  // Correlators
  // ===========================================================================
  logic              bank_clear;
  logic              corr_clear;
  logic              step_moved;
  logic              corr_run;
  acc_t [N_COEF-1:0] sums;
  logic              sums_valid;

  assign bank_clear = i_snap.restore || i_snap.fallback || i_commit;
  assign corr_run   = (i_adapt_en || i_vga_en) && !i_hold;

  // A step of the set restarts the window like a bank request, so that every
  // term of a window comes from words of the set in force. The update loop is
  // longer than the shortest window, and without this the taps wander on late
  // terms. A VGA step alone does not restart it, to keep the VGA stage fast.
  assign corr_clear = bank_clear || step_moved;

  nt_adapt_corr #(
      .N_SYM(N_SYM)
  ) u_corr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rate      (i_rate),
      .i_word      (i_word),
      .i_word_valid(i_word_valid),
      .i_err       (i_err),
      .i_err_dec   (i_err_dec),
      .i_err_y     (i_err_y),
      .i_err_valid (i_err_valid),
      .i_err_coef  (i_err_coef),
      .i_run       (corr_run),
      .i_clear     (corr_clear),
      .i_win       (adapt_win),
      .i_vga_target(i_adapt_ctrl.vga_target),
      .o_sums      (sums),
      .o_sums_valid(sums_valid)
  );

  // ===========================================================================
  // Update engine
  // ===========================================================================
  logic                  step_valid;
  coef_mask_t            step_up;
  coef_mask_t            step_down;
  logic                  step_taken;
  logic                  h2_negative;
  logic       [MAIN_W:0] transfer_index;
  tap_t                  transfer_tap;

  assign h2_negative    = live_r.coef.h2[H2_W-1];
  assign transfer_index = (MAIN_W + 1)'(live_r.coef.main_pos) + (MAIN_W + 1)'(3);
  assign transfer_tap   = live_r.coef.ffe[transfer_index];

  nt_adapt_engine u_engine (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rate        (i_rate),
      .i_sums        (sums),
      .i_sums_valid  (sums_valid),
      .i_clear       (bank_clear),
      .i_adapt_en    (i_adapt_en),
      .i_stage       (i_adapt_stage),
      .i_vga_en      (i_vga_en),
      .i_cdr_en      (i_cdr_en),
      .i_hold        (i_hold),
      .i_main_en     (i_adapt_ctrl.main_en),
      .i_freeze      (i_freeze),
      .i_win         (adapt_win),
      .i_dead_zone   (dead_zone),
      .i_vga_zone    (i_dead_zone),
      .i_main_pos    (live_r.coef.main_pos),
      .i_vga         (live_r.vga),
      .i_span_on     (span_on),
      .i_link_up     (i_link_up),
      .i_transfer_tap(transfer_tap),
      .i_drain       (pending_r),
      .i_h2_negative (h2_negative),
      .o_step_valid  (step_valid),
      .o_step_up     (step_up),
      .o_step_down   (step_down),
      .o_vga_settled (o_vga_settled)
  );

  // ===========================================================================
  // Divergence guard
  // ===========================================================================
  nt_adapt_guard u_guard (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_live     (live_r.coef),
      .i_freeze   (i_freeze),
      .i_main_en  (i_adapt_ctrl.main_en),
      .i_cdr_en   (i_cdr_en),
      .i_adapt_en (i_adapt_en),
      .i_hold     (i_hold),
      .i_guard    (i_guard),
      .i_mse      (i_mse),
      .i_mse_valid(i_mse_valid),
      .i_clear    (bank_clear),
      .o_diverged (o_diverged)
  );

  // ===========================================================================
  // Freeze mask per coefficient
  // ===========================================================================
  coef_mask_t frozen;

  always_comb begin
    frozen.tap   = i_freeze.tap;
    frozen.h1    = i_freeze.h1;
    frozen.a     = i_freeze.a;
    frozen.level = {NT_LEVELS{i_freeze.levels}};
    frozen.vga   = i_freeze.vga;
    frozen.h2    = i_freeze.h2;
  end

  // ===========================================================================
  // Engine step
  // ===========================================================================
  // Steps arrive as up and down bits applied to the bank as it stands, so an
  // engine that read the bank before a commit or restore never writes back a
  // stale value.
  coef_mask_t up;
  coef_mask_t down;
  logic       h2_up;
  logic       h2_down;
  logic       h2_drained;
  bank_t      stepped;

  assign up = step_up & ~frozen;
  assign down = step_down & ~frozen;

  // While the switch is pending h2 is never zero and only moves toward zero,
  // so the step that reaches zero is the one from +1 or -1.
  assign h2_up = up.h2 && !(pending_r && !h2_negative);
  assign h2_down = down.h2 && !(pending_r && h2_negative);
  assign h2_drained = pending_r && ((h2_down && live_r.coef.h2 == h2_t'(1))
      || (h2_up && live_r.coef.h2 == h2_t'(-1)));

  always_comb begin
    stepped = live_r;

    for (int k = 0; k < NT_TAPS; k++) begin
      if (up.tap[k] && live_r.coef.ffe[k] != TAP_MAX) begin
        stepped.coef.ffe[k] = live_r.coef.ffe[k] + tap_t'(1);
      end else if (down.tap[k] && live_r.coef.ffe[k] != TAP_MIN) begin
        stepped.coef.ffe[k] = live_r.coef.ffe[k] - tap_t'(1);
      end
    end

    if (up.h1 && live_r.coef.h1 != H1_MAX) begin
      stepped.coef.h1 = live_r.coef.h1 + h1_t'(1);
    end else if (down.h1 && live_r.coef.h1 != H1_MIN) begin
      stepped.coef.h1 = live_r.coef.h1 - h1_t'(1);
    end

    if (h2_up && live_r.coef.h2 != H2_MAX) begin
      stepped.coef.h2 = live_r.coef.h2 + h2_t'(1);
    end else if (h2_down && live_r.coef.h2 != H2_MIN) begin
      stepped.coef.h2 = live_r.coef.h2 - h2_t'(1);
    end

    // Pending switch taken with the step that clears h2
    if (h2_drained) begin
      stepped.coef.mode = MODE_MLSE;
    end

    if (up.a && live_r.coef.a != A_MAX) begin
      stepped.coef.a = live_r.coef.a + target_t'(1);
    end else if (down.a && live_r.coef.a != '0) begin
      stepped.coef.a = live_r.coef.a - target_t'(1);
    end

    for (int q = 0; q < NT_LEVELS; q++) begin
      if (up.level[q] && live_r.coef.level[q] != LEVEL_MAX) begin
        stepped.coef.level[q] = live_r.coef.level[q] + level_t'(1);
      end else if (down.level[q] && live_r.coef.level[q] != LEVEL_MIN) begin
        stepped.coef.level[q] = live_r.coef.level[q] - level_t'(1);
      end
    end

    if (up.vga && live_r.vga != VGA_MAX) begin
      stepped.vga = live_r.vga + VGA_ONE;
    end else if (down.vga && live_r.vga != '0) begin
      stepped.vga = live_r.vga - VGA_ONE;
    end
  end

  // ===========================================================================
  // Restore merge
  // ===========================================================================
  // Mode, main position, frozen coefficients, the first pre-cursor tap and the
  // CTLE code come from the committed bank, the adapting rest from last-good.
  // With the main cursor at position 0 there is no first pre-cursor tap.
  bank_t               restored;
  logic  [NT_TAPS-1:0] held_tap;
  logic  [ MAIN_W-1:0] committed_main;

  assign committed_main = i_commit_bank.coef.main_pos;

  always_comb begin
    for (int k = 0; k < NT_TAPS; k++) begin
      held_tap[k] = i_freeze.tap[k] || (committed_main != '0 && k == int'(committed_main) - 1);
    end

    restored = lastgood_r;
    restored.coef.mode = i_commit_bank.coef.mode;
    restored.coef.main_pos = i_commit_bank.coef.main_pos;
    for (int k = 0; k < NT_TAPS; k++) begin
      if (held_tap[k]) begin
        restored.coef.ffe[k] = i_commit_bank.coef.ffe[k];
      end
    end
    if (i_freeze.h1) begin
      restored.coef.h1 = i_commit_bank.coef.h1;
    end
    if (i_freeze.h2) begin
      restored.coef.h2 = i_commit_bank.coef.h2;
    end
    if (i_freeze.a) begin
      restored.coef.a = i_commit_bank.coef.a;
    end
    if (i_freeze.levels) begin
      restored.coef.level = i_commit_bank.coef.level;
    end
    if (i_freeze.vga) begin
      restored.vga = i_commit_bank.vga;
    end
    restored.ctle = i_commit_bank.ctle;
  end

  // ===========================================================================
  // Live bank arbitration
  // ===========================================================================
  // A set in MLSE mode with h2 not zero is loaded in DFE mode with the switch
  // held pending, because neither the tentative DFE nor the trellis removes
  // the second post-cursor that h2 cancels. Every other field loads as given.
  logic  bank_request;
  bank_t loaded;
  logic  load_deferred;

  assign bank_request  = bank_clear;
  assign step_taken    = step_valid && !bank_request;
  assign step_moved    = step_taken && stepped.coef != live_r.coef;
  assign load_deferred = loaded.coef.mode == MODE_MLSE && loaded.coef.h2 != '0;

  always_comb begin
    if (i_snap.fallback) begin
      loaded = i_commit_bank;
    end else if (i_snap.restore) begin
      loaded = restored;
    end else begin
      loaded = i_commit_bank;
    end
  end

  always_comb begin
    live_nxt    = live_r;
    pending_nxt = pending_r;
    if (bank_request) begin
      live_nxt    = loaded;
      pending_nxt = load_deferred;
      if (load_deferred) begin
        live_nxt.coef.mode = MODE_DFE;
      end
    end else if (step_taken) begin
      live_nxt = stepped;
      if (h2_drained) begin
        pending_nxt = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Candidate and last-good
  // ===========================================================================
  // A commit or a fallback also lands in last-good and drops the candidate,
  // so no later promotion or restore can bring back a set older than the
  // committed one. Either wins over a capture or promote of its cycle.
  logic to_committed;

  assign to_committed = i_commit || i_snap.fallback;

  always_comb begin
    candidate_nxt       = candidate_r;
    candidate_valid_nxt = candidate_valid_r;
    lastgood_nxt        = lastgood_r;

    if (i_snap.capture) begin
      candidate_nxt       = live_r;
      candidate_valid_nxt = 1'b1;
    end

    if (to_committed) begin
      candidate_valid_nxt = 1'b0;
      lastgood_nxt        = i_commit_bank;
    end else if (i_snap.promote && candidate_valid_r) begin
      lastgood_nxt = candidate_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r            <= reset_bank(i_rate);
      pending_r         <= 1'b0;
      candidate_r       <= reset_bank(i_rate);
      candidate_valid_r <= 1'b0;
      lastgood_r        <= reset_bank(i_rate);
    end else begin
      live_r            <= live_nxt;
      pending_r         <= pending_nxt;
      candidate_r       <= candidate_nxt;
      candidate_valid_r <= candidate_valid_nxt;
      lastgood_r        <= lastgood_nxt;
    end
  end

  assign o_live = live_r;
  assign o_candidate = candidate_r;
  assign o_lastgood = lastgood_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (N_SYM % 32 == 0)
    else $fatal(1, "N_SYM must be a multiple of 32");
  end

  // The rate changes only while the unit is held in reset
  a_rate_stable :
  assert property (@(posedge i_clk) i_rst_n && $past(i_rst_n) |-> $stable(i_rate));

  // Last-good equals the committed bank until the first promotion after reset
  // or after the latest commit.
  logic lastgood_is_committed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lastgood_is_committed_r <= 1'b1;
    end else if (to_committed) begin
      lastgood_is_committed_r <= 1'b1;
    end else if (i_snap.promote && candidate_valid_r) begin
      lastgood_is_committed_r <= 1'b0;
    end
  end

  function automatic logic step_bounded(bank_t prior, bank_t next);
    logic bounded;
    bounded = (next.coef.mode == prior.coef.mode || prior.coef.mode == MODE_DFE)
        && (next.coef.main_pos == prior.coef.main_pos) && (next.ctle == prior.ctle);
    for (int k = 0; k < NT_TAPS; k++) begin
      bounded &= (next.coef.ffe[k] - prior.coef.ffe[k]) inside {tap_t'(-1), tap_t'(0), tap_t'(1)};
    end
    bounded &= (next.coef.h1 - prior.coef.h1) inside {h1_t'(-1), h1_t'(0), h1_t'(1)};
    bounded &= (next.coef.h2 - prior.coef.h2) inside {h2_t'(-1), h2_t'(0), h2_t'(1)};
    bounded &= (next.coef.a - prior.coef.a) inside {target_t'(-1), target_t'(0), target_t'(1)};
    for (int q = 0; q < NT_LEVELS; q++) begin
      bounded &= (next.coef.level[q] - prior.coef.level[q])
          inside {level_t'(-1), level_t'(0), level_t'(1)};
    end
    bounded &= (next.vga - prior.vga) inside {VGA_MAX, '0, VGA_ONE};
    return bounded;
  endfunction

  // Difference formed one bit wider, so a wrap between the ends is caught
  function automatic logic h2_one_step(h2_t prior, h2_t next);
    logic signed [H2_W:0] change;
    change = (H2_W + 1)'(next) - (H2_W + 1)'(prior);
    return change inside {-(H2_W + 1)'(1), '0, (H2_W + 1)'(1)};
  endfunction

  // Committed set as the live bank takes it
  function automatic bank_t as_loaded(bank_t bank);
    bank_t live;
    live = bank;
    if (bank.coef.mode == MODE_MLSE && bank.coef.h2 != '0) live.coef.mode = MODE_DFE;
    return live;
  endfunction

  function automatic logic toward_zero(h2_t prior, h2_t next);
    return prior < 0 ? (next >= prior && next <= 0) : (next <= prior && next >= 0);
  endfunction

  // nt_regs holds a commit that meets a restore or fallback
  a_commit_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit |-> !i_snap.restore && !i_snap.fallback);

  a_step_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step_valid |-> (step_up & step_down) == '0);

  a_step_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step_valid && bank_request |-> !step_taken);

  a_step_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_taken |=> step_bounded(
      $past(live_r), live_r
  ));

  a_h2_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bank_request |=> h2_one_step(
      $past(live_r.coef.h2), live_r.coef.h2
  ));

  a_h2_restore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_snap.restore && !i_snap.fallback |=> live_r.coef.h2 == ($past(
      i_freeze.h2
  ) ? $past(
      i_commit_bank.coef.h2
  ) : $past(
      lastgood_r.coef.h2
  )));

  // Frozen coefficients hold under any step request
  for (genvar k = 0; k < NT_TAPS; k++) begin : g_frozen_tap
    a_frozen_tap_still :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !bank_request && i_freeze.tap[k] |=> $stable(live_r.coef.ffe[k]));
  end

  a_frozen_still :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bank_request |=>
      (!$past(i_freeze.h1) || $stable(live_r.coef.h1))
      && (!$past(i_freeze.h2) || $stable(live_r.coef.h2))
      && (!$past(i_freeze.a) || $stable(live_r.coef.a))
      && (!$past(i_freeze.levels) || $stable(live_r.coef.level))
      && (!$past(i_freeze.vga) || $stable(live_r.vga)));

  a_live_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bank_request && !step_valid |=> $stable(
      live_r
  ));

  a_commit_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |=> live_r == as_loaded(
      $past(i_commit_bank)
  ) && lastgood_r == $past(
      i_commit_bank
  ) && !candidate_valid_r);

  a_fallback_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snap.fallback |=> live_r == as_loaded(
      $past(i_commit_bank)
  ));

  a_restore_config :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_snap.restore && !i_snap.fallback |=> live_r.coef.mode == (pending_r ? MODE_DFE : $past(
      i_commit_bank.coef.mode
  )) && live_r.coef.main_pos == $past(
      i_commit_bank.coef.main_pos
  ));

  // Pending flag after a load
  a_drain_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_request |=> pending_r == ($past(
      i_commit_bank.coef.mode
  ) == MODE_MLSE && live_r.coef.h2 != '0));

  a_drain_dfe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pending_r |-> live_r.coef.mode == MODE_DFE && live_r.coef.h2 != '0);

  // DFE to MLSE without a load only by the step that clears the flag
  a_drain_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !bank_request && live_r.coef.mode == MODE_DFE |=> live_r.coef.mode == MODE_DFE || ($past(
      pending_r
  ) && !pending_r && live_r.coef.h2 == '0));

  a_drain_toward_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r && !bank_request |=> toward_zero(
      $past(live_r.coef.h2), live_r.coef.h2
  ));

  a_lastgood_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !to_committed && !(i_snap.promote && candidate_valid_r) |=> $stable(
      lastgood_r
  ));

  a_lastgood_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lastgood_is_committed_r && !to_committed |-> lastgood_r == i_commit_bank);
`endif

endmodule
