// =============================================================================
// nt_mlse_pkg.sv : sequence detector sizes and types
// =============================================================================

package nt_mlse_pkg;

  import nt_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int STATES = NT_LEVELS;  // trellis state is the last decision
  localparam int EXP_W = LVL_W + 1;  // E(p, q), signed
  localparam int PROD_W = LVL_W + A_W + 1;  // a L(p), signed
  localparam int DIFF_W = ((Y_W > EXP_W) ? Y_W : EXP_W) + 1;  // y - E, signed
  localparam int BM_MAX = 2 ** BM_W - 1;
  localparam int BM_ROUND = 2 ** (BM_SHIFT - 1);

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef logic signed [EXP_W-1:0] expect_t;
  typedef logic [BM_W-1:0] metric_t;

  // Matrices are indexed [p][q], from state p to state q
  typedef expect_t [STATES-1:0][STATES-1:0] expect_mat_t;
  typedef metric_t [STATES-1:0][STATES-1:0] metric_mat_t;
  typedef sym_t [STATES-1:0][STATES-1:0] arg_mat_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Largest root whose square stays below the metric ceiling
  function automatic int root_max();
    int root;
    root = 0;
    for (int value = 0; value <= BM_MAX; value++) begin
      if (value * value <= BM_MAX) root = value;
    end
    return root;
  endfunction

endpackage
