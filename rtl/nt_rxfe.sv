// =============================================================================
// nt_rxfe.sv : ADC input, slice correction, rail count, signal detect
// =============================================================================

module nt_rxfe
  import nt_pkg::*;
#(
    parameter int N_SYM   = NT_SYMS,
    parameter int N_SLICE = NT_SLICES
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  rate_e                   i_rate,
    // Datapath
    input  sample_t   [  N_SYM-1:0] i_adc_word,
    input  dac_t      [  N_SYM-1:0] i_dac_word,
    input  logic                    i_loopback,
    input  coef_t                   i_live_coef,
    output sample_t   [  N_SYM-1:0] o_word,
    output logic                    o_valid,
    output coef_t                   o_coef_next,
    // Slice registers
    input  logic                    i_slice_we_ofs,
    input  logic                    i_slice_we_gain,
    input  logic      [        4:0] i_slice_idx,
    input  ofs_t                    i_slice_ofs,
    input  gain_t                   i_slice_gain,
    output ofs_t      [N_SLICE-1:0] o_slice_ofs,
    output gain_t     [N_SLICE-1:0] o_slice_gain,
    output ofs_t      [N_SLICE-1:0] o_slice_ofs_lg,
    output gain_t     [N_SLICE-1:0] o_slice_gain_lg,
    // Slice adaptation
    input  snap_cmd_t               i_snap,
    input  logic                    i_adapt_en,
    input  logic                    i_adapt_hold,
    input  logic      [        3:0] i_slice_win,
    input  logic                    i_offset_freeze,
    input  logic                    i_gain_freeze,
    // Signal detect
    input  logic      [        3:0] i_sd_win,
    input  logic      [        7:0] i_sd_on,
    input  logic      [        7:0] i_sd_off,
    output logic                    o_sig_det,
    // Rail counter
    input  logic                    i_clr_cnt,
    output logic      [       31:0] o_sat_cnt,
    output logic                    o_sat_event
);

  localparam int DIFF_W = OFS_W + 1;
  localparam int PROD_W = DIFF_W + GAIN_W;
  localparam int CORR_SHIFT = OFS_FRAC + GAIN_FRAC;
  localparam int ROUND_W = PROD_W - CORR_SHIFT;
  localparam int RAIL_W = $clog2(N_SYM + 1);
  localparam int CNT_W = 32;
  localparam int HALF = N_SYM / 2;

  localparam int X_MAX = (1 << (ADC_W - 1)) - 1;
  localparam int X_MIN = -(1 << (ADC_W - 1));
  localparam logic signed [ROUND_W-1:0] ROUND_MAX = ROUND_W'(X_MAX);
  localparam logic signed [ROUND_W-1:0] ROUND_MIN = ROUND_W'(X_MIN);

  // Upper half idle in R106
  logic idle_upper;

  assign idle_upper = (i_rate == RATE_R106);

  // ===========================================================================
  // Stage 1: input register and loopback mux
  // ===========================================================================
  // The input register holds a valid word in every cycle after reset. Idle
  // samples load zero, so the rail counter and the product stage never see
  // them.
  sample_t [N_SYM-1:0] in_word_r;
  logic                in_valid_r;
  coef_t               in_coef_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_SYM; i++) begin
      if (i >= HALF && idle_upper) in_word_r[i] <= '0;
      else in_word_r[i] <= i_loopback ? sample_t'({i_dac_word[i], 1'b0}) : i_adc_word[i];
    end
    in_coef_r <= i_live_coef;
    if (!i_rst_n) in_valid_r <= 1'b0;
    else in_valid_r <= 1'b1;
  end

  // ===========================================================================
  // Stage 2: offset and gain product
  // ===========================================================================
  logic signed [PROD_W-1:0] prod_r       [N_SYM];
  logic                     prod_valid_r;
  coef_t                    prod_coef_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_SYM; i++) begin
      logic signed [DIFF_W-1:0] diff;
      logic signed [  GAIN_W:0] gain;
      diff = (DIFF_W'(in_word_r[i]) <<< OFS_FRAC) - DIFF_W'(o_slice_ofs[i%N_SLICE]);
      gain = {1'b0, o_slice_gain[i%N_SLICE]};
      prod_r[i] <= PROD_W'(diff * gain);
    end
    prod_coef_r <= in_coef_r;
    if (!i_rst_n) prod_valid_r <= 1'b0;
    else prod_valid_r <= in_valid_r;
  end

  assign o_coef_next = prod_coef_r;

  // ===========================================================================
  // Stage 3: round and saturate
  // ===========================================================================
  // An idle product is -o(s) g(s), so the idle half is zeroed again here
  sample_t [N_SYM-1:0] word_r;
  logic                word_valid_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_SYM; i++) begin
      logic signed [ PROD_W-1:0] biased;
      logic signed [ROUND_W-1:0] rounded;
      biased  = prod_r[i] + PROD_W'((1 << (CORR_SHIFT - 1)) - (prod_r[i] < 0 ? 1 : 0));
      rounded = ROUND_W'(biased >>> CORR_SHIFT);
      if (i >= HALF && idle_upper) word_r[i] <= '0;
      else if (rounded > ROUND_MAX) word_r[i] <= sample_t'(X_MAX);
      else if (rounded < ROUND_MIN) word_r[i] <= sample_t'(X_MIN);
      else word_r[i] <= sample_t'(rounded);
    end
    if (!i_rst_n) word_valid_r <= 1'b0;
    else word_valid_r <= prod_valid_r;
  end

  assign o_word  = word_r;
  assign o_valid = word_valid_r;

  // ===========================================================================
  // Slice banks
  // ===========================================================================
  nt_rxfe_slice #(
      .N_SYM  (N_SYM),
      .N_SLICE(N_SLICE)
  ) u_slice (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rate         (i_rate),
      .i_word         (word_r),
      .i_valid        (word_valid_r),
      .i_enable       (i_adapt_en),
      .i_hold         (i_adapt_hold),
      .i_win          (i_slice_win),
      .i_offset_freeze(i_offset_freeze),
      .i_gain_freeze  (i_gain_freeze),
      .i_we_ofs       (i_slice_we_ofs),
      .i_we_gain      (i_slice_we_gain),
      .i_idx          (i_slice_idx),
      .i_ofs          (i_slice_ofs),
      .i_gain         (i_slice_gain),
      .i_snap         (i_snap),
      .o_ofs          (o_slice_ofs),
      .o_gain         (o_slice_gain),
      .o_ofs_lg       (o_slice_ofs_lg),
      .o_gain_lg      (o_slice_gain_lg)
  );

  // ===========================================================================
  // Rail counter
  // ===========================================================================
  // Counts input-register samples at either rail, idle samples being zero. A
  // clear wins over the increment of the same cycle.
  logic [RAIL_W-1:0] rail_nxt;
  logic [RAIL_W-1:0] rail_r;
  logic [ CNT_W-1:0] sat_cnt_r;
  logic [ CNT_W-1:0] sat_cnt_nxt;
  logic              sat_event_r;
  logic              sat_event_nxt;
  logic [   CNT_W:0] sat_sum;

  always_comb begin
    rail_nxt = '0;
    for (int i = 0; i < N_SYM; i++) begin
      rail_nxt += RAIL_W'((in_word_r[i] == sample_t'(X_MAX)) || (in_word_r[i] == sample_t'(X_MIN)));
    end
  end

  assign sat_sum = {1'b0, sat_cnt_r} + (CNT_W + 1)'(rail_r);

  always_comb begin
    if (i_clr_cnt) begin
      sat_cnt_nxt   = '0;
      sat_event_nxt = 1'b0;
    end else begin
      sat_cnt_nxt   = sat_sum[CNT_W] ? '1 : sat_sum[CNT_W-1:0];
      sat_event_nxt = (rail_r != '0) && (sat_cnt_r != '1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rail_r      <= '0;
      sat_cnt_r   <= '0;
      sat_event_r <= 1'b0;
    end else begin
      rail_r      <= in_valid_r ? rail_nxt : '0;
      sat_cnt_r   <= sat_cnt_nxt;
      sat_event_r <= sat_event_nxt;
    end
  end

  assign o_sat_cnt   = sat_cnt_r;
  assign o_sat_event = sat_event_r;

  // ===========================================================================
  // Signal detect
  // ===========================================================================
  nt_rxfe_sigdet #(
      .N_SYM  (N_SYM),
      .N_SLICE(N_SLICE)
  ) u_sigdet (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rate   (i_rate),
      .i_word   (word_r),
      .i_valid  (word_valid_r),
      .i_win    (i_sd_win),
      .i_on     (i_sd_on),
      .i_off    (i_sd_off),
      .o_sig_det(o_sig_det)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (N_SYM % (2 * N_SLICE) == 0)
    else $fatal(1, "nt_rxfe: N_SYM must be a multiple of 2 N_SLICE");
  end

  assert property (@(posedge i_clk) i_rst_n && $past(i_rst_n) |-> $stable(i_rate));

  // Idle half at zero in R106
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && idle_upper |-> in_word_r[N_SYM-1:HALF] == '0 && word_r[N_SYM-1:HALF] == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_valid_r |-> ##2 o_valid);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_loopback, i_clr_cnt}));

  // The count stays at the top, and the event is set exactly when it rises
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sat_cnt_r == '1 && !i_clr_cnt |-> sat_cnt_nxt == '1);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_clr_cnt |-> sat_event_nxt == (sat_cnt_nxt > sat_cnt_r));
`endif

endmodule
