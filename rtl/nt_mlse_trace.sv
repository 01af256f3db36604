// =============================================================================
// nt_mlse_trace.sv : trace-back and argmin expansion of one block
// =============================================================================

module nt_mlse_trace
  import nt_pkg::*;
  import nt_mlse_pkg::*;
#(
    parameter  int BLK    = NT_BLK,
    parameter  int END_W  = BM_W + 6,
    localparam int LEVELS = $clog2(BLK)
) (
    input  logic     [STATES-1:0][END_W-1:0] i_end_metric,
    input  sym_t     [STATES-1:0]            i_tail_arg,
    input  sym_t     [STATES-1:0]            i_block_arg,
    input  arg_mat_t [   BLK-1:1]            i_node_arg,
    output sym_t     [   BLK-1:0]            o_dec
);

  // Kept as one shared model in Verilator, because inlining every instance
  // multiplies the generated code and the build time.
  /* verilator no_inline_module */

  // ===========================================================================
  // Lowest candidate
  // ===========================================================================
  // Pairs are compared first and the lower pair wins a tie, so equal minima
  // resolve to the lowest index. The result is the index above the value.
  function automatic logic [SYM_W+END_W-1:0] lowest(input logic [STATES-1:0][END_W-1:0] cand);
    logic             low_pick;
    logic             high_pick;
    logic             upper;
    logic [END_W-1:0] low;
    logic [END_W-1:0] high;
    low_pick  = cand[1] < cand[0];
    low       = low_pick ? cand[1] : cand[0];
    high_pick = cand[3] < cand[2];
    high      = high_pick ? cand[3] : cand[2];
    upper     = high < low;
    return upper ? {upper, high_pick, high} : {upper, low_pick, low};
  endfunction

  // ===========================================================================
  // Window end, block end and block start
  // ===========================================================================
  sym_t             end_state;
  logic [END_W-1:0] end_minimum;
  sym_t             block_end;
  sym_t             block_start;

  assign {end_state, end_minimum} = lowest(i_end_metric);
  assign block_end = i_tail_arg[end_state];
  assign block_start = i_block_arg[block_end];

  // ===========================================================================
  // Expansion through the tree
  // ===========================================================================
  // Node n of depth d (heap order, root n = 1) spans BLK >> d symbols and
  // holds the decision in the middle of its span. path[0] is the block start
  // state and path[i+1] is decision i.
  sym_t [BLK:0] path;

  always_comb begin
    path      = '0;
    path[0]   = block_start;
    path[BLK] = block_end;
    for (int depth = 0; depth < LEVELS; depth++) begin
      for (int j = 0; j < (1 << depth); j++) begin
        path[j*(BLK>>depth)+(BLK>>(depth+1))] =
            i_node_arg[(1<<depth)+j][path[j*(BLK>>depth)]][path[(j+1)*(BLK>>depth)]];
      end
    end
  end

  assign o_dec = path[BLK:1];

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Window end state is the lowest index of the minimum
  logic end_ok;

  always_comb begin
    end_ok = 1'b1;
    for (int q = 0; q < STATES; q++) begin
      if (end_minimum > i_end_metric[q]) end_ok = 1'b0;
      if (sym_t'(q) < end_state && end_minimum >= i_end_metric[q]) end_ok = 1'b0;
    end
    if (end_minimum != i_end_metric[end_state]) end_ok = 1'b0;
  end

  always_comb begin
    a_end_state :
    assert (end_ok)
    else $error("end state is not the lowest-index minimum");
  end
`endif

endmodule
