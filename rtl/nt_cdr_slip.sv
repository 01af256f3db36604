// =============================================================================
// nt_cdr_slip.sv : CDR slip detector for frequency acquisition
// =============================================================================

module nt_cdr_slip
  import nt_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  rate_e                     i_rate,
    input  logic signed [ VOTE_W-1:0] i_vote,
    input  logic                      i_update,
    input  logic                      i_clear,
    input  logic        [        2:0] i_step,
    input  logic        [        2:0] i_thr,
    output logic signed [INTEG_W-1:0] o_step
);

  // ===========================================================================
  // Widths and limits
  // ===========================================================================
  localparam int COUNT_W = 12;
  localparam int THR_SHIFT = 3;
  localparam int STEP_BASE = 17;
  localparam int LONG_W = COUNT_W + 3;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // ===========================================================================
  // Vote class
  // ===========================================================================
  logic signed [ VOTE_W-1:0] threshold;
  logic                      lobe_pos;
  logic                      lobe_neg;
  logic                      in_lobe;
  logic                      acquire;

  logic                      seen_r;
  logic                      neg_r;
  logic        [COUNT_W-1:0] lobe_r;
  logic        [COUNT_W-1:0] quiet_r;
  logic        [COUNT_W-1:0] previous_r;

  // Doubled in R212 against the vote of twice the symbols
  assign threshold = VOTE_W'({i_thr, THR_SHIFT'(0)}) <<< (i_rate == RATE_R212);
  assign lobe_pos  = i_vote >= threshold;
  assign lobe_neg  = !lobe_pos && i_vote <= -threshold;
  assign in_lobe   = lobe_pos || lobe_neg;
  assign acquire   = i_update && !i_clear;

  // ===========================================================================
  // Change of lobe and step
  // ===========================================================================
  logic                      change;
  logic                      same;
  logic                      long_enough;
  logic                      short_enough;
  logic                      fire;
  logic                      merge;
  logic        [ LONG_W-1:0] lobe_span;
  logic        [  COUNT_W:0] lobe_sum;
  logic        [COUNT_W-1:0] lobe_nxt;
  logic        [COUNT_W-1:0] quiet_inc;
  logic signed [INTEG_W-1:0] magnitude;

  assign change       = in_lobe && seen_r && (neg_r != lobe_neg);
  assign same         = in_lobe && seen_r && (neg_r == lobe_neg);
  assign lobe_span    = LONG_W'(lobe_r) << 3;
  assign long_enough  = quiet_r > previous_r;
  assign short_enough = LONG_W'(quiet_r) <= lobe_span;
  assign fire         = acquire && change && (i_step != '0) && long_enough && short_enough;
  assign merge        = same && (quiet_r <= (lobe_r >> 1));
  assign lobe_sum     = (COUNT_W + 1)'(lobe_r) + (COUNT_W + 1)'(quiet_r) + 1'b1;
  assign lobe_nxt     = lobe_sum[COUNT_W] ? COUNT_MAX : lobe_sum[COUNT_W-1:0];
  assign quiet_inc    = (quiet_r == COUNT_MAX) ? COUNT_MAX : quiet_r + 1'b1;

  // A late slip enters the positive lobe and lowers I
  assign magnitude    = INTEG_W'(1) <<< (STEP_BASE + int'(i_step));

  always_comb begin
    o_step = '0;
    if (fire) begin
      o_step = lobe_neg ? magnitude : -magnitude;
    end
  end

  // ===========================================================================
  // Lobe and quiet counts
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      seen_r     <= 1'b0;
      neg_r      <= 1'b0;
      lobe_r     <= '0;
      quiet_r    <= '0;
      previous_r <= COUNT_MAX;
    end else if (i_update) begin
      if (!in_lobe) begin
        quiet_r <= quiet_inc;
      end else begin
        if (change) begin
          previous_r <= quiet_r;
        end
        lobe_r  <= merge ? lobe_nxt : COUNT_W'(1);
        seen_r  <= 1'b1;
        neg_r   <= lobe_neg;
        quiet_r <= '0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_slip_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !acquire |-> o_step == '0);

  a_slip_sign :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_step != '0 |-> (o_step > 0) == lobe_neg);

  a_slip_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear |=> !seen_r && lobe_r == '0 && quiet_r == '0 && previous_r == COUNT_MAX);
`endif

endmodule
