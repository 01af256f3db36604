// =============================================================================
// nt_tx.sv : transmit path
// =============================================================================

module nt_tx
  import nt_pkg::*;
  import nt_prbs_pkg::*;
#(
    parameter  int N_SYM = NT_SYMS,
    localparam int CNT_W = 32
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  rate_e                 i_rate,
    input  logic    [2*N_SYM-1:0] i_tx_data,
    input  logic                  i_tx_valid,
    output logic                  o_tx_ready,
    input  tx_src_e               i_src,
    input  logic                  i_precode,
    input  txtap_t                i_fir_pre,
    input  txtap_t                i_fir_main,
    input  txtap_t                i_fir_post1,
    input  txtap_t                i_fir_post2,
    input  logic                  i_clr_cnt,
    output dac_t    [  N_SYM-1:0] o_dac_word,
    output logic                  o_underrun,
    output logic    [  CNT_W-1:0] o_underrun_cnt
);

  // ===========================================================================
  // Types and widths
  // ===========================================================================
  localparam int WORD_W = 2 * N_SYM;
  localparam int HALF_SYM = N_SYM / 2;
  localparam int HALF_W = WORD_W / 2;

  typedef struct packed {
    txtap_t pre;
    txtap_t main;
    txtap_t post1;
    txtap_t post2;
  } fir_taps_t;

  // ===========================================================================
  // Rate and active part of the word
  // ===========================================================================
  logic              rate_r212;
  logic [WORD_W-1:0] active_bits;

  assign rate_r212   = (i_rate == RATE_R212);
  assign active_bits = {{HALF_W{rate_r212}}, {HALF_W{1'b1}}};

  // ===========================================================================
  // Transmit valid and host handshake
  // ===========================================================================
  // Ready is also gated by the reset input itself, so it is low in the first
  // cycle of a reset that arrives under traffic.
  logic tx_ready_r;
  logic tx_valid;
  logic underrun_nxt;
  logic underrun_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_ready_r <= 1'b0;
    end else begin
      tx_ready_r <= 1'b1;
    end
  end

  assign tx_valid     = tx_ready_r && i_rst_n;
  assign o_tx_ready   = tx_valid;
  assign underrun_nxt = tx_valid && (i_src == TXSRC_HOST) && !i_tx_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      underrun_r <= 1'b0;
    end else begin
      underrun_r <= underrun_nxt;
    end
  end

  assign o_underrun = underrun_r;

  // ===========================================================================
  // Underrun counter
  // ===========================================================================
  logic [CNT_W-1:0] underrun_cnt_r;
  logic [CNT_W-1:0] underrun_cnt_nxt;

  always_comb begin
    underrun_cnt_nxt = underrun_cnt_r;
    if (i_clr_cnt) begin
      underrun_cnt_nxt = '0;
    end else if (underrun_nxt && underrun_cnt_r != '1) begin
      underrun_cnt_nxt = underrun_cnt_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      underrun_cnt_r <= '0;
    end else begin
      underrun_cnt_r <= underrun_cnt_nxt;
    end
  end

  assign o_underrun_cnt = underrun_cnt_r;

  // ===========================================================================
  // PRBS generators
  // ===========================================================================
  logic [WORD_W-1:0] prbs15_word;
  logic [WORD_W-1:0] prbs31_word;

  nt_tx_prbs #(
      .ORDER (PRBS15_ORDER),
      .STREAM(PRBS15_STREAM),
      .WIDTH (WORD_W)
  ) u_prbs15 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rate   (i_rate),
      .i_advance(tx_valid),
      .o_word   (prbs15_word)
  );

  nt_tx_prbs #(
      .ORDER (PRBS31_ORDER),
      .STREAM(PRBS31_STREAM),
      .WIDTH (WORD_W)
  ) u_prbs31 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rate   (i_rate),
      .i_advance(tx_valid),
      .o_word   (prbs31_word)
  );

  // ===========================================================================
  // Stage 1: source select
  // ===========================================================================
  logic      [WORD_W-1:0] source_word;
  logic      [WORD_W-1:0] source_active;
  logic      [WORD_W-1:0] bits_r;
  logic                   bits_valid_r;
  logic                   bits_precode_r;
  fir_taps_t              bits_taps_r;

  always_comb begin
    case (i_src)
      TXSRC_HOST:   source_word = i_tx_valid ? i_tx_data : '0;
      TXSRC_PRBS15: source_word = prbs15_word;
      TXSRC_PRBS31: source_word = prbs31_word;
      TXSRC_ZERO:   source_word = '0;
    endcase
  end

  // The inactive half enters as zero bits, so it does not toggle in R106
  assign source_active = source_word & active_bits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bits_valid_r   <= 1'b0;
      bits_precode_r <= 1'b0;
    end else begin
      bits_valid_r   <= tx_valid;
      bits_precode_r <= i_precode;
    end
  end

  always_ff @(posedge i_clk) begin
    bits_r            <= source_active;
    bits_taps_r.pre   <= i_fir_pre;
    bits_taps_r.main  <= i_fir_main;
    bits_taps_r.post1 <= i_fir_post1;
    bits_taps_r.post2 <= i_fir_post2;
  end

  // ===========================================================================
  // Stage 2: Gray map and precoder
  // ===========================================================================
  sym_t [N_SYM-1:0] gray;
  sym_t [N_SYM-1:0] precoded;
  sym_t             carry_r;
  sym_t             carry_nxt;
  sym_t [N_SYM-1:0] sym_r;
  logic             sym_valid_r;

  always_comb begin
    for (int n = 0; n < N_SYM; n++) begin
      gray[n] = {bits_r[2*n+1], bits_r[2*n+1] ^ bits_r[2*n]};
    end
  end

  nt_tx_precode #(
      .N_SYM(N_SYM)
  ) u_precode (
      .i_gray  (gray),
      .i_carry (carry_r),
      .i_enable(bits_precode_r),
      .o_sym   (precoded)
  );

  assign carry_nxt = rate_r212 ? precoded[N_SYM-1] : precoded[HALF_SYM-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_r     <= '0;
      sym_valid_r <= 1'b0;
    end else begin
      if (bits_valid_r) begin
        carry_r <= carry_nxt;
      end
      sym_valid_r <= bits_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sym_r <= precoded;
  end

  // ===========================================================================
  // Stage 3: FIR and DAC register
  // ===========================================================================
  // The pre tap of the last active symbol needs the first symbol of the next
  // word, which is taken from the precoder output of the word one stage behind.
  nt_tx_fir #(
      .N_SYM(N_SYM)
  ) u_fir (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_rate (i_rate),
      .i_pre  (bits_taps_r.pre),
      .i_main (bits_taps_r.main),
      .i_post1(bits_taps_r.post1),
      .i_post2(bits_taps_r.post2),
      .i_sym  (sym_r),
      .i_valid(sym_valid_r),
      .i_next (precoded[0]),
      .o_code (o_dac_word)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (N_SYM % 2 == 0 && N_SYM >= 4)
    else $fatal(1, "word must hold an even number of at least 4 symbols");
  end

  a_rate_stable :
  assert property (@(posedge i_clk) i_rst_n && $past(i_rst_n) |-> $stable(i_rate));

  a_idle_codes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !rate_r212 |-> o_dac_word[N_SYM-1:HALF_SYM] == '0);

  a_ready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_tx_ready);

  a_ready_run :
  assert property (@(posedge i_clk) i_rst_n && $past(i_rst_n) |-> o_tx_ready);

  // Each underrun adds one to the count as it stands
  a_underrun_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_clr_cnt |-> underrun_cnt_nxt == underrun_cnt_r
      + CNT_W'(underrun_nxt && underrun_cnt_r != '1));

  a_underrun_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_underrun |-> $past(
      i_src == TXSRC_HOST && !i_tx_valid && o_tx_ready
  ));

  // The FIR stage consumes the first symbol of the word behind it.
  a_next_word_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sym_valid_r |-> bits_valid_r);

  a_carry_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bits_valid_r |=> $stable(carry_r));

  // Precoder prefix against the serial recurrence
  for (genvar n = 0; n < N_SYM; n++) begin : g_assert_symbol
    sym_t previous_sym;

    if (n == 0) begin : g_first
      assign previous_sym = carry_r;
    end else begin : g_rest
      assign previous_sym = precoded[n-1];
    end

    a_precode_recurrence :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bits_valid_r && bits_precode_r |-> precoded[n] + previous_sym == gray[n]);
  end
`endif

endmodule
