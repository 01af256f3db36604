// =============================================================================
// nt_cdr_lock.sv : CDR lock detector
// =============================================================================

module nt_cdr_lock
  import nt_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic signed [ VOTE_W-1:0] i_vote,
    input  logic                      i_valid,
    input  logic                      i_enable,
    input  logic signed [INTEG_W-1:0] i_integ,
    input  logic        [        7:0] i_bal_lock,
    input  logic        [        7:0] i_bal_unlock,
    input  logic        [        7:0] i_mov_lock,
    input  logic        [        7:0] i_mov_unlock,
    input  logic        [        3:0] i_win,
    output logic                      o_lock,
    output logic                      o_lol
);

  // ===========================================================================
  // Widths and limits
  // ===========================================================================
  localparam int WIN_BASE = 4;
  localparam int WIN_FIELD_MAX = 15;
  localparam int EXP_W = 5;
  localparam int COUNT_W = WIN_FIELD_MAX + WIN_BASE;
  localparam int SUM_W = VOTE_W + COUNT_W + 1;
  localparam int DELTA_W = INTEG_W + 1;
  localparam int MOV_SHIFT = 12;
  localparam int MEASURE_W = 8;
  localparam logic [MEASURE_W-1:0] MEASURE_MAX = '1;

  // ===========================================================================
  // Window accumulation
  // ===========================================================================
  logic                      counted;
  logic        [  EXP_W-1:0] window_exp;
  logic        [COUNT_W-1:0] window_mask;
  logic                      first;
  logic                      last;
  logic signed [  SUM_W-1:0] window_sum;

  logic        [COUNT_W-1:0] count_r;
  logic signed [  SUM_W-1:0] sum_r;
  logic signed [INTEG_W-1:0] start_r;

  assign counted     = i_valid && i_enable;
  assign window_exp  = EXP_W'(i_win) + EXP_W'(WIN_BASE);
  assign window_mask = COUNT_W'(((COUNT_W + 1)'(1) << window_exp) - 1'b1);
  assign first       = count_r == '0;
  assign last        = (count_r & window_mask) == window_mask;
  assign window_sum  = (first ? SUM_W'(0) : sum_r) + SUM_W'(i_vote);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      count_r <= '0;
      sum_r   <= '0;
      start_r <= '0;
    end else if (counted) begin
      count_r <= last ? '0 : count_r + 1'b1;
      sum_r   <= window_sum;
      if (first) begin
        start_r <= i_integ;
      end
    end
  end

  // ===========================================================================
  // Window measures
  // ===========================================================================
  // The integrator at the end of a window is read one cycle after the window's
  // last update, when it is registered.
  logic                        done_r;
  logic signed [    SUM_W-1:0] final_sum_r;
  logic        [    EXP_W-1:0] final_exp_r;
  logic        [    SUM_W-1:0] balance_abs;
  logic        [    SUM_W-1:0] balance_shifted;
  logic        [MEASURE_W-1:0] balance_nxt;
  logic signed [  DELTA_W-1:0] delta_nxt;

  logic                        measured_r;
  logic        [MEASURE_W-1:0] balance_r;
  logic signed [  DELTA_W-1:0] delta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      done_r      <= 1'b0;
      final_sum_r <= '0;
      final_exp_r <= '0;
    end else begin
      done_r <= counted && last;
      if (counted && last) begin
        final_sum_r <= window_sum;
        final_exp_r <= window_exp;
      end
    end
  end

  assign balance_abs = final_sum_r < 0 ? SUM_W'(-final_sum_r) : SUM_W'(final_sum_r);
  assign balance_shifted = balance_abs >> final_exp_r;
  assign balance_nxt = (balance_shifted > SUM_W'(MEASURE_MAX)) ? MEASURE_MAX :
      MEASURE_W'(balance_shifted);
  assign delta_nxt = DELTA_W'(i_integ) - DELTA_W'(start_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      measured_r <= 1'b0;
      balance_r  <= '0;
      delta_r    <= '0;
    end else begin
      measured_r <= done_r;
      if (done_r) begin
        balance_r <= balance_nxt;
        delta_r   <= delta_nxt;
      end
    end
  end

  // ===========================================================================
  // Lock decision
  // ===========================================================================
  logic [  DELTA_W-1:0] movement_abs;
  logic [  DELTA_W-1:0] movement_shifted;
  logic [MEASURE_W-1:0] movement;
  logic                 window_good;
  logic                 window_bad;

  logic                 good_seen_r;
  logic                 lock_r;
  logic                 lol_r;

  assign movement_abs = delta_r < 0 ? DELTA_W'(-delta_r) : DELTA_W'(delta_r);
  assign movement_shifted = movement_abs >> MOV_SHIFT;
  assign movement = (movement_shifted > DELTA_W'(MEASURE_MAX)) ? MEASURE_MAX :
      MEASURE_W'(movement_shifted);

  assign window_good = balance_r <= i_bal_lock && movement <= i_mov_lock;
  assign window_bad = balance_r > i_bal_unlock || movement > i_mov_unlock;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      good_seen_r <= 1'b0;
      lock_r      <= 1'b0;
      lol_r       <= 1'b0;
    end else begin
      lol_r <= 1'b0;
      if (measured_r) begin
        if (window_bad) begin
          good_seen_r <= 1'b0;
          lock_r      <= 1'b0;
          lol_r       <= lock_r;
        end else if (window_good) begin
          good_seen_r <= 1'b1;
          if (good_seen_r) begin
            lock_r <= 1'b1;
          end
        end else begin
          good_seen_r <= 1'b0;
        end
      end
    end
  end

  assign o_lock = lock_r;
  assign o_lol  = lol_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_lol_on_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lol |-> !o_lock && $past(o_lock));

  a_lol_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lol |=> !o_lol);

  a_disable_unlock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |=> !o_lock && !o_lol);

  a_lock_needs_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!o_lock && !measured_r) |=> !o_lock);
`endif

endmodule
