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
  localparam int CAND_W = 32;  // wider than every path metric

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef logic signed [EXP_W-1:0] expect_t;
  typedef logic [BM_W-1:0] metric_t;

  // Matrices are indexed [p][q], from state p to state q
  typedef expect_t [STATES-1:0][STATES-1:0] expect_mat_t;
  typedef metric_t [STATES-1:0][STATES-1:0] metric_mat_t;
  typedef sym_t [STATES-1:0][STATES-1:0] arg_mat_t;

  // Minimum of four candidates and the index it came from
  typedef struct packed {
    sym_t              arg;
    logic [CAND_W-1:0] value;
  } lowest_t;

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

  // Lowest of the four candidates of a state. Pairs are compared first and the
  // lower pair wins a tie, so equal minima resolve to the lowest index. Callers
  // zero-extend their candidates to CAND_W, and synthesis trims the unused
  // bits again. A class parameter would carry the width instead, but the slang
  // front end of Yosys fails on two widths of one class in a design.
  function automatic lowest_t lowest(input logic [STATES-1:0][CAND_W-1:0] cand);
    logic              low_pick;
    logic              high_pick;
    logic              upper;
    logic [CAND_W-1:0] low;
    logic [CAND_W-1:0] high;
    low_pick  = cand[1] < cand[0];
    low       = low_pick ? cand[1] : cand[0];
    high_pick = cand[3] < cand[2];
    high      = high_pick ? cand[3] : cand[2];
    upper     = high < low;
    return upper ? {upper, high_pick, high} : {upper, low_pick, low};
  endfunction

endpackage
