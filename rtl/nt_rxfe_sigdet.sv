// =============================================================================
// nt_rxfe_sigdet.sv : windowed mean-magnitude signal detect
// =============================================================================

module nt_rxfe_sigdet
  import nt_pkg::*;
#(
    parameter int N_SYM   = NT_SYMS,
    parameter int N_SLICE = NT_SLICES
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  rate_e               i_rate,
    input  sample_t [N_SYM-1:0] i_word,
    input  logic                i_valid,
    input  logic    [      3:0] i_win,
    input  logic    [      7:0] i_on,
    input  logic    [      7:0] i_off,
    output logic                o_sig_det
);

  localparam int CHUNKS = N_SYM / N_SLICE;
  localparam int MAG_W = ADC_W;
  localparam int WORD_W = $clog2(N_SYM * (1 << (ADC_W - 1)) + 1);
  localparam int WIN_MIN = 4;
  localparam int WIN_MAX = WIN_MIN + 15;
  localparam int COUNT_W = WIN_MAX + 1;
  localparam int ACC_W = WORD_W + WIN_MAX;
  localparam int SHIFT_W = 5;
  localparam int THR_MAX = 255;
  localparam int LEVEL_W = $clog2(THR_MAX * N_SYM + 1);

  // ===========================================================================
  // Stage 1: magnitudes summed per slice row
  // ===========================================================================
  logic [CHUNKS-1:0][WORD_W-1:0] chunk_nxt;
  logic [CHUNKS-1:0][WORD_W-1:0] chunk_r;
  logic                          chunk_valid_r;

  always_comb begin
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      chunk_nxt[chunk] = '0;
      for (int s = 0; s < N_SLICE; s++) begin
        logic signed [MAG_W:0] wide;
        logic        [MAG_W:0] magnitude;
        wide = (MAG_W + 1)'(i_word[chunk*N_SLICE+s]);
        magnitude = wide[MAG_W] ? -wide : wide;
        chunk_nxt[chunk] += WORD_W'(magnitude);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    chunk_r <= chunk_nxt;
    if (!i_rst_n) chunk_valid_r <= 1'b0;
    else chunk_valid_r <= i_valid;
  end

  // ===========================================================================
  // Stage 2: window accumulator
  // ===========================================================================
  // A window closes once its count reaches 2^n, so a smaller SIGDET.WIN
  // written in mid-window closes the open window at the next word.
  logic [ WORD_W-1:0] word_sum;
  logic [  ACC_W-1:0] acc_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_last;
  logic [  ACC_W-1:0] total_r;
  logic [SHIFT_W-1:0] total_shift_r;
  logic               total_valid_r;
  logic [SHIFT_W-1:0] win_shift;

  always_comb begin
    word_sum = '0;
    for (int chunk = 0; chunk < CHUNKS; chunk++) word_sum += chunk_r[chunk];
  end

  assign win_shift  = SHIFT_W'(i_win) + SHIFT_W'(WIN_MIN);
  assign count_last = (COUNT_W'(1) << win_shift) - COUNT_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r         <= '0;
      count_r       <= '0;
      total_r       <= '0;
      total_shift_r <= SHIFT_W'(WIN_MIN);
      total_valid_r <= 1'b0;
    end else begin
      total_valid_r <= 1'b0;
      if (chunk_valid_r) begin
        if (count_r >= count_last) begin
          acc_r         <= '0;
          count_r       <= '0;
          total_r       <= acc_r + ACC_W'(word_sum);
          total_shift_r <= win_shift;
          total_valid_r <= 1'b1;
        end else begin
          acc_r   <= acc_r + ACC_W'(word_sum);
          count_r <= count_r + COUNT_W'(1);
        end
      end
    end
  end

  // ===========================================================================
  // Stage 3: thresholds with hysteresis
  // ===========================================================================
  // S >= A ON 2^n holds exactly when floor(S / 2^n) >= A ON, so the sum is
  // shifted down instead of scaling the thresholds up. Idle samples are zero,
  // and the active count A doubles in R212.
  logic [  ACC_W-1:0] total_scaled;
  logic [LEVEL_W-1:0] mean_level;
  logic [LEVEL_W-1:0] on_level;
  logic [LEVEL_W-1:0] off_level;
  logic               sig_det_r;

  assign total_scaled = total_r >> total_shift_r;
  assign mean_level = (|total_scaled[ACC_W-1:LEVEL_W]) ? '1 : total_scaled[LEVEL_W-1:0];
  assign on_level = (LEVEL_W'(i_on) * LEVEL_W'(N_SYM / 2)) << (i_rate == RATE_R212);
  assign off_level = (LEVEL_W'(i_off) * LEVEL_W'(N_SYM / 2)) << (i_rate == RATE_R212);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sig_det_r <= 1'b0;
    else if (total_valid_r) begin
      if (mean_level >= on_level) sig_det_r <= 1'b1;
      else if (mean_level < off_level) sig_det_r <= 1'b0;
    end
  end

  assign o_sig_det = sig_det_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (N_SYM % (2 * N_SLICE) == 0)
    else $fatal(1, "nt_rxfe_sigdet: N_SYM must be a multiple of 2 N_SLICE");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_sig_det));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !total_valid_r |=> $stable(sig_det_r));
`endif

endmodule
