// =============================================================================
// nt_mon_mse.sv : windowed mean squared error
// =============================================================================

module nt_mon_mse
  import nt_pkg::*;
#(
    parameter int N_SYM = NT_SYMS
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  rate_e             i_rate,
    input  err_t  [N_SYM-1:0] i_err,
    input  logic              i_valid,
    input  logic  [      3:0] i_win,
    output logic  [     15:0] o_mse,
    output logic              o_mse_valid
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  // N_MEAN symbols in R106 and twice as many, with one more shift, in R212
  localparam int HALF_SYM = N_SYM / 2;
  localparam int N_MEAN = (HALF_SYM >= 128) ? 128 : HALF_SYM;
  localparam int MEAN_SHIFT = $clog2(N_MEAN);
  localparam int N_USED = 2 * N_MEAN;
  localparam int MAG_W = 8;
  localparam int SQ_W = 2 * MAG_W;
  localparam int GRP = 8;
  localparam int N_PART = N_USED / GRP;
  localparam int PART_W = SQ_W + $clog2(GRP);
  localparam int WORD_W = SQ_W + MEAN_SHIFT + 1;
  localparam int WIN_BASE = 4;
  localparam int EXP_W = 5;
  localparam int COUNT_W = 19;
  localparam int ACC_W = WORD_W + COUNT_W;
  localparam logic [MAG_W-1:0] MAG_MAX = '1;

  if ((1 << MEAN_SHIFT) != N_MEAN || (N_MEAN % GRP) != 0) begin : g_size_check
    $error("nt_mon_mse: the averaged symbol count must be a power of two of at least 8");
  end

  logic rate_r212;

  assign rate_r212 = (i_rate == RATE_R212);

  // ===========================================================================
  // Window
  // ===========================================================================
  // The first window opens with the first valid word. The exponent is read in
  // the first cycle of each window and kept to its end.
  logic               started_r;
  logic               running;
  logic [COUNT_W-1:0] count_r;
  logic [  EXP_W-1:0] exp_r;
  logic [  EXP_W-1:0] exp_now;
  logic               last;

  assign running = started_r || i_valid;
  assign exp_now = (count_r == '0) ? EXP_W'(i_win) + EXP_W'(WIN_BASE) : exp_r;
  assign last    = running && count_r == COUNT_W'((1 << exp_now) - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      count_r   <= '0;
      exp_r     <= EXP_W'(WIN_BASE);
    end else if (running) begin
      started_r <= 1'b1;
      exp_r     <= exp_now;
      count_r   <= last ? '0 : count_r + 1'b1;
    end
  end

  // ===========================================================================
  // Stage 1: clamped magnitudes
  // ===========================================================================
  logic             valid1_r;
  logic             last1_r;
  logic [EXP_W-1:0] exp1_r;
  logic [MAG_W-1:0] mag1_r   [N_USED];

  // In R106 the upper N_MEAN magnitudes are held at zero
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < N_USED; n++) begin
      logic [ERR_W-1:0] mag;
      mag = i_err[n][ERR_W-1] ? ERR_W'(-i_err[n]) : ERR_W'(i_err[n]);
      if (n >= N_MEAN && !rate_r212) begin
        mag1_r[n] <= '0;
      end else begin
        mag1_r[n] <= (mag > ERR_W'(MAG_MAX)) ? MAG_MAX : mag[MAG_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Stage 2: squares
  // ===========================================================================
  logic             valid2_r;
  logic             last2_r;
  logic [EXP_W-1:0] exp2_r;
  logic [ SQ_W-1:0] sq2_r    [N_USED];

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < N_USED; n++) begin
      sq2_r[n] <= SQ_W'(mag1_r[n]) * SQ_W'(mag1_r[n]);
    end
  end

  // ===========================================================================
  // Stage 3: partial sums of eight
  // ===========================================================================
  logic              valid3_r;
  logic              last3_r;
  logic [ EXP_W-1:0] exp3_r;
  logic [PART_W-1:0] part3_r  [N_PART];

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < N_PART; g++) begin
      logic [PART_W-1:0] part;
      part = '0;
      for (int i = 0; i < GRP; i++) begin
        part = part + PART_W'(sq2_r[GRP*g+i]);
      end
      part3_r[g] <= part;
    end
  end

  // ===========================================================================
  // Stage 4: word sum
  // ===========================================================================
  logic              valid4_r;
  logic              last4_r;
  logic [ EXP_W-1:0] exp4_r;
  logic [WORD_W-1:0] word4_r;

  always_ff @(posedge i_clk) begin
    logic [WORD_W-1:0] total;
    total = '0;
    for (int g = 0; g < N_PART; g++) begin
      total = total + WORD_W'(part3_r[g]);
    end
    word4_r <= total;
  end

  // ===========================================================================
  // Control pipeline
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
      valid2_r <= 1'b0;
      valid3_r <= 1'b0;
      valid4_r <= 1'b0;
      last1_r  <= 1'b0;
      last2_r  <= 1'b0;
      last3_r  <= 1'b0;
      last4_r  <= 1'b0;
      exp1_r   <= '0;
      exp2_r   <= '0;
      exp3_r   <= '0;
      exp4_r   <= '0;
    end else begin
      valid1_r <= i_valid;
      valid2_r <= valid1_r;
      valid3_r <= valid2_r;
      valid4_r <= valid3_r;
      last1_r  <= last;
      last2_r  <= last1_r;
      last3_r  <= last2_r;
      last4_r  <= last3_r;
      exp1_r   <= exp_now;
      exp2_r   <= exp1_r;
      exp3_r   <= exp2_r;
      exp4_r   <= exp3_r;
    end
  end

  // ===========================================================================
  // Stage 5: window accumulator and mean
  // ===========================================================================
  logic [ACC_W-1:0] acc_r;
  logic [ACC_W-1:0] acc_sum;
  logic [ACC_W-1:0] mean;
  logic [EXP_W-1:0] mean_shift;
  logic [     15:0] mse_r;
  logic             mse_valid_r;

  assign acc_sum    = acc_r + (valid4_r ? ACC_W'(word4_r) : '0);
  assign mean_shift = exp4_r + EXP_W'(MEAN_SHIFT) + EXP_W'(rate_r212);
  assign mean       = acc_sum >> mean_shift;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r       <= '0;
      mse_r       <= '0;
      mse_valid_r <= 1'b0;
    end else begin
      mse_valid_r <= last4_r;
      if (last4_r) begin
        acc_r <= '0;
        mse_r <= mean[15:0];
      end else begin
        acc_r <= acc_sum;
      end
    end
  end

  assign o_mse       = mse_r;
  assign o_mse_valid = mse_valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_mean_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last4_r |-> mean < ACC_W'(1 << 16));

  a_valid_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mse_valid |=> !o_mse_valid);

  a_mse_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_mse_valid, o_mse}));
`endif

endmodule
