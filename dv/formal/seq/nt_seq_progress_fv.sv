// =============================================================================
// nt_seq_progress_fv.sv : sequencer leaves every waiting state in bound
// =============================================================================

module nt_seq_progress_fv
  import nt_pkg::*;
  import nt_regs_pkg::*;
#(
    parameter int TO_MAX = 1
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input rate_e                i_rate,
    input logic                 i_enable,
    input logic                 i_restart,
    input logic                 i_clear,
    input profile_t             i_profile,
    input logic     [      3:0] i_small_timeouts,
    input logic     [      3:0] i_max_rollback,
    input logic                 i_search_en,
    input logic     [      1:0] i_search_tries,
    input logic                 i_preset,
    input logic     [VGA_W-1:0] i_vga_code,
    input logic     [VGA_W-1:0] i_committed_vga,
    input logic                 i_manual_cdr_en,
    input logic                 i_manual_track,
    input logic                 i_manual_adapt,
    input logic                 i_manual_slice,
    input logic                 i_sig_det,
    input logic                 i_loop_lock,
    input logic                 i_cdr_lock,
    input logic                 i_diverged,
    input logic                 i_vga_settled,
    input logic     [MSE_W-1:0] i_mse,
    input logic                 i_mse_valid,
    input logic     [MSE_W-1:0] i_mse_limit,
    input logic     [      3:0] i_mse_win,
    input logic     [      3:0] i_lock_win,
    input logic     [      3:0] i_sd_win
);

  // Encodings of the States table of the sequencer document
  localparam logic [SEQ_STATE_W-1:0] S_IDLE = 'd0;
  localparam logic [SEQ_STATE_W-1:0] S_RESET = 'd1;
  localparam logic [SEQ_STATE_W-1:0] S_SIGDET = 'd2;
  localparam logic [SEQ_STATE_W-1:0] S_VGA = 'd3;
  localparam logic [SEQ_STATE_W-1:0] S_CDR = 'd4;
  localparam logic [SEQ_STATE_W-1:0] S_STAGE0 = 'd5;
  localparam logic [SEQ_STATE_W-1:0] S_STAGE1 = 'd6;
  localparam logic [SEQ_STATE_W-1:0] S_TRACK = 'd7;
  localparam logic [SEQ_STATE_W-1:0] S_LOS = 'd8;
  localparam int DRAIN_CYCLES = 16;
  localparam int WAIT_BOUND = TO_MAX * 256 + 1;
  localparam int COUNT_W = 12;

  // ===========================================================================
  // Small timeout fields
  // ===========================================================================
  // Every timeout field is 0 or 1, so a waiting state times out within 256
  // cycles. The other profile fields are free.
  profile_t profile;

  always_comb begin
    profile          = i_profile;
    profile.to_sd    = 8'(i_small_timeouts[0]);
    profile.to_vga   = 8'(i_small_timeouts[1]);
    profile.to_cdr   = 8'(i_small_timeouts[2]);
    profile.to_adapt = 8'(i_small_timeouts[3]);
  end

  // The rate changes only while the unit is in reset
  logic  rst_n_r;
  rate_e rate_r;

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
    rate_r  <= i_rate;
  end

  m_rate_stable :
  assume property (@(posedge i_clk) !(i_rst_n && rst_n_r) || i_rate == rate_r);

  snap_cmd_t                   snap;
  logic                        load;
  logic                        search;
  logic      [SEQ_STATE_W-1:0] state;
  logic                        timeout_event;

  nt_seq u_seq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rate          (i_rate),
      .i_enable        (i_enable),
      .i_restart       (i_restart),
      .i_clear         (i_clear),
      .i_profile       (profile),
      .i_max_rollback  (i_max_rollback),
      .i_search_en     (i_search_en),
      .i_search_tries  (i_search_tries),
      .i_preset        (i_preset),
      .i_vga_code      (i_vga_code),
      .i_committed_vga (i_committed_vga),
      .i_manual_cdr_en (i_manual_cdr_en),
      .i_manual_track  (i_manual_track),
      .i_manual_adapt  (i_manual_adapt),
      .i_manual_slice  (i_manual_slice),
      .i_sig_det       (i_sig_det),
      .i_loop_lock     (i_loop_lock),
      .i_cdr_lock      (i_cdr_lock),
      .i_diverged      (i_diverged),
      .i_vga_settled   (i_vga_settled),
      .i_mse           (i_mse),
      .i_mse_valid     (i_mse_valid),
      .i_mse_limit     (i_mse_limit),
      .i_mse_win       (i_mse_win),
      .i_lock_win      (i_lock_win),
      .i_sd_win        (i_sd_win),
      .o_cdr_en        (),
      .o_cdr_track     (),
      .o_hold          (),
      .o_adapt_en      (),
      .o_adapt_stage   (),
      .o_vga_en        (),
      .o_slice_adapt_en(),
      .o_snap          (snap),
      .o_preset_load   (load),
      .o_search        (search),
      .o_link_up       (),
      .o_state         (state),
      .o_rollbacks     (),
      .o_fallbacks     (),
      .o_timeouts      (),
      .o_timeout_event (timeout_event),
      .o_link_event    ()
  );

  // ===========================================================================
  // Time in one visit of a state
  // ===========================================================================
  // A visit ends at a change of state, a timeout, a restore, fallback or
  // preset load (each re-enters its state) and a host restart. The count is the number of
  // cycles since the visit began.
  logic [SEQ_STATE_W-1:0] state_r;
  logic [    COUNT_W-1:0] stay_r;
  logic [    COUNT_W-1:0] stay;
  logic [            1:0] los_r;
  logic                   visit_ends;

  assign visit_ends = state != state_r || timeout_event || snap.restore || snap.fallback
      || load || i_restart;

  assign stay = (visit_ends || state == S_IDLE) ? '0 : stay_r;

  always_ff @(posedge i_clk) begin
    state_r <= state;
    if (!i_rst_n || visit_ends || state == S_IDLE) begin
      stay_r <= '0;
    end else if (stay_r != '1) begin
      stay_r <= stay_r + 1'b1;
    end
    if (!i_rst_n || state != S_TRACK || i_sig_det) begin
      los_r <= '0;
    end else if (los_r != '1) begin
      los_r <= los_r + 1'b1;
    end
  end

  // ===========================================================================
  // Tries at one preset
  // ===========================================================================
  // A restore into CDR or STAGE0, or into VGA decided in VGA or CDR, is a
  // failed try, seen one cycle after its decision. tries_r counts them as the
  // rules count T, so in the cycle of a restore it holds T of the decision
  // cycle.
  localparam int TRIES_W = 2;

  logic               search_r;
  logic [TRIES_W-1:0] tries_wanted_r;
  logic [TRIES_W-1:0] tries_r;
  logic [TRIES_W-1:0] design_tries_r;
  logic               fit_restore;
  logic               try_restore;
  logic [  TRIES_W:0] tries_wanted;

  assign fit_restore = snap.restore && state == S_VGA && (state_r == S_VGA || state_r == S_CDR);
  assign try_restore = fit_restore || (snap.restore && (state == S_CDR || state == S_STAGE0));
  assign tries_wanted = (tries_wanted_r == '0) ? (TRIES_W + 1)'(1) : (TRIES_W + 1)'(tries_wanted_r);

  always_ff @(posedge i_clk) begin
    search_r       <= search;
    tries_wanted_r <= i_search_tries;
    design_tries_r <= u_seq.tries_r;
    if (!i_rst_n || load || !search_r) begin
      tries_r <= '0;
    end else if (try_restore && tries_r != '1) begin
      tries_r <= tries_r + 1'b1;
    end
  end

  // ===========================================================================
  // Fit rejections in a row
  // ===========================================================================
  // A rollback decided in VGA can only be a fit rejection, because a loss of
  // signal there leaves for LOS and the VGA timeout for CDR. A rollback
  // decided in CDR is a fit rejection unless it comes with a timeout. A load
  // seen with a CDR timeout or a decision in the stages or TRACK is a try of
  // another kind, and so is a restore into CDR or STAGE0 decided while
  // searching. fits_r counts as the rules count F, one cycle behind the
  // design.
  localparam int FITS_W = 3;
  localparam logic [FITS_W-1:0] FIT_ROUND = FITS_W'(3);

  logic              rollback_seen;
  logic              fit_seen;
  logic              other_load_seen;
  logic              other_try_seen;
  logic [FITS_W-1:0] fits_r;
  logic [FITS_W-1:0] design_fits_r;

  assign rollback_seen = load || snap.restore || snap.fallback;
  assign fit_seen = rollback_seen && (state_r == S_VGA || (state_r == S_CDR && !timeout_event));
  assign other_load_seen = load
      && (state_r inside {S_STAGE0, S_STAGE1, S_TRACK} || (state_r == S_CDR && timeout_event));
  assign other_try_seen = other_load_seen
      || (search_r && snap.restore && (state == S_CDR || state == S_STAGE0));

  always_ff @(posedge i_clk) begin
    design_fits_r <= FITS_W'(u_seq.fit_count_r);
    if (!i_rst_n || state == S_IDLE || state == S_RESET) begin
      fits_r <= '0;
    end else if (fit_seen && load) begin
      fits_r <= fits_r + 1'b1;
    end else if (other_try_seen && fits_r != FIT_ROUND) begin
      fits_r <= '0;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Checks start after the first reset.
  logic checking_r = 1'b0;
  logic check_r = 1'b0;
  logic check;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) checking_r <= 1'b1;
    check_r <= check;
  end

  assign check = checking_r && i_rst_n;

  a_reset_leaves :
  assert property (@(posedge i_clk) !(check && state == S_RESET) || stay <= COUNT_W'(DRAIN_CYCLES));

  a_waiting_leaves :
  assert property (@(posedge i_clk)
      !(check && state != S_IDLE && state != S_RESET && state != S_TRACK)
      || stay <= COUNT_W'(WAIT_BOUND));

  // Strengthening for induction: the visit count trails the state timer,
  // and the state holds one of the nine encodings of the States table
  a_stay_below_timer :
  assert property (@(posedge i_clk) !check || COUNT_W'(stay) < u_seq.timer_r);

  a_state_legal :
  assert property (@(posedge i_clk) !check || state <= S_LOS);

  a_track_leaves_on_loss :
  assert property (@(posedge i_clk) !check || los_r <= 2'd1);

  // A preset load restarts the lane at signal detect
  a_load_restarts :
  assert property (@(posedge i_clk) !(check && load) || state == S_SIGDET);

  // A failed try restores only below the number of tries, so the ladder
  // moves on after at most three tries at one preset
  a_try_restore_allowed :
  assert property (@(posedge i_clk)
      !(check && check_r && search_r && try_restore)
      || (TRIES_W + 1)'(tries_r) + 1'b1 < tries_wanted);

  a_tries_at_most_two :
  assert property (@(posedge i_clk) !check || tries_r <= TRIES_W'(2));

  // Strengthening for induction: the count of the rules equals the design's
  a_tries_match :
  assert property (@(posedge i_clk) !(check && check_r) || tries_r == design_tries_r);

  // A fit rejection only while searching with the check on, and at most one
  // round of them in a row, so the search always comes back to a CDR attempt
  a_fit_allowed :
  assert property (@(posedge i_clk)
      !(check && check_r && fit_seen) || (search_r && fits_r != FIT_ROUND));

  a_fits_at_most_round :
  assert property (@(posedge i_clk) !check || fits_r <= FIT_ROUND);

  a_fits_match :
  assert property (@(posedge i_clk) !(check && check_r) || fits_r == design_fits_r);

endmodule
