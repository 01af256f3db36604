// =============================================================================
// nt_cdr.sv : baud-rate clock recovery
// =============================================================================

module nt_cdr
  import nt_pkg::*;
#(
    parameter int N_SYM = NT_SYMS
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_lane_rst_n,
    input  rate_e                     i_rate,
    input  err_t        [  N_SYM-1:0] i_err,
    input  sym_t        [  N_SYM-1:0] i_dec,
    input  logic                      i_valid,
    input  logic                      i_enable,
    input  logic                      i_track,
    input  logic                      i_hold,
    input  logic        [        4:0] i_kp_acq,
    input  logic        [        4:0] i_ki_acq,
    input  logic        [        4:0] i_kp_trk,
    input  logic        [        4:0] i_ki_trk,
    input  logic        [        2:0] i_fd_step,
    input  logic        [        2:0] i_fd_thr,
    input  logic        [        7:0] i_bal_lock,
    input  logic        [        7:0] i_bal_unlock,
    input  logic        [        7:0] i_mov_lock,
    input  logic        [        7:0] i_mov_unlock,
    input  logic        [        3:0] i_lock_win,
    input  logic        [        7:0] i_eye_thr,
    input  logic        [        7:0] i_eye_lock,
    input  logic        [        7:0] i_eye_unlock,
    input  snap_cmd_t                 i_snap,
    output pi_code_t                  o_pi_code,
    output logic                      o_loop_lock,
    output logic                      o_lock,
    output logic                      o_lol,
    output logic signed [INTEG_W-1:0] o_integ,
    output logic signed [ VOTE_W-1:0] o_vote
);

  // Wider groups shorten the sum stage where the active half allows them.
  // The eye symbols are active in both rates.
  localparam int HALF = N_SYM / 2;
  localparam int GROUP = (HALF % 32 == 0) ? 32 : 16;
  localparam int N_GROUP = N_SYM / GROUP;
  localparam int GROUP_W = $clog2(GROUP) + 2;
  localparam int EYE_SYMS = (HALF < 32) ? HALF : 32;
  localparam int EYE_W = $clog2(EYE_SYMS + 1);

  logic signed [N_GROUP-1:0][GROUP_W-1:0] group;
  logic                                   group_valid;
  logic                                   vote_valid;
  logic        [  EYE_W-1:0]              eye_count;

  // ===========================================================================
  // Vote stage
  // ===========================================================================
  nt_cdr_vote #(
      .N_SYM(N_SYM),
      .GROUP(GROUP)
  ) u_vote (
      .i_clk  (i_clk),
      .i_rst_n(i_lane_rst_n),
      .i_rate (i_rate),
      .i_err  (i_err),
      .i_dec  (i_dec),
      .i_valid(i_valid),
      .o_group(group),
      .o_valid(group_valid)
  );

  // ===========================================================================
  // Sum stage and loop filter
  // ===========================================================================
  nt_cdr_loop #(
      .N_SYM(N_SYM),
      .GROUP(GROUP)
  ) u_loop (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_lane_rst_n(i_lane_rst_n),
      .i_rate      (i_rate),
      .i_group     (group),
      .i_valid     (group_valid),
      .i_enable    (i_enable),
      .i_track     (i_track),
      .i_hold      (i_hold),
      .i_kp_acq    (i_kp_acq),
      .i_ki_acq    (i_ki_acq),
      .i_kp_trk    (i_kp_trk),
      .i_ki_trk    (i_ki_trk),
      .i_fd_step   (i_fd_step),
      .i_fd_thr    (i_fd_thr),
      .i_lock      (o_loop_lock),
      .i_snap      (i_snap),
      .o_pi_code   (o_pi_code),
      .o_integ     (o_integ),
      .o_vote      (o_vote),
      .o_vote_valid(vote_valid)
  );

  // ===========================================================================
  // Eye count, aligned with the update stage
  // ===========================================================================
  nt_cdr_eye #(
      .N_SYM   (N_SYM),
      .EYE_SYMS(EYE_SYMS)
  ) u_eye (
      .i_clk  (i_clk),
      .i_rst_n(i_lane_rst_n),
      .i_err  (i_err),
      .i_thr  (i_eye_thr),
      .o_count(eye_count)
  );

  // ===========================================================================
  // Lock detector
  // ===========================================================================
  nt_cdr_lock #(
      .EYE_SYMS(EYE_SYMS)
  ) u_lock (
      .i_clk       (i_clk),
      .i_rst_n     (i_lane_rst_n),
      .i_rate      (i_rate),
      .i_vote      (o_vote),
      .i_eye       (eye_count),
      .i_valid     (vote_valid),
      .i_enable    (i_enable),
      .i_integ     (o_integ),
      .i_bal_lock  (i_bal_lock),
      .i_bal_unlock(i_bal_unlock),
      .i_mov_lock  (i_mov_lock),
      .i_mov_unlock(i_mov_unlock),
      .i_win       (i_lock_win),
      .i_eye_on    (i_eye_thr != '0),
      .i_eye_lock  (i_eye_lock),
      .i_eye_unlock(i_eye_unlock),
      .o_loop_lock (o_loop_lock),
      .o_lock      (o_lock),
      .o_lol       (o_lol)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (N_SYM % 32 == 0)
    else $fatal(1, "N_SYM must be a multiple of 32");
  end

  // The rate changes only in the lane reset
  a_rate_stable :
  assert property (@(posedge i_clk) i_lane_rst_n && $past(i_lane_rst_n) |-> $stable(i_rate));

  a_lane_in_block_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !i_lane_rst_n);

  a_pi_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_pi_code));

  a_status_known :
  assert property (@(posedge i_clk) disable iff (!i_lane_rst_n) !$isunknown(
      {o_loop_lock, o_lock, o_lol}
  ));
`endif

endmodule
