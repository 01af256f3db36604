// =============================================================================
// nt_lbdfe_err.sv : DFE error samples
// =============================================================================

module nt_lbdfe_err
  import nt_pkg::*;
#(
    parameter  int N_SYM  = NT_SYMS,
    localparam int STATES = NT_LEVELS * NT_LEVELS,
    localparam int PAIR_W = 2 * SYM_W
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  ffe_out_t [    N_SYM-1:0] i_y,
    input  sym_t     [    N_SYM-1:0] i_dec,
    input  logic     [   PAIR_W-1:0] i_seed,
    input  fb_t      [   STATES-1:0] i_fb,
    input  level_t   [NT_LEVELS-1:0] i_level,
    output err_t     [    N_SYM-1:0] o_err
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  // y - F - L spans -4089 .. +4095, so two bits above F hold it exactly
  localparam int DIFF_W = FB_W + 2;
  localparam logic signed [DIFF_W-1:0] ERR_MAX = DIFF_W'((1 << (ERR_W - 1)) - 1);
  localparam logic signed [DIFF_W-1:0] ERR_MIN = DIFF_W'(-(1 << (ERR_W - 1)));

  sym_t        [ N_SYM-1:0] prev;
  sym_t        [ N_SYM-1:0] prev2;
  logic signed [DIFF_W-1:0] diff    [N_SYM];
  err_t        [ N_SYM-1:0] err_nxt;
  err_t        [ N_SYM-1:0] err_r;

  // ===========================================================================
  // Earlier decisions
  // ===========================================================================
  // The seed is {d(-1), d(-2)}, the last two decisions of the previous valid word
  assign prev  = {i_dec[N_SYM-2:0], i_seed[PAIR_W-1-:SYM_W]};
  assign prev2 = {i_dec[N_SYM-3:0], i_seed};

  // ===========================================================================
  // Error samples
  // ===========================================================================
  always_comb begin
    for (int n = 0; n < N_SYM; n++) begin
      diff[n] = DIFF_W'(i_y[n]) - DIFF_W'(i_fb[{prev[n], prev2[n]}]) - DIFF_W'(i_level[i_dec[n]]);
      if (diff[n] > ERR_MAX) begin
        err_nxt[n] = err_t'(ERR_MAX);
      end else if (diff[n] < ERR_MIN) begin
        err_nxt[n] = err_t'(ERR_MIN);
      end else begin
        err_nxt[n] = err_t'(diff[n]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    err_r <= err_nxt;
  end

  assign o_err = err_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  for (genvar n = 0; n < N_SYM; n++) begin : g_sign
    a_err_keeps_sign :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (err_nxt[n] < 0) == (diff[n] < 0));
  end
`endif

endmodule
