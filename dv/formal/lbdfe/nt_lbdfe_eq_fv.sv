// =============================================================================
// nt_lbdfe_eq_fv.sv : loop-break DFE against a serial two-tap DFE
// =============================================================================

module nt_lbdfe_eq_fv
  import nt_pkg::*;
#(
    parameter int N_SYM = 16,
    parameter int SEG   = 4
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input rate_e                   i_rate,
    input ffe_out_t    [N_SYM-1:0] i_y,
    input logic                    i_valid,
    input coef_t                   i_coef_next,
    input ffe_out_t                i_any_y,
    input logic signed [     13:0] i_any_threshold
);

  localparam int DEC_LAT = DFE_LATENCY;
  localparam int ERR_LAT = DFE_ERR_LATENCY;
  localparam int STATES = NT_LEVELS * NT_LEVELS;
  localparam int WIDE_W = 14;
  localparam int THR_LIMIT = 1024;
  localparam int ERR_MAX = 2 ** (ERR_W - 1) - 1;
  localparam int ERR_MIN = -(2 ** (ERR_W - 1));

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [THR_W-1:0] thr_t;

  sym_t      [N_SYM-1:0] dec;
  logic                  dec_valid;
  det_mode_e             dec_mode;
  err_t      [N_SYM-1:0] err;
  sym_t      [N_SYM-1:0] err_dec;
  ffe_out_t  [N_SYM-1:0] err_y;
  logic                  err_valid;
  coef_t                 err_coef;

  nt_lbdfe #(
      .N_SYM(N_SYM),
      .SEG  (SEG)
  ) u_lbdfe (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rate     (i_rate),
      .i_y        (i_y),
      .i_valid    (i_valid),
      .i_coef_next(i_coef_next),
      .o_dec      (dec),
      .o_dec_valid(dec_valid),
      .o_dec_mode (dec_mode),
      .o_err      (err),
      .o_err_dec  (err_dec),
      .o_err_y    (err_y),
      .o_err_valid(err_valid),
      .o_err_coef (err_coef)
  );

  // ===========================================================================
  // Rate
  // ===========================================================================
  // The rate is free and changes only in reset, so both rates are proved
  rate_e rate_r;
  logic  rst_n_r;

  always_ff @(posedge i_clk) begin
    rate_r  <= i_rate;
    rst_n_r <= i_rst_n;
  end

  always_comb begin
    if (i_rst_n && rst_n_r) begin
      m_rate_stable : assume (i_rate == rate_r);
    end
  end

  // ===========================================================================
  // Set stage
  // ===========================================================================
  // Values derived from the set are formed from i_coef_next and registered
  // with the word, as the interface convention allows. State {p1, p2} holds
  // d(n-1) and d(n-2). The doubled threshold U = L(k-1) + L(k) + 2 F(p1, p2)
  // is formed exactly at 14 bits and saturated to -1024 .. +1024. F fits 13
  // bits and a saturated threshold 12, so the registers take those widths,
  // which lets the proof script merge them with the design's own.
  wide_t [STATES-1:0]                feedback;
  wide_t [STATES-1:0][NT_LEVELS-1:1] threshold;
  thr_t  [STATES-1:0][NT_LEVELS-1:1] clipped;
  coef_t                             coef_r;
  fb_t   [STATES-1:0]                feedback_now_r;
  thr_t  [STATES-1:0][NT_LEVELS-1:1] clipped_r;

  always_comb begin
    logic signed [LVL_W+A_W:0] product;
    for (int p1 = 0; p1 < NT_LEVELS; p1++) begin
      product = $signed({1'b0, i_coef_next.a}) * i_coef_next.level[p1];
      for (int p2 = 0; p2 < NT_LEVELS; p2++) begin
        if (i_coef_next.mode == MODE_DFE) begin
          feedback[p1*NT_LEVELS+p2] = wide_t'(i_coef_next.h1) * wide_t'(2 * p1 - 3)
              + wide_t'(i_coef_next.h2) * wide_t'(2 * p2 - 3);
        end else if (product < 0) begin
          feedback[p1*NT_LEVELS+p2] = wide_t'((product + 127) >>> A_W);
        end else begin
          feedback[p1*NT_LEVELS+p2] = wide_t'((product + 128) >>> A_W);
        end
      end
    end
    for (int state = 0; state < STATES; state++) begin
      for (int k = 1; k < NT_LEVELS; k++) begin
        threshold[state][k] = wide_t'(i_coef_next.level[k-1]) + wide_t'(i_coef_next.level[k])
            + (feedback[state] <<< 1);
        if (threshold[state][k] > wide_t'(THR_LIMIT)) clipped[state][k] = thr_t'(THR_LIMIT);
        else if (threshold[state][k] < wide_t'(-THR_LIMIT)) clipped[state][k] = thr_t'(-THR_LIMIT);
        else clipped[state][k] = thr_t'(threshold[state][k]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    coef_r <= i_coef_next;
    for (int state = 0; state < STATES; state++) begin
      feedback_now_r[state] <= fb_t'(feedback[state]);
    end
    clipped_r <= clipped;
  end

  // ===========================================================================
  // Serial DFE
  // ===========================================================================
  // The serial decision for state {p1, p2} counts the thresholds that 2 y
  // meets. The count is formed for all 16 states first and the chain then
  // walks the previous decisions, which is the same serial DFE. Each comparison
  // uses the saturated threshold, and a_exact_threshold shows for any FFE
  // output and any 14-bit threshold that saturation never changes the
  // outcome. The comparisons then take the hardware form of the
  // specification, which lets the equivalence sweep of the proof script
  // merge them with the design's own.
  sym_t [N_SYM-1:0][STATES-1:0] candidate;

  always_comb begin
    wide_t doubled;
    logic [1:0] count;
    for (int n = 0; n < N_SYM; n++) begin
      doubled = wide_t'(i_y[n]) <<< 1;
      for (int state = 0; state < STATES; state++) begin
        count = 2'd0;
        for (int k = 1; k < NT_LEVELS; k++) begin
          if (doubled >= wide_t'(clipped_r[state][k])) count = count + 2'd1;
        end
        candidate[n][state] = count;
      end
    end
  end

  // Saturation lemma
  wide_t any_doubled;
  wide_t any_clipped;

  always_comb begin
    any_doubled = wide_t'(i_any_y) <<< 1;
    if (i_any_threshold > wide_t'(THR_LIMIT)) any_clipped = wide_t'(THR_LIMIT);
    else if (i_any_threshold < wide_t'(-THR_LIMIT)) any_clipped = wide_t'(-THR_LIMIT);
    else any_clipped = i_any_threshold;
  end

  // ===========================================================================
  // Reference pipelines
  // ===========================================================================
  logic     [ERR_LAT:1]                         valid_r;
  sym_t     [DEC_LAT:1][ N_SYM-1:0][STATES-1:0] candidate_r;
  ffe_out_t [ERR_LAT:1][ N_SYM-1:0]             y_r;
  coef_t    [ERR_LAT:1]                         word_coef_r;
  fb_t      [ERR_LAT:1][STATES-1:0]             feedback_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[ERR_LAT-1:1], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    candidate_r <= {candidate_r[DEC_LAT-1:1], candidate};
    y_r         <= {y_r[ERR_LAT-1:1], i_y};
    word_coef_r <= {word_coef_r[ERR_LAT-1:1], coef_r};
    feedback_r  <= {feedback_r[ERR_LAT-1:1], feedback_now_r};
  end

  // ===========================================================================
  // Serial recurrence at the output
  // ===========================================================================
  // Every decision that leaves must be the serial decision for the two
  // decisions before it. Inside a segment these are the decisions of the
  // word. The first two symbols of a segment take them from the seed pair
  // that the select cell chose for the segment, which for segment 0 is the
  // word seed. The proof nt_lbdfe_seed shows that every such pair is the
  // last two decisions before the segment in the output stream, and the
  // word seed the last active pair of the previous valid word, (0, 0) after
  // reset. Valid words leave in order and exactly DEC_LAT cycles after they
  // enter (a_dec_valid), and the serial DFE over the active symbols is the
  // only stream that meets the recurrence from that seed, so by induction
  // over the symbols since reset every valid word equals the serial DFE of
  // the specification in either rate. Each check then spans a single symbol.
  localparam int NSEG = N_SYM / SEG;
  localparam int PAIR_W = 2 * SYM_W;

  typedef logic [PAIR_W-1:0] pair_t;

  pair_t [ NSEG-1:0] seg_seed_r;
  sym_t  [N_SYM-1:0] ref_dec;
  sym_t  [N_SYM-1:0] dec_r;

  always_ff @(posedge i_clk) begin
    seg_seed_r <= u_lbdfe.u_select.seg_seed;
  end

  always_comb begin
    sym_t first;
    sym_t second;
    for (int n = 0; n < N_SYM; n++) begin
      if (n % SEG == 0) begin
        {first, second} = seg_seed_r[n/SEG];
      end else if (n % SEG == 1) begin
        first  = dec[n-1];
        second = seg_seed_r[n/SEG][PAIR_W-1-:SYM_W];
      end else begin
        first  = dec[n-1];
        second = dec[n-2];
      end
      ref_dec[n] = candidate_r[DEC_LAT][n][{first, second}];
    end
  end

  always_ff @(posedge i_clk) begin
    dec_r <= dec;
  end

  // ===========================================================================
  // Expected errors
  // ===========================================================================
  // The errors of a word are formed when its decisions leave, from those
  // decisions and the word seed, and are registered to the error stage. The
  // difference is exact at 15 bits, the width of the hardware, which lets the
  // proof script merge the two. a_err_dec holds the decisions that leave
  // beside the errors equal to the checked ones.
  localparam int DIFF_W = FB_W + 2;

  typedef logic signed [DIFF_W-1:0] diff_t;

  err_t [N_SYM-1:0] ref_err;
  err_t [N_SYM-1:0] ref_err_r;

  always_comb begin
    diff_t value;
    sym_t  first;
    sym_t  second;
    for (int n = 0; n < N_SYM; n++) begin
      {first, second} = seg_seed_r[0];
      if (n == 1) begin
        second = first;
        first  = dec[0];
      end else if (n > 1) begin
        first  = dec[n-1];
        second = dec[n-2];
      end
      value = diff_t'(y_r[DEC_LAT][n]) - diff_t'(feedback_r[DEC_LAT][{first, second}])
          - diff_t'(word_coef_r[DEC_LAT].level[dec[n]]);
      if (value > diff_t'(ERR_MAX)) ref_err[n] = err_t'(ERR_MAX);
      else if (value < diff_t'(ERR_MIN)) ref_err[n] = err_t'(ERR_MIN);
      else ref_err[n] = err_t'(value);
    end
  end

  always_ff @(posedge i_clk) begin
    ref_err_r <= ref_err;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Checks start after the first reset cycle. The harness register starts
  // cleared, and the design starts from any state.
  logic checking_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) checking_r <= 1'b1;
  end

  always_comb begin
    a_exact_threshold : assert ((any_doubled >= any_clipped) == (any_doubled >= i_any_threshold));
    if (checking_r) begin
      a_dec_valid : assert (dec_valid == valid_r[DEC_LAT]);
      a_err_valid : assert (err_valid == valid_r[ERR_LAT]);
      a_dec_mode : assert (dec_mode == (dec_valid ? word_coef_r[DEC_LAT].mode : MODE_DFE));
      if (dec_valid) begin
        a_dec_equal : assert (dec == ref_dec);
      end
      if (err_valid) begin
        a_err_equal : assert (err == ref_err_r);
        a_err_dec : assert (err_dec == dec_r);
        a_err_y : assert (err_y == y_r[ERR_LAT]);
        a_err_coef : assert (err_coef == word_coef_r[ERR_LAT]);
      end
    end
  end

endmodule
