// =============================================================================
// nt_mlse_compose.sv : (min, +) products of one tree level
// =============================================================================

module nt_mlse_compose
  import nt_pkg::*;
  import nt_mlse_pkg::*;
#(
    parameter  int NODES = NT_SYMS / 2,
    parameter  int IN_W  = BM_W,
    localparam int OUT_W = IN_W + 1
) (
    input  logic     [ IN_W-1:0] i_operand[2*NODES][STATES][STATES],
    output logic     [OUT_W-1:0] o_value  [  NODES][STATES][STATES],
    output arg_mat_t             o_arg    [  NODES]
);

  // ===========================================================================
  // Product over the middle state
  // ===========================================================================
  // Node j is the product of operands 2j and 2j+1, in symbol order. The four
  // middle states are written out rather than looped over, because the slang
  // front end of Yosys unrolls at most 4,000 loop iterations per process and
  // level 1 of the full-size word would exceed it.
  logic    [STATES-1:0][OUT_W-1:0] path;
  lowest_t                         best;

  always_comb begin
    path = '0;
    best = '0;
    /* verilator unroll_disable */
    for (int j = 0; j < NODES; j++) begin
      /* verilator unroll_disable */
      for (int p = 0; p < STATES; p++) begin
        /* verilator unroll_disable */
        for (int q = 0; q < STATES; q++) begin
          path[0] = OUT_W'(i_operand[2*j][p][0]) + OUT_W'(i_operand[2*j+1][0][q]);
          path[1] = OUT_W'(i_operand[2*j][p][1]) + OUT_W'(i_operand[2*j+1][1][q]);
          path[2] = OUT_W'(i_operand[2*j][p][2]) + OUT_W'(i_operand[2*j+1][2][q]);
          path[3] = OUT_W'(i_operand[2*j][p][3]) + OUT_W'(i_operand[2*j+1][3][q]);
          best = lowest({CAND_W'(path[3]), CAND_W'(path[2]), CAND_W'(path[1]), CAND_W'(path[0])});
          o_arg[j][p][q] = best.arg;
          o_value[j][p][q] = OUT_W'(best.value);
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Minimum over r, reached at the argmin, and strictly below every candidate
  // of lower index. One flag for the level keeps the Verilator cost low.
  logic [OUT_W-1:0] total;
  logic             product_ok;

  always_comb begin
    total      = '0;
    product_ok = 1'b1;
    /* verilator unroll_disable */
    for (int j = 0; j < NODES; j++) begin
      /* verilator unroll_disable */
      for (int p = 0; p < STATES; p++) begin
        /* verilator unroll_disable */
        for (int q = 0; q < STATES; q++) begin
          for (int r = 0; r < STATES; r++) begin
            total = OUT_W'(i_operand[2*j][p][r]) + OUT_W'(i_operand[2*j+1][r][q]);
            if (o_value[j][p][q] > total) product_ok = 1'b0;
            if (sym_t'(r) < o_arg[j][p][q] && o_value[j][p][q] >= total) product_ok = 1'b0;
            if (sym_t'(r) == o_arg[j][p][q] && o_value[j][p][q] != total) product_ok = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    a_product :
    assert (product_ok)
    else $error("product is not the lowest-index minimum");
  end

  initial begin
    assert (OUT_W <= CAND_W)
    else $fatal(1, "nt_mlse_compose: values wider than CAND_W");
  end
`endif

endmodule
