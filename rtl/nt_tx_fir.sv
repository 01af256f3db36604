// =============================================================================
// nt_tx_fir.sv : four-tap transmit FIR and DAC register
// =============================================================================

module nt_tx_fir
  import nt_pkg::*;
#(
    parameter int N_SYM = NT_SYMS
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  rate_e              i_rate,
    input  txtap_t             i_pre,
    input  txtap_t             i_main,
    input  txtap_t             i_post1,
    input  txtap_t             i_post2,
    input  sym_t   [N_SYM-1:0] i_sym,
    input  logic               i_valid,
    input  sym_t               i_next,
    output dac_t   [N_SYM-1:0] o_code
);

  // ===========================================================================
  // Widths and taps
  // ===========================================================================
  localparam int PROD_W = TXTAP_W + 2;
  localparam int SUM_W = PROD_W + 2;
  localparam int N_FIR = 4;
  localparam int PRE = 0;
  localparam int MAIN = 1;
  localparam int POST1 = 2;
  localparam int POST2 = 3;
  localparam int N_HISTORY = 2;
  localparam int EXT_LEN = N_HISTORY + N_SYM + 1;
  localparam int HALF_SYM = N_SYM / 2;

  localparam logic signed [SUM_W-1:0] CODE_MAX = SUM_W'((1 << (DAC_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] CODE_MIN = -SUM_W'(1 << (DAC_W - 1));

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // ===========================================================================
  // Tap multiples of the nominal symbols
  // ===========================================================================
  // The multiples are formed one stage early and registered with the word, so
  // the FIR stage starts from registers that fan out to every symbol.
  txtap_t [N_FIR-1:0]                taps;
  prod_t  [N_FIR-1:0][NT_LEVELS-1:0] multiple;
  prod_t  [N_FIR-1:0][NT_LEVELS-1:0] multiple_r;

  assign taps[PRE]   = i_pre;
  assign taps[MAIN]  = i_main;
  assign taps[POST1] = i_post1;
  assign taps[POST2] = i_post2;

  always_comb begin
    for (int t = 0; t < N_FIR; t++) begin
      multiple[t][2] = prod_t'(taps[t]);
      multiple[t][3] = prod_t'(taps[t]) + (prod_t'(taps[t]) <<< 1);
      multiple[t][1] = -multiple[t][2];
      multiple[t][0] = -multiple[t][3];
    end
  end

  always_ff @(posedge i_clk) begin
    multiple_r <= multiple;
  end

  // ===========================================================================
  // Sum and saturation
  // ===========================================================================
  // In R106 the pre tap of the last active symbol takes the next word in
  // place of symbol N_SYM/2, so the extended word is switched at that place.
  logic                 rate_r212;
  sym_t [N_HISTORY-1:0] history_r;
  sym_t [N_HISTORY-1:0] history_nxt;
  sym_t [  EXT_LEN-1:0] extended;
  sum_t [    N_SYM-1:0] sum;
  dac_t [    N_SYM-1:0] code;
  dac_t [    N_SYM-1:0] code_r;

  assign rate_r212 = (i_rate == RATE_R212);

  always_comb begin
    for (int h = 0; h < N_HISTORY; h++) begin
      extended[h] = history_r[h];
    end
    for (int n = 0; n < N_SYM; n++) begin
      extended[n+N_HISTORY] = i_sym[n];
    end
    extended[N_SYM+N_HISTORY] = i_next;
    if (!rate_r212) begin
      extended[HALF_SYM+N_HISTORY] = i_next;
    end
  end

  always_comb begin
    for (int n = 0; n < N_SYM; n++) begin
      sum[n] = sum_t'(multiple_r[PRE][extended[n+3]])
             + sum_t'(multiple_r[MAIN][extended[n+2]])
             + sum_t'(multiple_r[POST1][extended[n+1]])
             + sum_t'(multiple_r[POST2][extended[n]]);

      if (sum[n] > CODE_MAX) begin
        code[n] = dac_t'(CODE_MAX);
      end else if (sum[n] < CODE_MIN) begin
        code[n] = dac_t'(CODE_MIN);
      end else begin
        code[n] = dac_t'(sum[n]);
      end
    end
  end

  // ===========================================================================
  // History and DAC register
  // ===========================================================================
  assign history_nxt = rate_r212 ? i_sym[N_SYM-1-:N_HISTORY] : i_sym[HALF_SYM-1-:N_HISTORY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r <= '0;
      code_r    <= '0;
    end else if (i_valid) begin
      history_r                <= history_nxt;
      code_r[HALF_SYM-1:0]     <= code[HALF_SYM-1:0];
      code_r[N_SYM-1:HALF_SYM] <= rate_r212 ? code[N_SYM-1:HALF_SYM] : '0;
    end
  end

  assign o_code = code_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Code range: never beyond three times the summed tap magnitudes
  localparam int BOUND_W = SUM_W;

  logic signed [BOUND_W-1:0] tap_bound;

  always_comb begin
    tap_bound = '0;
    for (int t = 0; t < N_FIR; t++) begin
      tap_bound += multiple_r[t][3] < 0 ? -BOUND_W'(multiple_r[t][3]) : BOUND_W'(multiple_r[t][3]);
    end
  end

  for (genvar n = 0; n < N_SYM; n++) begin : g_assert_symbol
    a_code_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid |-> BOUND_W'(code[n]) <= tap_bound && BOUND_W'(code[n]) >= -tap_bound);
  end
`endif

endmodule
