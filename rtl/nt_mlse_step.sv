// =============================================================================
// nt_mlse_step.sv : vector step through a block matrix
// =============================================================================

module nt_mlse_step
  import nt_pkg::*;
  import nt_mlse_pkg::*;
#(
    parameter  int IN_W    = BM_W + 4,
    parameter  int BLOCK_W = BM_W + 4,
    localparam int OUT_W   = ((IN_W > BLOCK_W) ? IN_W : BLOCK_W) + 1
) (
    input  logic [STATES-1:0][  IN_W-1:0]              i_metric,
    input  logic [STATES-1:0][STATES-1:0][BLOCK_W-1:0] i_block,
    output logic [STATES-1:0][ OUT_W-1:0]              o_metric,
    output sym_t [STATES-1:0]                          o_arg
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
  // Add and select
  // ===========================================================================
  logic [STATES-1:0][OUT_W-1:0] path;

  always_comb begin
    path = '0;
    for (int q = 0; q < STATES; q++) begin
      for (int p = 0; p < STATES; p++) begin
        path[p] = OUT_W'(i_metric[p]) + OUT_W'(i_block[p][q]);
      end
      {o_arg[q], o_metric[q]} = lowest(path);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Same rule as the composition cell, one flag per step
  logic [OUT_W-1:0] total;
  logic             step_ok;

  always_comb begin
    total   = '0;
    step_ok = 1'b1;
    for (int q = 0; q < STATES; q++) begin
      for (int p = 0; p < STATES; p++) begin
        total = OUT_W'(i_metric[p]) + OUT_W'(i_block[p][q]);
        if (o_metric[q] > total) step_ok = 1'b0;
        if (sym_t'(p) < o_arg[q] && o_metric[q] >= total) step_ok = 1'b0;
        if (sym_t'(p) == o_arg[q] && o_metric[q] != total) step_ok = 1'b0;
      end
    end
  end

  always_comb begin
    a_step :
    assert (step_ok)
    else $error("step is not the lowest-index minimum");
  end
`endif

endmodule
