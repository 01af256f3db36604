// =============================================================================
// nt_lbdfe.sv : two-tap loop-break DFE and error samples
// =============================================================================

module nt_lbdfe
  import nt_pkg::*;
#(
    parameter  int N_SYM  = NT_SYMS,
    parameter  int SEG    = NT_SEG,
    localparam int NSEG   = N_SYM / SEG,
    localparam int STATES = NT_LEVELS * NT_LEVELS,
    localparam int PAIR_W = 2 * SYM_W
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  rate_e                 i_rate,
    input  ffe_out_t  [N_SYM-1:0] i_y,
    input  logic                  i_valid,
    input  coef_t                 i_coef_next,
    output sym_t      [N_SYM-1:0] o_dec,
    output logic                  o_dec_valid,
    output det_mode_e             o_dec_mode,
    output err_t      [N_SYM-1:0] o_err,
    output sym_t      [N_SYM-1:0] o_err_dec,
    output ffe_out_t  [N_SYM-1:0] o_err_y,
    output logic                  o_err_valid,
    output coef_t                 o_err_coef
);

  // ===========================================================================
  // Stages, sizes and local types
  // ===========================================================================
  // Stage s registers hold a word s cycles after it was on i_y. Stage 0 holds
  // the values derived from the set of the word now on i_y.
  localparam int SET_STAGE = 0;
  localparam int CAND_STAGE = 1;
  localparam int SEG_STAGE = 2;
  localparam int DEC_STAGE = SEG_STAGE + 2;
  localparam int ERR_STAGE = DEC_STAGE + 1;

  localparam int THRESHOLDS = NT_LEVELS - 1;
  localparam int SUM_W = THR_W + 2;
  localparam int PROD_W = A_W + LVL_W + 1;

  // Doubled thresholds saturate at the range of 2y, which keeps every compare exact
  localparam logic signed [SUM_W-1:0] THR_MAX = SUM_W'(1 << Y_W);
  localparam logic signed [SUM_W-1:0] THR_MIN = SUM_W'(-(1 << Y_W));
  localparam logic signed [PROD_W-1:0] HALF = PROD_W'(1 << (A_W - 1));

  typedef logic signed [THR_W-1:0] thr_t;
  typedef thr_t [THRESHOLDS-1:0] thr_set_t;
  typedef thr_set_t [STATES-1:0] thr_table_t;
  typedef sym_t [STATES-1:0] cand_t;
  typedef logic [PAIR_W-1:0] pair_t;

  // ===========================================================================
  // Arithmetic
  // ===========================================================================
  // F(p1, p2): h1 s(p1) + h2 s(p2) in DFE mode, rnd(a L(p1) / 2^8) in MLSE
  // mode. F is exact at 13 bits and never saturates.
  function automatic fb_t feedback(input det_mode_e mode, input h1_t h1, input h2_t h2,
                                   input target_t a, input level_t level, input int p1,
                                   input int p2);
    logic signed [PROD_W-1:0] product;
    if (mode == MODE_DFE) begin
      return fb_t'(h1) * fb_t'(2 * p1 - 3) + fb_t'(h2) * fb_t'(2 * p2 - 3);
    end
    product = PROD_W'($signed({1'b0, a})) * PROD_W'(level);
    return fb_t'((product + (product < 0 ? HALF - PROD_W'(1) : HALF)) >>> A_W);
  endfunction

  // U = L(k-1) + L(k) + 2 F(p1, p2), saturated
  function automatic thr_t threshold(input level_t low, input level_t high, input fb_t fb);
    logic signed [SUM_W-1:0] sum;
    sum = SUM_W'(low) + SUM_W'(high) + (SUM_W'(fb) <<< 1);
    if (sum > THR_MAX) begin
      return thr_t'(THR_MAX);
    end
    if (sum < THR_MIN) begin
      return thr_t'(THR_MIN);
    end
    return thr_t'(sum);
  endfunction

  // Number of thresholds that 2y meets
  function automatic sym_t candidate(input ffe_out_t y, input thr_set_t thr);
    thr_t twice;
    sym_t count;
    twice = thr_t'(y) <<< 1;
    count = '0;
    for (int k = 0; k < THRESHOLDS; k++) begin
      count = count + sym_t'(twice >= thr[k]);
    end
    return count;
  endfunction

  // ===========================================================================
  // Signals
  // ===========================================================================
  // Set and candidate stages
  fb_t        [STATES-1:0]                      fb_nxt;
  thr_table_t                                   thr_nxt;
  thr_table_t [  NSEG-1:0]                      thr_r;
  cand_t      [ N_SYM-1:0]                      cand_nxt;
  cand_t      [ N_SYM-1:0]                      cand_r;

  // Word pipelines
  coef_t                                        coef_r    [ SET_STAGE:ERR_STAGE];
  fb_t        [STATES-1:0]                      fb_r      [ SET_STAGE:DEC_STAGE];
  ffe_out_t   [ N_SYM-1:0]                      y_r       [CAND_STAGE:ERR_STAGE];
  logic                                         valid_r   [CAND_STAGE:ERR_STAGE];
  sym_t       [ N_SYM-1:0]                      err_dec_r;

  // Segments and select cell
  sym_t       [  NSEG-1:0][STATES-1:0][SEG-1:0] chain;
  pair_t      [  NSEG-1:0][STATES-1:0]          overlap;
  pair_t                                        word_seed;

  // ===========================================================================
  // Set stage
  // ===========================================================================
  // State {p1, p2} indexes F and the thresholds
  always_comb begin
    for (int p1 = 0; p1 < NT_LEVELS; p1++) begin
      for (int p2 = 0; p2 < NT_LEVELS; p2++) begin
        fb_nxt[p1*NT_LEVELS+p2] = feedback(
          i_coef_next.mode,
          i_coef_next.h1,
          i_coef_next.h2,
          i_coef_next.a,
          i_coef_next.level[p1],
          p1,
          p2
        );
      end
    end
    for (int state = 0; state < STATES; state++) begin
      for (int k = 0; k < THRESHOLDS; k++) begin
        thr_nxt[state][k] = threshold(i_coef_next.level[k], i_coef_next.level[k+1], fb_nxt[state]);
      end
    end
  end

  // One threshold copy per segment to limit the fan-out into the slicers
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < NSEG; j++) begin
      thr_r[j] <= thr_nxt;
    end
  end

  // ===========================================================================
  // Candidate stage
  // ===========================================================================
  for (genvar j = 0; j < NSEG; j++) begin : g_slice_seg
    for (genvar i = 0; i < SEG; i++) begin : g_slice_sym
      for (genvar state = 0; state < STATES; state++) begin : g_slice_state
        assign cand_nxt[j*SEG+i][state] = candidate(i_y[j*SEG+i], thr_r[j][state]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    cand_r <= cand_nxt;
  end

  // ===========================================================================
  // Segment stage
  // ===========================================================================
  for (genvar j = 0; j < NSEG; j++) begin : g_seg
    nt_lbdfe_seg #(
        .SEG(SEG)
    ) u_seg (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_cand   (cand_r[j*SEG+:SEG]),
        .o_chain  (chain[j]),
        .o_overlap(overlap[j])
    );
  end

  // ===========================================================================
  // Seed and decision stages
  // ===========================================================================
  nt_lbdfe_select #(
      .N_SYM(N_SYM),
      .SEG  (SEG)
  ) u_select (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rate   (i_rate),
      .i_chain  (chain),
      .i_overlap(overlap),
      .i_valid  (valid_r[SEG_STAGE]),
      .o_dec    (o_dec),
      .o_seed   (word_seed)
  );

  // ===========================================================================
  // Error stage
  // ===========================================================================
  nt_lbdfe_err #(
      .N_SYM(N_SYM)
  ) u_err (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_y    (y_r[DEC_STAGE]),
      .i_dec  (o_dec),
      .i_seed (word_seed),
      .i_fb   (fb_r[DEC_STAGE]),
      .i_level(coef_r[DEC_STAGE].level),
      .o_err  (o_err)
  );

  // ===========================================================================
  // Word pipelines
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    coef_r[SET_STAGE] <= i_coef_next;
    fb_r[SET_STAGE]   <= fb_nxt;
    y_r[CAND_STAGE]   <= i_y;
    for (int s = SET_STAGE + 1; s <= ERR_STAGE; s++) begin
      coef_r[s] <= coef_r[s-1];
    end
    for (int s = SET_STAGE + 1; s <= DEC_STAGE; s++) begin
      fb_r[s] <= fb_r[s-1];
    end
    for (int s = CAND_STAGE + 1; s <= ERR_STAGE; s++) begin
      y_r[s] <= y_r[s-1];
    end
    err_dec_r <= o_dec;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = CAND_STAGE; s <= ERR_STAGE; s++) begin
        valid_r[s] <= 1'b0;
      end
    end else begin
      valid_r[CAND_STAGE] <= i_valid;
      for (int s = CAND_STAGE + 1; s <= ERR_STAGE; s++) begin
        valid_r[s] <= valid_r[s-1];
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_dec_valid = valid_r[DEC_STAGE];
  assign o_dec_mode  = o_dec_valid ? coef_r[DEC_STAGE].mode : MODE_DFE;
  assign o_err_dec   = err_dec_r;
  assign o_err_y     = y_r[ERR_STAGE];
  assign o_err_valid = valid_r[ERR_STAGE];
  assign o_err_coef  = coef_r[ERR_STAGE];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The depths seen by the other units come from nt_pkg
  if (DEC_STAGE != DFE_LATENCY || ERR_STAGE != DFE_ERR_LATENCY) begin : g_depth_check
    $error("nt_lbdfe: DFE_LATENCY and DFE_ERR_LATENCY must match the stages of the unit");
  end

  // An overlap map needs two decisions of its own segment, and each half of
  // the word whole segments
  if (SEG < 2 || N_SYM % (2 * SEG) != 0) begin : g_size_check
    $error("nt_lbdfe: N_SYM must be a multiple of 2 SEG, with SEG at least 2");
  end

`ifndef SYNTHESIS
  a_dec_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##DEC_STAGE o_dec_valid);

  a_dec_no_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |-> ##DEC_STAGE !o_dec_valid);

  a_err_follows_dec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dec_valid |=> o_err_valid);

  a_err_no_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_dec_valid |=> !o_err_valid);

  a_dec_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dec_valid |-> !$isunknown(o_dec));

  a_mode_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_dec_mode));

  a_rate_stable :
  assert property (@(posedge i_clk) i_rst_n && $past(i_rst_n) |-> $stable(i_rate));
`endif

endmodule
