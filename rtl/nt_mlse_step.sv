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
  // Add and select
  // ===========================================================================
  logic    [STATES-1:0][OUT_W-1:0] path;
  lowest_t                         best;

  always_comb begin
    path = '0;
    best = '0;
    /* verilator unroll_disable */
    for (int b = 0; b < BLOCKS; b++) begin
      /* verilator unroll_disable */
      for (int q = 0; q < STATES; q++) begin
        for (int p = 0; p < STATES; p++) begin
          path[p] = OUT_W'(i_metric[b][p]) + OUT_W'(i_block[b][p][q]);
        end
        best = lowest({CAND_W'(path[3]), CAND_W'(path[2]), CAND_W'(path[1]), CAND_W'(path[0])});
        o_arg[b][q] = best.arg;
        o_metric[b][q] = OUT_W'(best.value);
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

  initial begin
    assert (OUT_W <= CAND_W)
    else $fatal(1, "nt_mlse_step: metrics wider than CAND_W");
  end
`endif

endmodule
