// =============================================================================
// nt_mon.sv : lane monitors
// =============================================================================

module nt_mon
  import nt_pkg::*;
  import nt_regs_pkg::N_EYE;
  import nt_regs_pkg::N_BURST;
  import nt_regs_pkg::SNR_W;
  import nt_regs_pkg::word_t;
#(
    parameter int N_SYM = NT_SYMS
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  rate_e                    i_rate,
    input  logic     [  2*N_SYM-1:0] i_bits,
    input  logic                     i_valid,
    input  logic                     i_enable,
    input  logic                     i_pattern,
    input  logic     [          3:0] i_limit,
    input  logic                     i_reseed,
    input  logic                     i_clr,
    output logic                     o_lock,
    output logic                     o_lol,
    output logic     [         31:0] o_err_bits,
    output logic     [         31:0] o_err_words,
    input  err_t     [    N_SYM-1:0] i_err,
    input  logic                     i_err_valid,
    input  logic     [          3:0] i_mse_win,
    output logic     [         15:0] o_mse,
    output logic                     o_mse_valid,
    // Burst histogram, SNR and eye scanner
    input  level_t   [NT_LEVELS-1:0] i_level,
    output logic     [    SNR_W-1:0] o_snr,
    input  ffe_out_t [    N_SYM-1:0] i_y,
    input  logic                     i_y_valid,
    input  logic                     i_eye_enable,
    input  logic     [          3:0] i_eye_dwell,
    output word_t    [    N_EYE-1:0] o_eye,
    output word_t    [  N_BURST-1:0] o_burst
);

  // ===========================================================================
  // PRBS checker
  // ===========================================================================
  logic [N_SYM-1:0] sym_err;

  nt_mon_chk #(
      .N_SYM(N_SYM)
  ) u_chk (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rate     (i_rate),
      .i_bits     (i_bits),
      .i_valid    (i_valid),
      .i_enable   (i_enable),
      .i_pattern  (i_pattern),
      .i_limit    (i_limit),
      .i_reseed   (i_reseed),
      .i_clr      (i_clr),
      .o_lock     (o_lock),
      .o_lol      (o_lol),
      .o_err_bits (o_err_bits),
      .o_err_words(o_err_words),
      .o_sym_err  (sym_err)
  );

  // ===========================================================================
  // MSE estimator
  // ===========================================================================
  nt_mon_mse #(
      .N_SYM(N_SYM)
  ) u_mse (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rate     (i_rate),
      .i_err      (i_err),
      .i_valid    (i_err_valid),
      .i_win      (i_mse_win),
      .o_mse      (o_mse),
      .o_mse_valid(o_mse_valid)
  );

  // ===========================================================================
  // Error-burst histogram
  // ===========================================================================
  // A word is counted under the same condition as in the checker's counters
  logic burst_count;

  assign burst_count = i_enable && !i_reseed && o_lock;

  nt_mon_burst #(
      .N_SYM(N_SYM)
  ) u_burst (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rate   (i_rate),
      .i_sym_err(sym_err),
      .i_valid  (i_valid),
      .i_count  (burst_count),
      .i_clr    (i_clr),
      .o_burst  (o_burst)
  );

  // ===========================================================================
  // SNR estimate
  // ===========================================================================
  nt_mon_snr u_snr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_mse      (o_mse),
      .i_mse_valid(o_mse_valid),
      .i_level    (i_level),
      .o_snr      (o_snr)
  );

  // ===========================================================================
  // Eye scanner
  // ===========================================================================
  nt_mon_eye #(
      .N_SYM(N_SYM)
  ) u_eye (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_rate  (i_rate),
      .i_y     (i_y),
      .i_valid (i_y_valid),
      .i_enable(i_eye_enable),
      .i_dwell (i_eye_dwell),
      .i_clr   (i_clr),
      .o_eye   (o_eye)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_rate_stable :
  assert property (@(posedge i_clk) i_rst_n && $past(i_rst_n) |-> $stable(i_rate));

  a_status_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_lock, o_lol}));
`endif

endmodule
