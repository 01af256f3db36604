// =============================================================================
// nt_ffe.sv : 24-tap polyphase feed-forward equalizer
// =============================================================================

module nt_ffe
  import nt_pkg::*;
  import nt_ffe_pkg::*;
#(
    parameter int N_SYM       = NT_SYMS,
    parameter int PHASE_GROUP = GROUP
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  rate_e                i_rate,
    input  sample_t  [N_SYM-1:0] i_word,
    input  logic                 i_valid,
    input  coef_t                i_coef_next,
    output ffe_out_t [N_SYM-1:0] o_y,
    output logic                 o_valid,
    output coef_t                o_coef_next
);

  localparam int GROUPS = N_SYM / PHASE_GROUP;
  localparam int LATENCY = 6;
  localparam int EXT = N_SYM + TAIL;
  localparam int HALF = N_SYM / 2;
  localparam int LEVELS_FIRST = 6;
  localparam int LEVELS_ALL = csa_depth(PP_ROWS);
  localparam int ROWS_MID = csa_rows(PP_ROWS, LEVELS_FIRST);

  // Sign bits of the rows are inverted, so every row is a positive number and
  // needs no sign extension. The constant row takes back the 2^(MULT_W-1) of
  // each inverted sign and adds the rounding half.
  localparam int SIGN_BIAS = NT_TAPS * ((1 << (MULT_W - 1)) + (1 << (MULT_W - 1 + DIGIT_SHIFT)) +
                                        (1 << (MULT_W - 1 + 2 * DIGIT_SHIFT)));
  localparam row_t CONST_ROW = row_t'((1 << (FFE_SHIFT - 1)) - SIGN_BIAS);

  localparam logic signed [ROUND_W-1:0] Y_MAX = ROUND_W'((1 << (Y_W - 1)) - 1);
  localparam logic signed [ROUND_W-1:0] Y_MIN = ROUND_W'(-(1 << (Y_W - 1)));

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================
  logic [LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[LATENCY-2:0], i_valid};
  end

  assign o_valid = valid_r[LATENCY-1];

  // ===========================================================================
  // Coefficient set pipeline
  // ===========================================================================
  // coef_r holds the set of the word on i_word. The set leaves on
  // o_coef_next one cycle ahead of its word on o_y.
  coef_t coef_r;
  coef_t coef_pipe_r[LATENCY-1];

  always_ff @(posedge i_clk) begin
    coef_r         <= i_coef_next;
    coef_pipe_r[0] <= coef_r;
    for (int stage = 1; stage < LATENCY - 1; stage++) coef_pipe_r[stage] <= coef_pipe_r[stage-1];
  end

  assign o_coef_next = coef_pipe_r[LATENCY-2];

  // ===========================================================================
  // Stage 1: tap multiples
  // ===========================================================================
  // One copy per group of phases keeps the tap fan-out down. The copies are
  // identical, so keep stops synthesis from merging them.
  tap_mult_t mult_nxt[NT_TAPS];
  (* keep *)tap_mult_t mult_r  [ GROUPS] [NT_TAPS];

  always_comb begin
    for (int k = 0; k < NT_TAPS; k++) begin
      mult_nxt[k].c  = coef_r.ffe[k];
      mult_nxt[k].c3 = (MULT_W'(coef_r.ffe[k]) <<< 1) + MULT_W'(coef_r.ffe[k]);
      mult_nxt[k].cn = -NEG_W'(coef_r.ffe[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int group = 0; group < GROUPS; group++) mult_r[group] <= mult_nxt;
  end

  // ===========================================================================
  // Stage 1: Booth digits and tail
  // ===========================================================================
  // The tail holds the last TAIL digits of the active samples of valid
  // words. It is a loop state, so it resets to zero digits and loads only from
  // valid words. In R106 it ends at sample HALF-1.
  booth_t            digit_r   [N_SYM];
  booth_t [TAIL-1:0] tail_r;
  booth_t            ext_digit [  EXT];
  logic              full_rate;

  assign full_rate = (i_rate == RATE_R212);

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_SYM; i++) digit_r[i] <= booth_encode(i_word[i]);
  end

  always_comb begin
    for (int i = 0; i < TAIL; i++) ext_digit[i] = tail_r[i];
    for (int i = 0; i < N_SYM; i++) ext_digit[TAIL+i] = digit_r[i];
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < TAIL; i++) begin
      if (!i_rst_n) tail_r[i] <= '0;
      else if (valid_r[0]) tail_r[i] <= full_rate ? ext_digit[N_SYM+i] : ext_digit[HALF+i];
    end
  end

  // ===========================================================================
  // Symbol lanes
  // ===========================================================================
  // Compressor rows run across the word as one vector, SUM_W bits per symbol.
  // Every row value sits inside its lane, and each carry row is masked at the
  // lane boundary, so no bit ever crosses from one symbol into the next.
  localparam int LANES_W = N_SYM * SUM_W;
  localparam int EXT_W = EXT * SUM_W;
  localparam int GROUP_W = PHASE_GROUP * SUM_W;
  localparam int BASE_W = $clog2(EXT_W);

  typedef logic [LANES_W-1:0] lanes_t;
  typedef logic [EXT_W-1:0] ext_lanes_t;

  localparam row_t FIELD = row_t'((1 << MULT_W) - 1);
  localparam row_t FIELD_MSB = row_t'(1 << (MULT_W - 1));
  localparam lanes_t LANE_FIELD = {N_SYM{FIELD}};
  localparam lanes_t LANE_MSB = {N_SYM{FIELD_MSB}};
  localparam lanes_t LANE_LSB = {N_SYM{row_t'(1)}};
  localparam lanes_t LANE_CONST = {N_SYM{CONST_ROW}};

  typedef lanes_t rows_t[PP_ROWS];

  // 3:2 levels first .. last-1 held in place, carries masked at the lane
  // boundary. The function stays in the module rather than in the package,
  // because the row width follows N_SYM, and the slang front end of Yosys
  // fails on a parameterized class that would carry it.
  function automatic rows_t compress(input rows_t rows, input int first, input int last);
    for (int level = first; level < last; level++) begin
      int count;
      int triples;
      count   = csa_rows(PP_ROWS, level);
      triples = count / 3;
      for (int triple = 0; triple < triples; triple++) begin
        lanes_t a;
        lanes_t b;
        lanes_t c;
        a                = rows[3*triple];
        b                = rows[3*triple+1];
        c                = rows[3*triple+2];
        rows[2*triple]   = a ^ b ^ c;
        rows[2*triple+1] = (((a & b) | (a & c) | (b & c)) << 1) & ~LANE_LSB;
      end
      for (int rest = 3 * triples; rest < count; rest++) rows[rest-triples] = rows[rest];
    end
    return rows;
  endfunction

  // ===========================================================================
  // Stage 2: partial products and first compressor levels
  // ===========================================================================
  // Each digit decision of a sample fills the multiple field of its lane, so
  // the partial products of tap k are the digit masks shifted by k lanes.
  // Each group copy of the tap multiples feeds the lanes of its own phases.
  // Rows are ordered by digit so that each triple of the first level has
  // aligned bit ranges. The +1 of an inverted low digit rides in the empty
  // low bits of the top-digit row of the same tap.
  //
  // The stage is computed inside the clocked block so that simulators with
  // writable signals evaluate it once per clock edge rather than on every
  // input change.
  lanes_t mid_r[ROWS_MID];

  always_ff @(posedge i_clk) begin
    ext_lanes_t low_mag_mask[LOW_DIGITS] [4];
    ext_lanes_t low_neg_mask[LOW_DIGITS];
    ext_lanes_t top_mask    [         4];
    lanes_t     times1_lanes[   NT_TAPS];
    lanes_t     times3_lanes[   NT_TAPS];
    lanes_t     minus1_lanes[   NT_TAPS];
    lanes_t     rows        [   PP_ROWS];

    // Digit masks
    for (int i = 0; i < EXT; i++) begin
      for (int d = 0; d < LOW_DIGITS; d++) begin
        for (int m = 0; m < 4; m++) begin
          low_mag_mask[d][m][i*SUM_W+:SUM_W] = ext_digit[i].low[d].mag[m] ? FIELD : '0;
        end
        low_neg_mask[d][i*SUM_W+:SUM_W] = ext_digit[i].low[d].neg ? FIELD : '0;
      end
      top_mask[0][i*SUM_W+:SUM_W] = ext_digit[i].top.plus1 ? FIELD : '0;
      top_mask[1][i*SUM_W+:SUM_W] = ext_digit[i].top.plus2 ? FIELD : '0;
      top_mask[2][i*SUM_W+:SUM_W] = ext_digit[i].top.minus1 ? FIELD : '0;
      top_mask[3][i*SUM_W+:SUM_W] = ext_digit[i].top.minus2 ? FIELD : '0;
    end

    // Tap multiples in lanes
    for (int k = 0; k < NT_TAPS; k++) begin
      for (int group = 0; group < GROUPS; group++) begin
        logic [MULT_W-1:0] times1;
        logic [MULT_W-1:0] times3;
        logic [MULT_W-1:0] minus1;
        times1 = MULT_W'(mult_r[group][k].c);
        times3 = mult_r[group][k].c3;
        minus1 = MULT_W'(mult_r[group][k].cn);
        times1_lanes[k][group*GROUP_W+:GROUP_W] = {PHASE_GROUP{row_t'(times1)}};
        times3_lanes[k][group*GROUP_W+:GROUP_W] = {PHASE_GROUP{row_t'(times3)}};
        minus1_lanes[k][group*GROUP_W+:GROUP_W] = {PHASE_GROUP{row_t'(minus1)}};
      end
    end

    // Partial products
    for (int k = 0; k < NT_TAPS; k++) begin
      lanes_t              times1;
      lanes_t              times2;
      lanes_t              times4;
      lanes_t              minus1;
      lanes_t              minus2;
      lanes_t              product;
      logic   [BASE_W-1:0] base;
      base   = BASE_W'((TAIL - k) * SUM_W);
      times1 = times1_lanes[k];
      times2 = (times1 << 1) & LANE_FIELD;
      times4 = (times1 << 2) & LANE_FIELD;
      minus1 = minus1_lanes[k];
      minus2 = (minus1 << 1) & LANE_FIELD;

      for (int d = 0; d < LOW_DIGITS; d++) begin
        product = (low_mag_mask[d][0][base+:LANES_W] & times1) |
                  (low_mag_mask[d][1][base+:LANES_W] & times2) |
                  (low_mag_mask[d][2][base+:LANES_W] & times3_lanes[k]) |
                  (low_mag_mask[d][3][base+:LANES_W] & times4);
        product = product ^ low_neg_mask[d][base+:LANES_W] ^ LANE_MSB;
        rows[d*NT_TAPS+k] = product << (d * DIGIT_SHIFT);
      end

      product = (top_mask[0][base+:LANES_W] & times1) |
                (top_mask[1][base+:LANES_W] & times2) |
                (top_mask[2][base+:LANES_W] & minus1) |
                (top_mask[3][base+:LANES_W] & minus2);
      rows[LOW_DIGITS*NT_TAPS+k] =
          ((product ^ LANE_MSB) << (LOW_DIGITS * DIGIT_SHIFT)) |
          ((low_neg_mask[1][base+:LANES_W] & LANE_LSB) << DIGIT_SHIFT) |
          (low_neg_mask[0][base+:LANES_W] & LANE_LSB);
    end
    rows[PP_ROWS-1] = LANE_CONST;

    // First 3:2 levels
    rows = compress(rows, 0, LEVELS_FIRST);

    for (int r = 0; r < ROWS_MID; r++) mid_r[r] <= rows[r];
  end

  // ===========================================================================
  // Stage 3: remaining compressor levels
  // ===========================================================================
  lanes_t pair_r[2];

  always_ff @(posedge i_clk) begin
    lanes_t rows[PP_ROWS];
    rows = '{default: '0};
    for (int r = 0; r < ROWS_MID; r++) rows[r] = mid_r[r];

    rows = compress(rows, LEVELS_FIRST, LEVELS_ALL);

    pair_r[0] <= rows[0];
    pair_r[1] <= rows[1];
  end

  // ===========================================================================
  // Stage 4: carry-propagate add
  // ===========================================================================
  // The sum already holds the rounding half
  row_t sum_r[N_SYM];

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < N_SYM; j++)
    sum_r[j] <= pair_r[0][j*SUM_W+:SUM_W] + pair_r[1][j*SUM_W+:SUM_W];
  end

  // ===========================================================================
  // Stage 5: round half away from zero
  // ===========================================================================
  // A negative sum exactly on the half was rounded up by the added half, so
  // it takes one off.
  logic signed [ROUND_W-1:0] rounded_r[N_SYM];

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < N_SYM; j++) begin
      logic signed [ROUND_W-1:0] scaled;
      logic                      tie_down;
      scaled   = sum_r[j][SUM_W-1:FFE_SHIFT];
      tie_down = (sum_r[j][FFE_SHIFT-1:0] == '0) && (sum_r[j][SUM_W-1] || (scaled == '0));
      rounded_r[j] <= scaled - ROUND_W'(tie_down);
    end
  end

  // ===========================================================================
  // Stage 6: saturate
  // ===========================================================================
  ffe_out_t [N_SYM-1:0] y_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < N_SYM; j++) begin
      if (rounded_r[j] > Y_MAX) y_r[j] <= ffe_out_t'(Y_MAX);
      else if (rounded_r[j] < Y_MIN) y_r[j] <= ffe_out_t'(Y_MIN);
      else y_r[j] <= ffe_out_t'(rounded_r[j]);
    end
  end

  assign o_y = y_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (PHASE_GROUP > 0 && N_SYM % PHASE_GROUP == 0)
    else $fatal(1, "nt_ffe: N_SYM must be a multiple of PHASE_GROUP (%0d)", PHASE_GROUP);
    assert (N_SYM % 2 == 0)
    else $fatal(1, "nt_ffe: N_SYM must be even");
  end

  assert property (@(posedge i_clk) i_rst_n && $past(i_rst_n) |-> $stable(i_rate));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |-> ##LATENCY !o_valid);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !valid_r[0] |=> $stable(tail_r));
`endif

endmodule
