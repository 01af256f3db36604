// =============================================================================
// nt_mlse_tree.sv : block matrices of one word and their argmins
// =============================================================================

module nt_mlse_tree
  import nt_pkg::*;
  import nt_mlse_pkg::*;
#(
    parameter  int N_SYM   = NT_SYMS,
    parameter  int BLK     = NT_BLK,
    parameter  int DELAY   = 0,
    localparam int BLOCKS  = N_SYM / BLK,
    localparam int LEVELS  = $clog2(BLK),
    localparam int BLOCK_W = BM_W + LEVELS
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  ffe_out_t [  N_SYM-1:0] i_y,
    input  logic                   i_valid,
    input  expect_t                i_expect[STATES][ STATES],
    output logic     [BLOCK_W-1:0] o_block [BLOCKS][ STATES][STATES],
    output arg_mat_t               o_arg   [LEVELS][N_SYM/2]
);

  // ===========================================================================
  // Branch metrics
  // ===========================================================================
  metric_t metric  [N_SYM][STATES][STATES];
  metric_t metric_r[N_SYM][STATES][STATES];

  nt_mlse_bm #(
      .N_SYM(N_SYM)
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
  // Level l forms the products of pairs of level l-1 in symbol order, over the
  // whole word, so node j of level l belongs to block j / (BLK >> l). Its
  // argmins are delayed so that every level leaves DELAY cycles after the block
  // matrix. Row d of o_arg holds the level of depth d below the block root.
  // Every row is as wide as level 1, and the shorter rows are padded with
  // zeros that the trace-back never reads.
  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int NODES = N_SYM >> level;
    localparam int IN_W = BM_W + level - 1;
    localparam int OUT_W = IN_W + 1;
    localparam int HOLD = LEVELS - level + 1 + DELAY;

    logic     [ IN_W-1:0] operand[2*NODES] [STATES][STATES];
    logic     [OUT_W-1:0] value  [  NODES] [STATES][STATES];
    logic     [OUT_W-1:0] value_r[  NODES] [STATES][STATES];
    arg_mat_t             arg    [  NODES];

    if (level == 1) begin : g_leaf
      assign operand = metric_r;
    end else begin : g_inner
      assign operand = g_level[level-1].value_r;
    end

    nt_mlse_compose #(
        .NODES(NODES),
        .IN_W (IN_W)
    ) u_compose (
        .i_operand(operand),
        .o_value  (value),
        .o_arg    (arg)
    );

    always_ff @(posedge i_clk) begin
      value_r <= value;
    end

    // Every stage of the argmin delay is its own array, so that Verilator
    // copies it whole instead of one element at a time.
    for (genvar k = 0; k < HOLD; k++) begin : g_hold
      arg_mat_t arg_r[NODES];

      if (k == 0) begin : g_first
        always_ff @(posedge i_clk) begin
          arg_r <= arg;
        end
      end else begin : g_next
        always_ff @(posedge i_clk) begin
          arg_r <= g_hold[k-1].arg_r;
        end
      end
    end

    assign o_arg[LEVELS-level][0:NODES-1] = g_hold[HOLD-1].arg_r;

    if (NODES < N_SYM / 2) begin : g_pad
      assign o_arg[LEVELS-level][NODES:N_SYM/2-1] = '{default: '0};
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
  logic [LEVELS:1] bounded;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LEVELS-1:0], i_valid};
    end
  end

  for (genvar level = 1; level <= LEVELS; level++) begin : g_bound
    logic level_ok;

    always_comb begin
      level_ok = 1'b1;
      /* verilator unroll_disable */
      for (int j = 0; j < (N_SYM >> level); j++) begin
        /* verilator unroll_disable */
        for (int p = 0; p < STATES; p++) begin
          /* verilator unroll_disable */
          for (int q = 0; q < STATES; q++) begin
            if (g_level[level].value_r[j][p][q] > (BM_W + level)'(BM_MAX << level)) begin
              level_ok = 1'b0;
            end
          end
        end
      end
    end

    assign bounded[level] = level_ok;
  end

  a_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &(bounded | ~valid_r[LEVELS:1]))
  else $error("tree metric out of range");
`endif

endmodule
