// =============================================================================
// nt_mlse_bm.sv : branch metrics of one block
// =============================================================================

module nt_mlse_bm
  import nt_pkg::*;
  import nt_mlse_pkg::*;
#(
    parameter int BLK = NT_BLK
) (
    input  ffe_out_t    [BLK-1:0] i_y,
    input  expect_mat_t           i_expect,
    output metric_mat_t [BLK-1:0] o_metric
);

  // Kept as one shared model in Verilator, because inlining every instance
  // multiplies the generated code and the build time.
  /* verilator no_inline_module */

  // ===========================================================================
  // Scaled distance and square
  // ===========================================================================
  // Every scaled distance above ROOT_MAX saturates, so only ROOT_W bits are
  // squared.
  localparam int ROOT_MAX = root_max();
  localparam int ROOT_W = $clog2(ROOT_MAX + 1);
  localparam int SCALED_W = DIFF_W - BM_SHIFT;

  logic signed [  DIFF_W-1:0] diff;
  logic        [  DIFF_W-1:0] magnitude;
  logic        [SCALED_W-1:0] scaled;
  logic        [  ROOT_W-1:0] root;

  always_comb begin
    diff      = '0;
    magnitude = '0;
    scaled    = '0;
    root      = '0;
    for (int n = 0; n < BLK; n++) begin
      for (int p = 0; p < STATES; p++) begin
        for (int q = 0; q < STATES; q++) begin
          diff = DIFF_W'(i_y[n]) - DIFF_W'(i_expect[p][q]);
          magnitude = diff[DIFF_W-1] ? -diff : diff;
          scaled = SCALED_W'((magnitude + DIFF_W'(BM_ROUND)) >> BM_SHIFT);
          root = scaled[ROOT_W-1:0];
          if (scaled > SCALED_W'(ROOT_MAX)) begin
            o_metric[n][p][q] = metric_t'(BM_MAX);
          end else begin
            o_metric[n][p][q] = metric_t'(root) * metric_t'(root);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Metric against the formula in plain arithmetic. The check of the whole
  // block is folded into one flag, because every immediate assertion costs a
  // call in Verilator.
  logic [DIFF_W:0] distance;
  logic [2*DIFF_W-1:0] square;
  logic metric_ok;

  always_comb begin
    distance  = '0;
    square    = '0;
    metric_ok = 1'b1;
    for (int n = 0; n < BLK; n++) begin
      for (int p = 0; p < STATES; p++) begin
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
