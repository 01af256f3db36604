// =============================================================================
// nt_mlse_bm.sv : branch metrics of one word
// =============================================================================

module nt_mlse_bm
  import nt_pkg::*;
  import nt_mlse_pkg::*;
#(
    parameter int N_SYM = NT_SYMS
) (
    input  ffe_out_t [N_SYM-1:0] i_y,
    input  expect_t              i_expect[STATES][STATES],
    output metric_t              o_metric[ N_SYM][STATES][STATES]
);

  // ===========================================================================
  // Scaled distance and square
  // ===========================================================================
  // Every scaled distance above ROOT_MAX saturates, so only ROOT_W bits are
  // squared.
  localparam int ROOT_MAX = root_max();
  localparam int ROOT_W = $clog2(ROOT_MAX + 1);
  localparam int SCALED_W = DIFF_W - BM_SHIFT;

  function automatic metric_t branch_metric(input ffe_out_t y, input expect_t expected);
    logic signed [  DIFF_W-1:0] diff;
    logic        [  DIFF_W-1:0] magnitude;
    logic        [SCALED_W-1:0] scaled;
    logic        [  ROOT_W-1:0] root;
    diff      = DIFF_W'(y) - DIFF_W'(expected);
    magnitude = diff[DIFF_W-1] ? -diff : diff;
    scaled    = SCALED_W'((magnitude + DIFF_W'(BM_ROUND)) >> BM_SHIFT);
    root      = scaled[ROOT_W-1:0];
    if (scaled > SCALED_W'(ROOT_MAX)) begin
      return metric_t'(BM_MAX);
    end else begin
      return metric_t'(root) * metric_t'(root);
    end
  endfunction

  // ===========================================================================
  // Metrics of each half word
  // ===========================================================================
  // Each half of the word has a process of its own, because the slang front
  // end of Yosys unrolls at most 4,000 loop iterations per process and the
  // full-size word in one loop would exceed it.
  localparam int HALF = N_SYM / 2;

  for (genvar h = 0; h < 2; h++) begin : g_half
    metric_t metric[HALF][STATES][STATES];

    always_comb begin
      /* verilator unroll_disable */
      for (int n = 0; n < HALF; n++) begin
        /* verilator unroll_disable */
        for (int p = 0; p < STATES; p++) begin
          /* verilator unroll_disable */
          for (int q = 0; q < STATES; q++) begin
            metric[n][p][q] = branch_metric(i_y[h*HALF+n], i_expect[p][q]);
          end
        end
      end
    end

    assign o_metric[h*HALF:(h+1)*HALF-1] = metric;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Metric against the formula in plain arithmetic. The check of the whole
  // word is folded into one flag, because every immediate assertion costs a
  // call in Verilator.
  logic [    DIFF_W:0] distance;
  logic [2*DIFF_W-1:0] square;
  logic                metric_ok;

  always_comb begin
    distance  = '0;
    square    = '0;
    metric_ok = 1'b1;
    /* verilator unroll_disable */
    for (int n = 0; n < N_SYM; n++) begin
      /* verilator unroll_disable */
      for (int p = 0; p < STATES; p++) begin
        /* verilator unroll_disable */
        for (int q = 0; q < STATES; q++) begin
          if (EXP_W'(i_y[n]) < i_expect[p][q]) begin
            distance = (DIFF_W + 1)'(i_expect[p][q]) - (DIFF_W + 1)'(i_y[n]);
          end else begin
            distance = (DIFF_W + 1)'(i_y[n]) - (DIFF_W + 1)'(i_expect[p][q]);
          end
          distance = (distance + (DIFF_W + 1)'(BM_ROUND)) >> BM_SHIFT;
          square   = (2 * DIFF_W)'(distance) * (2 * DIFF_W)'(distance);
          if (square > (2 * DIFF_W)'(BM_MAX)) square = (2 * DIFF_W)'(BM_MAX);
          if ((2 * DIFF_W)'(o_metric[n][p][q]) != square) metric_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    a_metric :
    assert (metric_ok)
    else $error("branch metric differs from the formula");
  end
`endif

endmodule
