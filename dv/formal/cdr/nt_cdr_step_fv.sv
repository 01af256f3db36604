// =============================================================================
// nt_cdr_step_fv.sv : formal harness for the PI code step
// =============================================================================

module nt_cdr_step_fv
  import nt_pkg::*;
#(
    parameter int N_SYM = 32
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_lane_rst_n,
    input rate_e                 i_rate,
    input err_t      [N_SYM-1:0] i_err,
    input sym_t      [N_SYM-1:0] i_dec,
    input logic                  i_valid,
    input logic                  i_enable,
    input logic                  i_track,
    input logic                  i_hold,
    input logic      [      4:0] i_kp_acq,
    input logic      [      4:0] i_ki_acq,
    input logic      [      4:0] i_kp_trk,
    input logic      [      4:0] i_ki_trk,
    input logic      [      2:0] i_fd_step,
    input logic      [      2:0] i_fd_thr,
    input logic      [      7:0] i_bal_lock,
    input logic      [      7:0] i_bal_unlock,
    input logic      [      7:0] i_mov_lock,
    input logic      [      7:0] i_mov_unlock,
    input logic      [      3:0] i_lock_win,
    input logic      [      7:0] i_eye_thr,
    input logic      [      7:0] i_eye_lock,
    input logic      [      7:0] i_eye_unlock,
    input snap_cmd_t             i_snap
);

  pi_code_t pi_code;
  logic     lane_rst_n;

  // The lane reset is free but always low with the block reset
  assign lane_rst_n = i_rst_n && i_lane_rst_n;

  nt_cdr #(
      .N_SYM(N_SYM)
  ) u_cdr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_lane_rst_n(lane_rst_n),
      .i_rate      (i_rate),
      .i_err       (i_err),
      .i_dec       (i_dec),
      .i_valid     (i_valid),
      .i_enable    (i_enable),
      .i_track     (i_track),
      .i_hold      (i_hold),
      .i_kp_acq    (i_kp_acq),
      .i_ki_acq    (i_ki_acq),
      .i_kp_trk    (i_kp_trk),
      .i_ki_trk    (i_ki_trk),
      .i_fd_step   (i_fd_step),
      .i_fd_thr    (i_fd_thr),
      .i_bal_lock  (i_bal_lock),
      .i_bal_unlock(i_bal_unlock),
      .i_mov_lock  (i_mov_lock),
      .i_mov_unlock(i_mov_unlock),
      .i_lock_win  (i_lock_win),
      .i_eye_thr   (i_eye_thr),
      .i_eye_lock  (i_eye_lock),
      .i_eye_unlock(i_eye_unlock),
      .i_snap      (i_snap),
      .o_pi_code   (pi_code),
      .o_loop_lock (),
      .o_lock      (),
      .o_lol       (),
      .o_integ     (),
      .o_vote      ()
  );

  // ===========================================================================
  // Previous cycle
  // ===========================================================================
  // The harness registers start cleared, so no check looks back past the
  // first cycle. The design itself starts from any state.
  logic     started_r = 1'b0;
  logic     past_run_r = 1'b0;
  logic     past_lane_run_r = 1'b0;
  logic     past_frozen_r = 1'b0;
  pi_code_t past_code_r;
  rate_e    past_rate_r;
  pi_code_t step;

  always_ff @(posedge i_clk) begin
    started_r       <= 1'b1;
    past_run_r      <= i_rst_n;
    past_lane_run_r <= lane_rst_n;
    past_frozen_r   <= i_rst_n && (!i_enable || i_hold || !lane_rst_n);
    past_code_r     <= pi_code;
    past_rate_r     <= i_rate;
  end

  assign step = pi_code - past_code_r;

  // ===========================================================================
  // Properties
  // ===========================================================================
  // The block reset is low in the first cycle only
  always_comb begin
    if (!started_r) begin
      u_block_reset : assume (!i_rst_n);
    end else begin
      u_block_run : assume (i_rst_n);
    end
  end

  // The rate is free, and changes only in the lane reset
  always_comb begin
    if (past_lane_run_r && lane_rst_n) begin
      u_rate : assume (i_rate == past_rate_r);
    end
  end

  always_comb begin
    if (past_run_r) begin
      a_step : assert (step == 7'd0 || step == 7'd1 || step == 7'd127);
    end
    if (past_frozen_r) begin
      a_frozen : assert (step == 7'd0);
    end
  end

endmodule
