// =============================================================================
// nt_mon_snr.sv : SNR estimate from MSE and level power
// =============================================================================

module nt_mon_snr
  import nt_pkg::*;
  import nt_regs_pkg::MSE_W;
  import nt_regs_pkg::SNR_W;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic   [    MSE_W-1:0] i_mse,
    input  logic                   i_mse_valid,
    input  level_t [NT_LEVELS-1:0] i_level,
    output logic   [    SNR_W-1:0] o_snr
);

  // ===========================================================================
  // Sizes and constants
  // ===========================================================================
  localparam int MAG_W = LVL_W;
  localparam int SQ_W = 2 * MAG_W - 1;
  localparam int POW_W = SQ_W + $clog2(NT_LEVELS);
  localparam int LOG_IN_W = POW_W;
  localparam int POS_W = $clog2(LOG_IN_W);
  localparam int MAN_W = 7;
  localparam int FRAC_W = 8;
  localparam int LOG_W = POS_W + FRAC_W;
  localparam int DIFF_W = LOG_W + 2;
  localparam int SCALE_W = 14;
  localparam int PROD_W = DIFF_W + SCALE_W + 1;
  localparam int SCALE_SHIFT = 16;

  // Psig is the mean of the four squared levels, a shift of log2(4) bits
  localparam logic signed [DIFF_W-1:0] MEAN_LOG = DIFF_W'($clog2(NT_LEVELS) << FRAC_W);

  // 160 log10(2) 2^16 / 2^8, rounded: 1/256 bit of log2 to 1/16 dB
  localparam logic [SCALE_W-1:0] SCALE = SCALE_W'(12330);

  localparam logic [SNR_W-1:0] SNR_INFINITE = '1;

  // ===========================================================================
  // Mantissa table
  // ===========================================================================
  // Entry m is round(2^8 log2(1 + m / 2^7)). The fraction is formed by
  // repeated squaring with eight guard bits and rounded once at the end.
  localparam int GUARD_W = 8;
  localparam int POINT = 30;

  typedef logic [(1<<MAN_W)-1:0][FRAC_W-1:0] log_table_t;

  function automatic log_table_t make_log_table();
    log_table_t table_out;
    for (int m = 0; m < (1 << MAN_W); m++) begin
      longint unsigned value;
      longint unsigned frac;
      value = (longint'(1 << MAN_W) + longint'(m)) << (POINT - MAN_W);
      frac  = 0;
      for (int b = 0; b < FRAC_W + GUARD_W; b++) begin
        value = (value * value) >> POINT;
        frac  = frac << 1;
        if (value >= (longint'(2) << POINT)) begin
          frac  = frac | 1;
          value = value >> 1;
        end
      end
      table_out[m] = FRAC_W'((frac + (longint'(1) << (GUARD_W - 1))) >> GUARD_W);
    end
    return table_out;
  endfunction

  localparam log_table_t LOG_TABLE = make_log_table();

  // ===========================================================================
  // Stage 1: capture and squares
  // ===========================================================================
  logic [    MSE_W-1:0]           mse1_r;
  logic [NT_LEVELS-1:0][SQ_W-1:0] sq1_r;
  logic                           valid1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mse1_r   <= '0;
      sq1_r    <= '0;
      valid1_r <= 1'b0;
    end else begin
      valid1_r <= i_mse_valid;
      if (i_mse_valid) begin
        mse1_r <= i_mse;
        for (int q = 0; q < NT_LEVELS; q++) begin
          logic [MAG_W-1:0] mag;
          mag = i_level[q][LVL_W-1] ? MAG_W'(-i_level[q]) : MAG_W'(i_level[q]);
          sq1_r[q] <= SQ_W'(mag) * SQ_W'(mag);
        end
      end
    end
  end

  // ===========================================================================
  // Stage 2: signal power
  // ===========================================================================
  logic [MSE_W-1:0] mse2_r;
  logic [POW_W-1:0] power2_r;
  logic             valid2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mse2_r   <= '0;
      power2_r <= '0;
      valid2_r <= 1'b0;
    end else begin
      logic [POW_W-1:0] power;
      power = '0;
      for (int q = 0; q < NT_LEVELS; q++) begin
        power = power + POW_W'(sq1_r[q]);
      end
      valid2_r <= valid1_r;
      if (valid1_r) begin
        mse2_r   <= mse1_r;
        power2_r <= power;
      end
    end
  end

  // ===========================================================================
  // Stage 3: leading one and mantissa
  // ===========================================================================
  typedef struct packed {
    logic [POS_W-1:0] pos;
    logic [MAN_W-1:0] man;
  } norm_t;

  // Zero normalizes to position 0 and mantissa 0, so its log is 0
  function automatic norm_t normalize(input logic [LOG_IN_W-1:0] value);
    norm_t result;
    result.pos = '0;
    for (int i = 0; i < LOG_IN_W; i++) begin
      if (value[i]) begin
        result.pos = POS_W'(i);
      end
    end
    result.man = MAN_W'((value << (POS_W'(LOG_IN_W - 1) - result.pos)) >> (LOG_IN_W - 1 - MAN_W));
    return result;
  endfunction

  norm_t power3_r;
  norm_t mse3_r;
  logic  mse_zero3_r;
  logic  valid3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      power3_r    <= '0;
      mse3_r      <= '0;
      mse_zero3_r <= 1'b0;
      valid3_r    <= 1'b0;
    end else begin
      valid3_r <= valid2_r;
      if (valid2_r) begin
        power3_r    <= normalize(power2_r);
        mse3_r      <= normalize(LOG_IN_W'(mse2_r));
        mse_zero3_r <= mse2_r == '0;
      end
    end
  end

  // ===========================================================================
  // Stage 4: log difference
  // ===========================================================================
  logic        [ LOG_W-1:0] log_power;
  logic        [ LOG_W-1:0] log_mse;
  logic signed [DIFF_W-1:0] diff4_r;
  logic                     mse_zero4_r;
  logic                     valid4_r;

  assign log_power = {power3_r.pos, LOG_TABLE[power3_r.man]};
  assign log_mse   = {mse3_r.pos, LOG_TABLE[mse3_r.man]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diff4_r     <= '0;
      mse_zero4_r <= 1'b0;
      valid4_r    <= 1'b0;
    end else begin
      valid4_r <= valid3_r;
      if (valid3_r) begin
        diff4_r     <= DIFF_W'(log_power) - DIFF_W'(log_mse) - MEAN_LOG;
        mse_zero4_r <= mse_zero3_r;
      end
    end
  end

  // ===========================================================================
  // Stage 5: scale to 1/16 dB
  // ===========================================================================
  logic signed [PROD_W-1:0] prod5_r;
  logic                     mse_zero5_r;
  logic                     valid5_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod5_r     <= '0;
      mse_zero5_r <= 1'b0;
      valid5_r    <= 1'b0;
    end else begin
      valid5_r <= valid4_r;
      if (valid4_r) begin
        prod5_r     <= PROD_W'(diff4_r) * $signed({1'b0, SCALE});
        mse_zero5_r <= mse_zero4_r;
      end
    end
  end

  // ===========================================================================
  // Stage 6: round and limit
  // ===========================================================================
  logic signed [PROD_W-1:0] rounded;
  logic        [ SNR_W-1:0] snr_r;

  assign rounded = (prod5_r + PROD_W'(1 << (SCALE_SHIFT - 1))) >>> SCALE_SHIFT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snr_r <= '0;
    end else if (valid5_r) begin
      if (mse_zero5_r) begin
        snr_r <= SNR_INFINITE;
      end else if (prod5_r <= 0) begin
        snr_r <= '0;
      end else begin
        snr_r <= SNR_W'(rounded);
      end
    end
  end

  assign o_snr = snr_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (LOG_TABLE[0] == '0 && LOG_TABLE[(1<<MAN_W)-1] == FRAC_W'(255))
    else $fatal(1, "log table is not round(2^8 log2(1 + m / 2^7))");
  end

  a_power_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid2_r |-> power2_r <= POW_W'(NT_LEVELS) << (2 * (MAG_W - 1)));

  a_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid3_r && !mse_zero3_r |-> mse3_r.pos < POS_W'(MSE_W));

  a_rounded_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid5_r && prod5_r > 0 |-> rounded < PROD_W'(SNR_INFINITE));

  a_snr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_snr));
`endif

endmodule
