// =============================================================================
// nt_mlse_step.sv : vector steps through the block matrices
// =============================================================================

module nt_mlse_step
  import nt_pkg::*;
  import nt_mlse_pkg::*;
#(
    parameter  int BLOCKS  = NT_SYMS / NT_BLK,
    parameter  int IN_W    = BM_W + 4,
    parameter  int BLOCK_W = BM_W + 4,
    localparam int OUT_W   = ((IN_W > BLOCK_W) ? IN_W : BLOCK_W) + 1
) (
    input  logic [   IN_W-1:0] i_metric[BLOCKS][STATES],
    input  logic [BLOCK_W-1:0] i_block [BLOCKS][STATES][STATES],
    output logic [  OUT_W-1:0] o_metric[BLOCKS][STATES],
    output sym_t [STATES-1:0]  o_arg   [BLOCKS]
);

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
    /* verilator unroll_disable */
    for (int b = 0; b < BLOCKS; b++) begin
      /* verilator unroll_disable */
      for (int q = 0; q < STATES; q++) begin
        for (int p = 0; p < STATES; p++) begin
          path[p] = OUT_W'(i_metric[b][p]) + OUT_W'(i_block[b][p][q]);
        end
        {o_arg[b][q], o_metric[b][q]} = lowest(path);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Same rule as the composition, one flag for every block
  logic [OUT_W-1:0] total;
  logic             step_ok;

  always_comb begin
    total   = '0;
    step_ok = 1'b1;
    /* verilator unroll_disable */
    for (int b = 0; b < BLOCKS; b++) begin
      /* verilator unroll_disable */
      for (int q = 0; q < STATES; q++) begin
        for (int p = 0; p < STATES; p++) begin
          total = OUT_W'(i_metric[b][p]) + OUT_W'(i_block[b][p][q]);
          if (o_metric[b][q] > total) step_ok = 1'b0;
          if (sym_t'(p) < o_arg[b][q] && o_metric[b][q] >= total) step_ok = 1'b0;
          if (sym_t'(p) == o_arg[b][q] && o_metric[b][q] != total) step_ok = 1'b0;
        end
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
