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
  localparam int BLOCK_W = VOTE_W + WIN_BASE + 1;
  localparam int DELTA_W = INTEG_W + 1;
  localparam int MOV_SHIFT = 12;
  localparam int MEASURE_W = 8;
  localparam logic [MEASURE_W-1:0] MEASURE_MAX = '1;
  localparam logic [WIN_BASE-1:0] BLOCK_END = '1;

  // ===========================================================================
  // Window and block accumulation
  // ===========================================================================
  // The balance is taken over blocks of 2^WIN_BASE counted cycles, so that a
  // loop slipping through a whole UI within one window cannot average its
  // votes to zero.
  logic                      counted;
  logic        [  EXP_W-1:0] window_exp;
  logic        [COUNT_W-1:0] window_mask;
  logic                      first;
  logic                      last;
  logic                      block_first;
  logic                      block_last;
  logic signed [BLOCK_W-1:0] block_sum;

  logic        [COUNT_W-1:0] count_r;
  logic signed [BLOCK_W-1:0] sum_r;
  logic signed [INTEG_W-1:0] start_r;

  assign counted     = i_valid && i_enable;
  assign window_exp  = EXP_W'(i_win) + EXP_W'(WIN_BASE);
  assign window_mask = COUNT_W'(((COUNT_W + 1)'(1) << window_exp) - 1'b1);
  assign first       = count_r == '0;
  assign last        = (count_r & window_mask) == window_mask;
  assign block_first = count_r[WIN_BASE-1:0] == '0;
  assign block_last  = count_r[WIN_BASE-1:0] == BLOCK_END;
  assign block_sum   = (block_first ? BLOCK_W'(0) : sum_r) + BLOCK_W'(i_vote);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      count_r <= '0;
      sum_r   <= '0;
      start_r <= '0;
    end else if (counted) begin
      count_r <= last ? '0 : count_r + 1'b1;
      sum_r   <= block_sum;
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
  logic                        block_done_r;
  logic                        done_r;
  logic signed [  BLOCK_W-1:0] block_sum_r;
  logic        [  BLOCK_W-1:0] block_abs;
  logic        [  BLOCK_W-1:0] block_shifted;
  logic        [MEASURE_W-1:0] block_balance;
  logic        [MEASURE_W-1:0] peak_nxt;
  logic signed [  DELTA_W-1:0] delta_nxt;

  logic        [MEASURE_W-1:0] peak_r;
  logic                        measured_r;
  logic        [MEASURE_W-1:0] balance_r;
  logic signed [  DELTA_W-1:0] delta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      block_done_r <= 1'b0;
      done_r       <= 1'b0;
      block_sum_r  <= '0;
    end else begin
      block_done_r <= counted && block_last;
      done_r       <= counted && last;
      if (counted && block_last) begin
        block_sum_r <= block_sum;
      end
    end
  end

  // Largest block balance
  assign block_abs = block_sum_r < 0 ? -block_sum_r : block_sum_r;
  assign block_shifted = block_abs >> WIN_BASE;
  assign block_balance = (block_shifted > BLOCK_W'(MEASURE_MAX)) ? MEASURE_MAX :
      MEASURE_W'(block_shifted);
  assign peak_nxt = (block_balance > peak_r) ? block_balance : peak_r;
  assign delta_nxt = DELTA_W'(i_integ) - DELTA_W'(start_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      peak_r     <= '0;
      measured_r <= 1'b0;
      balance_r  <= '0;
      delta_r    <= '0;
    end else begin
      measured_r <= done_r;
      if (block_done_r) begin
        peak_r <= done_r ? '0 : peak_nxt;
      end
      if (done_r) begin
        balance_r <= peak_nxt;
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

  assign movement_abs = delta_r < 0 ? -delta_r : delta_r;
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
