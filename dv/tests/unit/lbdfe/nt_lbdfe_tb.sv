// =============================================================================
// nt_lbdfe_tb.sv : nt_lbdfe against a serial two-tap DFE
// =============================================================================

module nt_lbdfe_tb
  import nt_pkg::*;
#(
    parameter int N_SYM = NT_SYMS,
    parameter int SEG   = NT_SEG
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
    output coef_t                 o_err_coef,
    output logic      [     31:0] o_sva_failures
);

  localparam int DEC_LAT = DFE_LATENCY;
  localparam int ERR_LAT = DFE_ERR_LATENCY;
  localparam int ERR_MAX = 2 ** (ERR_W - 1) - 1;
  localparam int ERR_MIN = -(2 ** (ERR_W - 1));
  localparam int HALF_SYM = N_SYM / 2;

  // ===========================================================================
  // Design
  // ===========================================================================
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
      .o_dec      (o_dec),
      .o_dec_valid(o_dec_valid),
      .o_dec_mode (o_dec_mode),
      .o_err      (o_err),
      .o_err_dec  (o_err_dec),
      .o_err_y    (o_err_y),
      .o_err_valid(o_err_valid),
      .o_err_coef (o_err_coef)
  );

  // ===========================================================================
  // Serial reference
  // ===========================================================================
  // F(d(n-1), d(n-2)) of the set, exact
  function automatic int feedback(coef_t coef, sym_t first, sym_t second);
    int product;
    if (coef.mode == MODE_DFE) begin
      return int'(coef.h1) * (2 * int'(first) - 3) + int'(coef.h2) * (2 * int'(second) - 3);
    end
    product = int'(coef.a) * int'(coef.level[first]);
    return int'(round_shift(64'(product), A_W));
  endfunction

  // Serial decision of y for the two decisions before it
  function automatic sym_t decide(coef_t coef, ffe_out_t y, sym_t first, sym_t second);
    int offset;
    int count;
    offset = int'(y) - feedback(coef, first, second);
    count  = 0;
    for (int k = 1; k < NT_LEVELS; k++) begin
      if (2 * offset >= int'(coef.level[k-1]) + int'(coef.level[k])) count++;
    end
    return sym_t'(count);
  endfunction

  function automatic int saturate_err(int value);
    if (value > ERR_MAX) return ERR_MAX;
    if (value < ERR_MIN) return ERR_MIN;
    return value;
  endfunction

  // The set of the word on i_y is the one offered on i_coef_next a cycle
  // before. The seed is (d(-1), d(-2)), the last two active decisions of the
  // last valid word. The serial chain runs on over the whole word, so in R106
  // its upper half is the continuation that the unit document gives.
  coef_t             coef_r;
  sym_t              seed_first_r;
  sym_t              seed_second_r;
  sym_t  [N_SYM-1:0] ref_dec;
  err_t  [N_SYM-1:0] ref_err;

  always_ff @(posedge i_clk) begin
    coef_r <= i_coef_next;
  end

  always_comb begin
    sym_t first;
    sym_t second;
    int   offset;
    int   count;
    first  = seed_first_r;
    second = seed_second_r;
    for (int n = 0; n < N_SYM; n++) begin
      offset = int'(i_y[n]) - feedback(coef_r, first, second);
      count  = 0;
      for (int k = 1; k < NT_LEVELS; k++) begin
        if (2 * offset >= int'(coef_r.level[k-1]) + int'(coef_r.level[k])) count++;
      end
      ref_dec[n] = sym_t'(count);
      ref_err[n] = err_t'(saturate_err(offset - int'(coef_r.level[count])));
      second     = first;
      first      = ref_dec[n];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seed_first_r  <= '0;
      seed_second_r <= '0;
    end else if (i_valid && i_rate == RATE_R212) begin
      seed_first_r  <= ref_dec[N_SYM-1];
      seed_second_r <= ref_dec[N_SYM-2];
    end else if (i_valid) begin
      seed_first_r  <= ref_dec[HALF_SYM-1];
      seed_second_r <= ref_dec[HALF_SYM-2];
    end
  end

  // ===========================================================================
  // Reference pipelines
  // ===========================================================================
  logic     [ERR_LAT:1]            valid_r;
  sym_t     [ERR_LAT:1][N_SYM-1:0] dec_r;
  err_t     [ERR_LAT:1][N_SYM-1:0] err_r;
  ffe_out_t [ERR_LAT:1][N_SYM-1:0] y_r;
  coef_t    [ERR_LAT:1]            word_coef_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[ERR_LAT-1:1], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    dec_r       <= {dec_r[ERR_LAT-1:1], ref_dec};
    err_r       <= {err_r[ERR_LAT-1:1], ref_err};
    y_r         <= {y_r[ERR_LAT-1:1], i_y};
    word_coef_r <= {word_coef_r[ERR_LAT-1:1], coef_r};
  end

  // ===========================================================================
  // Serial recurrence at the output
  // ===========================================================================
  // The property of the equivalence proof: every decision that leaves is the
  // serial decision for the two decisions before it in the output stream
  sym_t             out_first_r;
  sym_t             out_second_r;
  sym_t [N_SYM-1:0] recurrence_dec;

  always_comb begin
    sym_t first;
    sym_t second;
    for (int n = 0; n < N_SYM; n++) begin
      first             = (n == 0) ? out_first_r : o_dec[n-1];
      second            = (n == 0) ? out_second_r : (n == 1) ? out_first_r : o_dec[n-2];
      recurrence_dec[n] = decide(word_coef_r[DEC_LAT], y_r[DEC_LAT][n], first, second);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_first_r  <= '0;
      out_second_r <= '0;
    end else if (o_dec_valid && i_rate == RATE_R212) begin
      out_first_r  <= o_dec[N_SYM-1];
      out_second_r <= o_dec[N_SYM-2];
    end else if (o_dec_valid) begin
      out_first_r  <= o_dec[HALF_SYM-1];
      out_second_r <= o_dec[HALF_SYM-2];
    end
  end

  // ===========================================================================
  // Failure count
  // ===========================================================================
  // Failing assertions count here instead of stopping the simulation, so the
  // cocotb scoreboard can still report its own short case for the same cycle.
  logic [31:0] fail_valid_r;
  logic [31:0] fail_dec_r;
  logic [31:0] fail_mode_r;
  logic [31:0] fail_err_r;

  initial begin
    fail_valid_r = '0;
    fail_dec_r   = '0;
    fail_mode_r  = '0;
    fail_err_r   = '0;
  end

  assign o_sva_failures = fail_valid_r + fail_dec_r + fail_mode_r + fail_err_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_dec_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_dec_valid == valid_r[DEC_LAT]) && (o_err_valid == valid_r[ERR_LAT]))
  else begin
    fail_valid_r++;
    $display("%t SVA a_dec_valid: dec/err valid seen %b/%b, expected %b/%b", $time, o_dec_valid,
             o_err_valid, valid_r[DEC_LAT], valid_r[ERR_LAT]);
  end

  a_dec_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_valid |-> (o_dec == dec_r[DEC_LAT]))
  else begin
    fail_dec_r++;
    $display("%t SVA a_dec_equal: o_dec differs from the serial DFE", $time);
  end

  a_dec_recurrence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_valid |-> (o_dec == recurrence_dec))
  else begin
    fail_dec_r++;
    $display("%t SVA a_dec_recurrence: o_dec breaks the serial recurrence", $time);
  end

  a_dec_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_mode == (o_dec_valid ? word_coef_r[DEC_LAT].mode : MODE_DFE))
  else begin
    fail_mode_r++;
    $display("%t SVA a_dec_mode: o_dec_mode %0d", $time, o_dec_mode);
  end

  a_err_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err_valid |-> (o_err == err_r[ERR_LAT]) && (o_err_dec == dec_r[ERR_LAT])
          && (o_err_y == y_r[ERR_LAT]) && (o_err_coef == word_coef_r[ERR_LAT]))
  else begin
    fail_err_r++;
    $display("%t SVA a_err_equal: error word differs from the serial DFE", $time);
  end

endmodule
