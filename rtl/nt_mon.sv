// =============================================================================
// nt_mon.sv : lane monitors
// =============================================================================

module nt_mon
  import nt_pkg::*;
#(
    parameter int N_SYM = NT_SYMS
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [2*N_SYM-1:0] i_bits,
    input  logic               i_valid,
    input  logic               i_enable,
    input  logic               i_pattern,
    input  logic [        3:0] i_limit,
    input  logic               i_reseed,
    input  logic               i_clr,
    output logic               o_lock,
    output logic               o_lol,
    output logic [       31:0] o_err_bits,
    output logic [       31:0] o_err_words
);

  // ===========================================================================
  // PRBS checker
  // ===========================================================================
  nt_mon_chk #(
      .N_SYM(N_SYM)
  ) u_chk (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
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
      .o_err_words(o_err_words)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_status_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_lock, o_lol}));
`endif

endmodule
