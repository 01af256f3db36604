// =============================================================================
// nt_rate_seam_fv.sv : host words across a rate change
// =============================================================================

module nt_rate_seam_fv
  import nt_pkg::*;
#(
    parameter int N_SYM = 4
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  rate_e                   i_rate_request,
    input  logic  [    2*N_SYM-1:0] i_tx_data,
    input  logic                    i_tx_valid,
    output logic                    o_tx_ready,
    output rate_e                   o_rate,
    output logic                    o_busy,
    output logic  [N_SYM*DAC_W-1:0] o_dac_data
);

  localparam int WORD_W = 2 * N_SYM;
  localparam int HALF = N_SYM / 2;

  // ===========================================================================
  // Rate controller and transmit path, joined as in nt_top
  // ===========================================================================
  rate_e             rate;
  logic              busy;
  logic              restart;
  logic              tx_open;
  logic              lane_rst_n;
  logic              unit_ready;
  logic              tx_ready;
  dac_t  [N_SYM-1:0] dac_word;
  dac_t  [N_SYM-1:0] dac_port;

  nt_regs_rate u_rate (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(i_rate_request),
      .o_rate   (rate),
      .o_busy   (busy),
      .o_restart(restart),
      .o_tx_open(tx_open)
  );

  assign lane_rst_n = i_rst_n && !restart;
  assign tx_ready   = unit_ready && tx_open;
  assign dac_port   = restart ? '0 : dac_word;

  assign o_tx_ready = tx_ready;
  assign o_rate     = rate;
  assign o_busy     = busy;
  assign o_dac_data = dac_port;

  // The FIR is a main tap of one, so every DAC code is the nominal symbol of
  // its own word and the check needs no FIR history.
  nt_tx #(
      .N_SYM(N_SYM)
  ) u_tx (
      .i_clk         (i_clk),
      .i_rst_n       (lane_rst_n),
      .i_rate        (rate),
      .i_tx_data     (i_tx_data),
      .i_tx_valid    (i_tx_valid && tx_open),
      .o_tx_ready    (unit_ready),
      .i_src         (TXSRC_HOST),
      .i_precode     (1'b0),
      .i_fir_pre     (txtap_t'(0)),
      .i_fir_main    (txtap_t'(1)),
      .i_fir_post1   (txtap_t'(0)),
      .i_fir_post2   (txtap_t'(0)),
      .i_clr_cnt     (1'b0),
      .o_dac_word    (dac_word),
      .o_underrun    (),
      .o_underrun_cnt()
  );

  // ===========================================================================
  // Words taken, TX_LATENCY cycles back
  // ===========================================================================
  // Slot k holds what the host port did k + 1 cycles ago: whether a word was
  // taken, its bits and the rate in force then.
  logic                   taken;
  logic  [TX_LATENCY-1:0] slot_taken_r;
  logic  [    WORD_W-1:0] slot_word_r  [TX_LATENCY];
  rate_e                  slot_rate_r  [TX_LATENCY];

  assign taken = i_tx_valid && tx_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_taken_r <= '0;
    end else begin
      slot_taken_r <= {slot_taken_r[TX_LATENCY-2:0], taken};
    end
    slot_word_r[0] <= i_tx_data;
    slot_rate_r[0] <= rate;
    for (int k = 1; k < TX_LATENCY; k++) begin
      slot_word_r[k] <= slot_word_r[k-1];
      slot_rate_r[k] <= slot_rate_r[k-1];
    end
  end

  // Nominal symbol of two host bits under the Gray map
  function automatic dac_t nominal(input logic [1:0] bits);
    case (bits)
      2'b00:   return dac_t'(-3);
      2'b01:   return dac_t'(-1);
      2'b11:   return dac_t'(1);
      default: return dac_t'(3);
    endcase
  endfunction

  logic  [TX_LATENCY-1:0] out_taken;
  logic  [    WORD_W-1:0] out_word;
  rate_e                  out_rate;
  logic                   active     [N_SYM];
  logic                   word_match;
  logic                   fill_match;
  logic                   zero_match;

  assign out_taken = slot_taken_r;
  assign out_word  = slot_word_r[TX_LATENCY-1];
  assign out_rate  = slot_rate_r[TX_LATENCY-1];

  always_comb begin
    word_match = 1'b1;
    fill_match = 1'b1;
    zero_match = 1'b1;
    for (int n = 0; n < N_SYM; n++) begin
      active[n] = rate == RATE_R212 || n < HALF;
      if (active[n]) begin
        if (dac_port[n] != nominal(out_word[2*n+:2])) word_match = 1'b0;
        if (dac_port[n] != nominal(2'b00)) fill_match = 1'b0;
        if (dac_port[n] != '0) zero_match = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // A word taken in cycle t is the DAC word of cycle t + TX_LATENCY, whole and
  // in the rate of cycle t. Every other DAC word is a fill word of zero bits
  // or zero codes, so no taken word leaves twice or out of order.
  logic checking_r = 1'b0;
  logic check;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) checking_r <= 1'b1;
  end

  assign check = checking_r && i_rst_n;

  a_no_take_in_change :
  assert property (@(posedge i_clk) !check || !(busy && tx_ready));

  a_no_take_in_reset :
  assert property (@(posedge i_clk) !check || lane_rst_n || !tx_ready);

  a_word_leaves :
  assert property (@(posedge i_clk)
      !check || !out_taken[TX_LATENCY-1] || (word_match && rate == out_rate));

  a_nothing_else :
  assert property (@(posedge i_clk) !check || out_taken[TX_LATENCY-1] || fill_match || zero_match);

  a_none_in_flight_at_restart :
  assert property (@(posedge i_clk) !check || !restart || out_taken == '0);

endmodule
