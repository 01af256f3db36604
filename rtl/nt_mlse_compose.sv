// =============================================================================
// nt_mlse_compose.sv : (min, +) product of two state matrices
// =============================================================================

module nt_mlse_compose
  import nt_pkg::*;
  import nt_mlse_pkg::*;
#(
    parameter  int IN_W  = BM_W,
    localparam int OUT_W = IN_W + 1
) (
    input  logic     [STATES-1:0][STATES-1:0][ IN_W-1:0] i_first,
    input  logic     [STATES-1:0][STATES-1:0][ IN_W-1:0] i_second,
    output logic     [STATES-1:0][STATES-1:0][OUT_W-1:0] o_value,
    output arg_mat_t                                     o_arg
);

  // Kept as one shared model in Verilator, because inlining every instance
  // multiplies the generated code and the build time.
  /* verilator no_inline_module */

  // ===========================================================================
  // Lowest candidate
  // ===========================================================================
  // Pairs are compared first and the lower pair wins a tie, so equal minima
  // resolve to the lowest index. The result is the index above the value.
  function automatic logic [SYM_W+OUT_W-1:0] lowest(input logic [STATES-1:0][OUT_W-1:0] cand);
    logic             low_pick;
    logic             high_pick;
    logic             upper;
    logic [OUT_W-1:0] low;
    logic [OUT_W-1:0] high;
    low_pick  = cand[1] < cand[0];
    low       = low_pick ? cand[1] : cand[0];
    high_pick = cand[3] < cand[2];
    high      = high_pick ? cand[3] : cand[2];
    upper     = high < low;
    return upper ? {upper, high_pick, high} : {upper, low_pick, low};
  endfunction

  // ===========================================================================
  // Product over the middle state
  // ===========================================================================
  logic [STATES-1:0][OUT_W-1:0] path;

  always_comb begin
    path = '0;
    for (int p = 0; p < STATES; p++) begin
      for (int q = 0; q < STATES; q++) begin
        for (int r = 0; r < STATES; r++) begin
          path[r] = OUT_W'(i_first[p][r]) + OUT_W'(i_second[r][q]);
        end
        {o_arg[p][q], o_value[p][q]} = lowest(path);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Minimum over r, reached at the argmin, and strictly below every candidate
  // of lower index. One flag per product keeps the Verilator cost low.
  logic [OUT_W-1:0] total;
  logic             product_ok;

  always_comb begin
    total      = '0;
    product_ok = 1'b1;
    for (int p = 0; p < STATES; p++) begin
      for (int q = 0; q < STATES; q++) begin
        for (int r = 0; r < STATES; r++) begin
          total = OUT_W'(i_first[p][r]) + OUT_W'(i_second[r][q]);
          if (o_value[p][q] > total) product_ok = 1'b0;
          if (sym_t'(r) < o_arg[p][q] && o_value[p][q] >= total) product_ok = 1'b0;
          if (sym_t'(r) == o_arg[p][q] && o_value[p][q] != total) product_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    a_product :
    assert (product_ok)
    else $error("product is not the lowest-index minimum");
  end
`endif

endmodule
