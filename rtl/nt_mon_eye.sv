// =============================================================================
// nt_mon_eye.sv : 64-bin FFE output eye scanner
// =============================================================================

module nt_mon_eye
  import nt_pkg::*;
  import nt_regs_pkg::N_EYE;
  import nt_regs_pkg::EYE_IDX_W;
  import nt_regs_pkg::DATA_W;
  import nt_regs_pkg::word_t;
#(
    parameter  int N_SYM   = NT_SYMS,
    localparam int DWELL_W = 4
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  rate_e                  i_rate,
    input  ffe_out_t [  N_SYM-1:0] i_y,
    input  logic                   i_valid,
    input  logic                   i_enable,
    input  logic     [DWELL_W-1:0] i_dwell,
    input  logic                   i_clr,
    output word_t    [  N_EYE-1:0] o_eye
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int BIN_W = EYE_IDX_W;
  localparam int BIN_SHIFT = Y_W - BIN_W;
  localparam int DWELL_BASE = 4;
  localparam int EXP_W = 5;
  localparam int CYCLE_W = (1 << DWELL_W) - 1 + DWELL_BASE;
  localparam int GROUP = 16;
  localparam int N_GROUP = N_SYM / GROUP;
  localparam int GROUP_W = $clog2(GROUP + 1);
  localparam int TOTAL_W = $clog2(N_SYM + 1);
  localparam int ACC_W = TOTAL_W + CYCLE_W;
  localparam int HALF_SYM = N_SYM / 2;

  logic rate_r212;

  assign rate_r212 = (i_rate == RATE_R212);

  // ===========================================================================
  // Dwell window and bin
  // ===========================================================================
  // The exponent is read in the first cycle of each window and kept to its
  // end. A clear or a disabled scanner restarts from bin 0.
  logic               run;
  logic [CYCLE_W-1:0] cycle_r;
  logic [  EXP_W-1:0] exp_r;
  logic [  EXP_W-1:0] exp_now;
  logic               first;
  logic               last;
  logic [  BIN_W-1:0] bin_r;

  assign run     = i_enable && !i_clr;
  assign first   = cycle_r == '0;
  assign exp_now = first ? EXP_W'(i_dwell) + EXP_W'(DWELL_BASE) : exp_r;
  assign last    = cycle_r == CYCLE_W'((64'd1 << exp_now) - 64'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
      exp_r   <= EXP_W'(DWELL_BASE);
      bin_r   <= '0;
    end else if (!run) begin
      cycle_r <= '0;
      bin_r   <= '0;
    end else begin
      exp_r   <= exp_now;
      cycle_r <= last ? '0 : cycle_r + 1'b1;
      bin_r   <= last ? bin_r + 1'b1 : bin_r;
    end
  end

  // ===========================================================================
  // Stage 1: bin hits counted in groups
  // ===========================================================================
  // Offsetting y by 512 only inverts its sign bit, so the bin of a sample is
  // its top six bits with the sign inverted. Inactive symbols never hit.
  logic [N_GROUP-1:0][GROUP_W-1:0] group_nxt;
  logic [N_GROUP-1:0][GROUP_W-1:0] group1_r;
  logic                            first1_r;
  logic                            last1_r;
  logic [  BIN_W-1:0]              bin1_r;
  logic [  EXP_W-1:0]              exp1_r;

  always_comb begin
    for (int g = 0; g < N_GROUP; g++) begin
      group_nxt[g] = '0;
      for (int i = 0; i < GROUP; i++) begin
        logic [BIN_W-1:0] bin;
        bin = {~i_y[g*GROUP+i][Y_W-1], i_y[g*GROUP+i][Y_W-2:BIN_SHIFT]};
        group_nxt[g] = group_nxt[g] + GROUP_W'(bin == bin_r && (g * GROUP + i < HALF_SYM || rate_r212));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group1_r <= '0;
      first1_r <= 1'b0;
      last1_r  <= 1'b0;
      bin1_r   <= '0;
      exp1_r   <= '0;
    end else begin
      group1_r <= (run && i_valid) ? group_nxt : '0;
      first1_r <= run && first;
      last1_r  <= run && last;
      bin1_r   <= bin_r;
      exp1_r   <= exp_now;
    end
  end

  // ===========================================================================
  // Stage 2: word count
  // ===========================================================================
  logic [TOTAL_W-1:0] word_nxt;
  logic [TOTAL_W-1:0] word2_r;
  logic               first2_r;
  logic               last2_r;
  logic [  BIN_W-1:0] bin2_r;
  logic [  EXP_W-1:0] exp2_r;

  always_comb begin
    word_nxt = '0;
    for (int g = 0; g < N_GROUP; g++) begin
      word_nxt = word_nxt + TOTAL_W'(group1_r[g]);
    end
  end

  // A clear drops the windows still in the pipeline, so no count from before
  // the clear reaches the cleared table.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word2_r  <= '0;
      first2_r <= 1'b0;
      last2_r  <= 1'b0;
      bin2_r   <= '0;
      exp2_r   <= '0;
    end else begin
      word2_r  <= word_nxt;
      first2_r <= first1_r;
      last2_r  <= last1_r && !i_clr;
      bin2_r   <= bin1_r;
      exp2_r   <= exp1_r;
    end
  end

  // ===========================================================================
  // Stage 3: window accumulator and table
  // ===========================================================================
  logic [ACC_W-1:0]            acc_r;
  logic [ACC_W-1:0]            acc_sum;
  logic [N_EYE-1:0][ACC_W-1:0] table_r;

  assign acc_sum = (first2_r ? '0 : acc_r) + ACC_W'(word2_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
    end else begin
      acc_r <= acc_sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      table_r <= '0;
    end else if (last2_r) begin
      table_r[bin2_r] <= acc_sum;
    end
  end

  always_comb begin
    for (int b = 0; b < N_EYE; b++) begin
      o_eye[b] = DATA_W'(table_r[b]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (N_SYM % (2 * GROUP) == 0 && (1 << BIN_W) == N_EYE && ACC_W <= DATA_W)
    else $fatal(1, "eye scanner sizes do not fit the word or the table");
  end

  a_bin_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bin_r == $past(
      bin_r
  ) || bin_r == $past(
      bin_r
  ) + 1'b1 || bin_r == '0);

  a_bin_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run && !last |=> bin_r == $past(bin_r));

  a_window_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cycle_r <= CYCLE_W'((64'd1 << exp_r) - 64'd1)
                   || cycle_r == '0);

  a_acc_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      last2_r |-> acc_sum <= (rate_r212 ? ACC_W'(N_SYM) : ACC_W'(HALF_SYM)) << exp2_r);

  a_store_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clr |=> o_eye == '0);

  a_eye_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_eye));
`endif

endmodule
