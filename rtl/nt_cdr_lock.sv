// =============================================================================
// nt_cdr_lock.sv : CDR lock detector
// =============================================================================

module nt_cdr_lock
  import nt_pkg::*;
#(
    parameter  int EYE_SYMS = 32,
    localparam int EYE_W    = $clog2(EYE_SYMS + 1)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  rate_e                     i_rate,
    input  logic signed [ VOTE_W-1:0] i_vote,
    input  logic        [  EYE_W-1:0] i_eye,
    input  logic                      i_valid,
    input  logic                      i_enable,
    input  logic signed [INTEG_W-1:0] i_integ,
    input  logic        [        7:0] i_bal_lock,
    input  logic        [        7:0] i_bal_unlock,
    input  logic        [        7:0] i_mov_lock,
    input  logic        [        7:0] i_mov_unlock,
    input  logic        [        3:0] i_win,
    input  logic                      i_eye_on,
    input  logic        [        7:0] i_eye_lock,
    input  logic        [        7:0] i_eye_unlock,
    output logic                      o_loop_lock,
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
  localparam int BALANCE_W = VOTE_W;
  localparam logic [MEASURE_W-1:0] MEASURE_MAX = '1;
  localparam logic [WIN_BASE-1:0] BLOCK_END = '1;
  localparam int EYE_SUM_W = EYE_W + WIN_BASE;
  localparam int EYE_SHIFT = $clog2(EYE_SYMS) - WIN_BASE;
  localparam int BAL_SHIFT_R212 = 2;
  localparam int BAL_THR_W = 8 + BAL_SHIFT_R212;

  // ===========================================================================
  // Window and block accumulation
  // ===========================================================================
  // The balance is taken over blocks of 2^WIN_BASE counted cycles, so that a
  // loop slipping through a whole UI within one window cannot average its
  // votes to zero.
  logic                        counted;
  logic        [    EXP_W-1:0] window_exp;
  logic        [  COUNT_W-1:0] window_mask;
  logic                        first;
  logic                        last;
  logic                        block_first;
  logic                        block_last;
  logic signed [  BLOCK_W-1:0] block_sum;
  logic        [EYE_SUM_W-1:0] block_wide;

  logic        [  COUNT_W-1:0] count_r;
  logic signed [  BLOCK_W-1:0] sum_r;
  logic        [EYE_SUM_W-1:0] wide_r;
  logic signed [  INTEG_W-1:0] start_r;

  assign counted     = i_valid && i_enable;
  assign window_exp  = EXP_W'(i_win) + EXP_W'(WIN_BASE);
  assign window_mask = COUNT_W'(((COUNT_W + 1)'(1) << window_exp) - 1'b1);
  assign first       = count_r == '0;
  assign last        = (count_r & window_mask) == window_mask;
  assign block_first = count_r[WIN_BASE-1:0] == '0;
  assign block_last  = count_r[WIN_BASE-1:0] == BLOCK_END;
  assign block_sum   = (block_first ? BLOCK_W'(0) : sum_r) + BLOCK_W'(i_vote);
  assign block_wide  = (block_first ? EYE_SUM_W'(0) : wide_r) + EYE_SUM_W'(i_eye);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      count_r <= '0;
      sum_r   <= '0;
      wide_r  <= '0;
      start_r <= '0;
    end else if (counted) begin
      count_r <= last ? '0 : count_r + 1'b1;
      sum_r   <= block_sum;
      wide_r  <= block_wide;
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
  logic        [EYE_SUM_W-1:0] block_wide_r;
  logic        [  BLOCK_W-1:0] block_abs;
  logic        [  BLOCK_W-1:0] block_shifted;
  logic        [BALANCE_W-1:0] block_balance;
  logic        [EYE_SUM_W-1:0] wide_shifted;
  logic        [MEASURE_W-1:0] block_eye;
  logic        [BALANCE_W-1:0] peak_nxt;
  logic        [MEASURE_W-1:0] eye_peak_nxt;
  logic signed [  DELTA_W-1:0] delta_nxt;

  logic        [BALANCE_W-1:0] peak_r;
  logic        [MEASURE_W-1:0] eye_peak_r;
  logic                        measured_r;
  logic        [BALANCE_W-1:0] balance_r;
  logic        [MEASURE_W-1:0] eye_r;
  logic signed [  DELTA_W-1:0] delta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      block_done_r <= 1'b0;
      done_r       <= 1'b0;
      block_sum_r  <= '0;
      block_wide_r <= '0;
    end else begin
      block_done_r <= counted && block_last;
      done_r       <= counted && last;
      if (counted && block_last) begin
        block_sum_r  <= block_sum;
        block_wide_r <= block_wide;
      end
    end
  end

  // Largest block balance, at most 2^(VOTE_W-1) since V saturates
  assign block_abs = block_sum_r < 0 ? -block_sum_r : block_sum_r;
  assign block_shifted = block_abs >> WIN_BASE;
  assign block_balance = BALANCE_W'(block_shifted);
  assign peak_nxt = (block_balance > peak_r) ? block_balance : peak_r;
  assign delta_nxt = DELTA_W'(i_integ) - DELTA_W'(start_r);

  // Share of wide samples in the block, in 1/256
  assign wide_shifted = block_wide_r >> EYE_SHIFT;
  assign block_eye = (wide_shifted > EYE_SUM_W'(MEASURE_MAX)) ? MEASURE_MAX :
      MEASURE_W'(wide_shifted);
  assign eye_peak_nxt = (block_eye > eye_peak_r) ? block_eye : eye_peak_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      peak_r     <= '0;
      eye_peak_r <= '0;
      measured_r <= 1'b0;
      balance_r  <= '0;
      eye_r      <= '0;
      delta_r    <= '0;
    end else begin
      measured_r <= done_r;
      if (block_done_r) begin
        peak_r     <= done_r ? '0 : peak_nxt;
        eye_peak_r <= done_r ? '0 : eye_peak_nxt;
      end
      if (done_r) begin
        balance_r <= peak_nxt;
        eye_r     <= eye_peak_nxt;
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
  logic [BAL_THR_W-1:0] balance_wide;
  logic [BAL_THR_W-1:0] bal_lock;
  logic [BAL_THR_W-1:0] bal_unlock;
  logic                 loop_good;
  logic                 loop_bad;
  logic                 eye_good;
  logic                 eye_bad;
  logic                 loop_lock_nxt;
  logic                 eye_open_nxt;

  logic                 loop_seen_r;
  logic                 eye_seen_r;
  logic                 loop_lock_r;
  logic                 eye_open_r;
  logic                 lol_r;

  assign movement_abs = delta_r < 0 ? -delta_r : delta_r;
  assign movement_shifted = movement_abs >> MOV_SHIFT;
  assign movement = (movement_shifted > DELTA_W'(MEASURE_MAX)) ? MEASURE_MAX :
      MEASURE_W'(movement_shifted);

  // The balance thresholds are four times larger in R212, twice for the vote
  // of twice the symbols and twice for a PI step of twice the UI fraction. A
  // window that is both good and bad counts as bad.
  assign balance_wide = BAL_THR_W'(balance_r);
  assign bal_lock = (i_rate == RATE_R212) ? {i_bal_lock, BAL_SHIFT_R212'(0)} :
      BAL_THR_W'(i_bal_lock);
  assign bal_unlock = (i_rate == RATE_R212) ? {i_bal_unlock, BAL_SHIFT_R212'(0)} :
      BAL_THR_W'(i_bal_unlock);
  assign loop_bad = balance_wide > bal_unlock || movement > i_mov_unlock;
  assign loop_good = !loop_bad && balance_wide <= bal_lock && movement <= i_mov_lock;
  assign eye_bad = i_eye_on && eye_r > i_eye_unlock;
  assign eye_good = !eye_bad && (!i_eye_on || eye_r <= i_eye_lock);

  // Each flag sets after two good windows in a row and clears after a bad one
  always_comb begin
    loop_lock_nxt = loop_lock_r;
    eye_open_nxt  = eye_open_r;
    if (measured_r) begin
      if (loop_bad) loop_lock_nxt = 1'b0;
      else if (loop_good && loop_seen_r) loop_lock_nxt = 1'b1;
      if (eye_bad) eye_open_nxt = 1'b0;
      else if (eye_good && eye_seen_r) eye_open_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      loop_seen_r <= 1'b0;
      eye_seen_r  <= 1'b0;
      loop_lock_r <= 1'b0;
      eye_open_r  <= 1'b0;
      lol_r       <= 1'b0;
    end else begin
      lol_r <= 1'b0;
      if (measured_r) begin
        loop_seen_r <= loop_good;
        eye_seen_r  <= eye_good;
        loop_lock_r <= loop_lock_nxt;
        eye_open_r  <= eye_open_nxt;
        lol_r       <= loop_lock_r && eye_open_r && !(loop_lock_nxt && eye_open_nxt);
      end
    end
  end

  assign o_loop_lock = loop_lock_r;
  assign o_lock      = loop_lock_r && eye_open_r;
  assign o_lol       = lol_r;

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

  a_balance_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) block_shifted <= BLOCK_W'(1 << (VOTE_W - 1)));

  a_lock_needs_loop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lock |-> o_loop_lock);
`endif

endmodule
