// =============================================================================
// nt_mlse_trace.sv : argmin expansion of every block
// =============================================================================

module nt_mlse_trace
  import nt_pkg::*;
  import nt_mlse_pkg::*;
#(
    parameter  int N_SYM  = NT_SYMS,
    parameter  int BLK    = NT_BLK,
    localparam int BLOCKS = N_SYM / BLK,
    localparam int LEVELS = $clog2(BLK)
) (
    input  sym_t                 i_block_start[BLOCKS],
    input  sym_t                 i_block_end  [BLOCKS],
    input  arg_mat_t             i_node_arg   [LEVELS][N_SYM/2],
    output sym_t     [N_SYM-1:0] o_dec
);

  // ===========================================================================
  // Expansion through the tree
  // ===========================================================================
  // Node j of depth d in a block (root d = 0) is row d, entry b 2^d + j of the
  // argmins. It spans BLK >> d symbols and holds the decision in the middle of
  // its span. path[0] is the block start state and path[i+1] is decision i.
  sym_t [BLK:0] path;

  always_comb begin
    path  = '0;
    o_dec = '0;
    /* verilator unroll_disable */
    for (int b = 0; b < BLOCKS; b++) begin
      path[0]   = i_block_start[b];
      path[BLK] = i_block_end[b];
      /* verilator unroll_disable */
      for (int depth = 0; depth < LEVELS; depth++) begin
        /* verilator unroll_disable */
        for (int j = 0; j < (1 << depth); j++) begin
          path[j*(BLK>>depth)+(BLK>>(depth+1))] =
              i_node_arg[depth][(b<<depth)+j][path[j*(BLK>>depth)]][path[(j+1)*(BLK>>depth)]];
        end
      end
      o_dec[b*BLK+:BLK] = path[BLK:1];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // The expansion writes only the inner decisions, so the last decision of
  // every block stays its block-end state.
  logic end_kept;

  always_comb begin
    end_kept = 1'b1;
    /* verilator unroll_disable */
    for (int b = 0; b < BLOCKS; b++) begin
      if (o_dec[b*BLK+BLK-1] != i_block_end[b]) end_kept = 1'b0;
    end
  end

  always_comb begin
    a_end_kept :
    assert (end_kept)
    else $error("last decision of a block is not its block-end state");
  end
`endif

endmodule
