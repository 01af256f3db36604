// =============================================================================
// nt_cdr_eye.sv : count of wide error samples per word
// =============================================================================

module nt_cdr_eye
  import nt_pkg::*;
#(
    parameter  int N_SYM    = NT_SYMS,
    parameter  int EYE_SYMS = 32,
    localparam int COUNT_W  = $clog2(EYE_SYMS + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  err_t [  N_SYM-1:0] i_err,
    input  logic [        7:0] i_thr,
    output logic [COUNT_W-1:0] o_count
);

  // ===========================================================================
  // Wide samples
  // ===========================================================================
  // The first EYE_SYMS symbols of a word come from distinct ADC slices, so
  // one stuck slice moves the count by at most one per word.
  localparam int MAG_W = ERR_W;

  logic [EYE_SYMS-1:0] wide;
  logic [EYE_SYMS-1:0] wide_r;

  always_comb begin
    logic [MAG_W-1:0] magnitude;
    for (int n = 0; n < EYE_SYMS; n++) begin
      magnitude = i_err[n][ERR_W-1] ? MAG_W'(-i_err[n]) : MAG_W'(i_err[n]);
      wide[n]   = magnitude > MAG_W'(i_thr);
    end
  end

  // ===========================================================================
  // Count
  // ===========================================================================
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] count_r;

  always_comb begin
    count_nxt = '0;
    for (int n = 0; n < EYE_SYMS; n++) begin
      count_nxt = count_nxt + COUNT_W'(wide_r[n]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wide_r  <= '0;
      count_r <= '0;
    end else begin
      wide_r  <= wide;
      count_r <= count_nxt;
    end
  end

  assign o_count = count_r;

  logic unused_err;
  assign unused_err = ^i_err;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count <= COUNT_W'(EYE_SYMS));
`endif

endmodule
