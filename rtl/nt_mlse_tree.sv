// =============================================================================
// nt_mlse_tree.sv : block matrix of one block and its argmins
// =============================================================================

module nt_mlse_tree
  import nt_pkg::*;
  import nt_mlse_pkg::*;
#(
    parameter  int BLK     = NT_BLK,
    localparam int LEVELS  = $clog2(BLK),
    localparam int BLOCK_W = BM_W + LEVELS
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  ffe_out_t    [   BLK-1:0]                          i_y,
    input  logic                                              i_valid,
    input  expect_mat_t                                       i_expect,
    output logic        [STATES-1:0][STATES-1:0][BLOCK_W-1:0] o_block,
    output arg_mat_t    [   BLK-1:1]                          o_arg
);

  // Kept as one shared model in Verilator, because inlining every instance
  // multiplies the generated code and the build time.
  /* verilator no_inline_module */

  // ===========================================================================
  // Branch metrics
  // ===========================================================================
  metric_mat_t [BLK-1:0] metric;
  metric_mat_t [BLK-1:0] metric_r;

  nt_mlse_bm #(
      .BLK(BLK)
  ) u_bm (
      .i_y     (i_y),
      .i_expect(i_expect),
      .o_metric(metric)
  );

  always_ff @(posedge i_clk) begin
    metric_r <= metric;
  end

  // ===========================================================================
  // Composition levels
  // ===========================================================================
  // Level l forms the products of pairs of level l-1 in symbol order. Its
  // argmins are delayed so that every level leaves with the block matrix, and
  // node j of level l is output as heap node (BLK >> l) + j.
  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int NODES = BLK >> level;
    localparam int IN_W = BM_W + level - 1;
    localparam int OUT_W = IN_W + 1;
    localparam int HOLD = LEVELS - level + 1;

    logic     [NODES-1:0][       1:0][STATES-1:0][STATES-1:0][IN_W-1:0] operand;
    logic     [NODES-1:0][STATES-1:0][STATES-1:0][ OUT_W-1:0]           value;
    logic     [NODES-1:0][STATES-1:0][STATES-1:0][ OUT_W-1:0]           value_r;
    arg_mat_t [NODES-1:0]                                               arg;
    arg_mat_t [ HOLD-1:0][ NODES-1:0]                                   arg_r;

    if (level == 1) begin : g_leaf
      assign operand = metric_r;
    end else begin : g_inner
      assign operand = g_level[level-1].value_r;
    end

    for (genvar j = 0; j < NODES; j++) begin : g_node
      nt_mlse_compose #(
          .IN_W(IN_W)
      ) u_compose (
          .i_first (operand[j][0]),
          .i_second(operand[j][1]),
          .o_value (value[j]),
          .o_arg   (arg[j])
      );

      assign o_arg[NODES+j] = arg_r[HOLD-1][j];
    end

    always_ff @(posedge i_clk) begin
      value_r  <= value;
      arg_r[0] <= arg;
      for (int k = 1; k < HOLD; k++) begin
        arg_r[k] <= arg_r[k-1];
      end
    end
  end

  assign o_block = g_level[LEVELS].value_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // valid_r[l] marks level l in its register stage. An entry of level l is a
  // sum of 2^l metrics, which bounds it below its width.
  logic [LEVELS:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LEVELS-1:0], i_valid};
    end
  end

  for (genvar level = 1; level <= LEVELS; level++) begin : g_bound
    logic bounded;

    always_comb begin
      bounded = 1'b1;
      for (int j = 0; j < (BLK >> level); j++) begin
        for (int p = 0; p < STATES; p++) begin
          for (int q = 0; q < STATES; q++) begin
            if (g_level[level].value_r[j][p][q] > (BM_W + level)'(BM_MAX << level)) begin
              bounded = 1'b0;
            end
          end
        end
      end
    end

    a_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[level] |-> bounded)
    else $error("level %0d metric out of range", level);
  end
`endif

endmodule
