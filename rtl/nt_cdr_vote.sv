// =============================================================================
// nt_cdr_vote.sv : Mueller-Muller votes and group sums
// =============================================================================

module nt_cdr_vote
  import nt_pkg::*;
#(
    parameter  int N_SYM   = NT_SYMS,
    parameter  int GROUP   = 16,
    localparam int N_GROUP = N_SYM / GROUP,
    localparam int GROUP_W = $clog2(GROUP) + 2
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  rate_e                                  i_rate,
    input  err_t        [  N_SYM-1:0]              i_err,
    input  sym_t        [  N_SYM-1:0]              i_dec,
    input  logic                                   i_valid,
    output logic signed [N_GROUP-1:0][GROUP_W-1:0] o_group,
    output logic                                   o_valid
);

  // ===========================================================================
  // Signs
  // ===========================================================================
  // A vote is +1 when sgn(e(n)) sgn(d(n-1)) is +1 and sgn(e(n-1)) sgn(d(n)) is
  // -1, and -1 in the opposite case. Only the sign bits are needed.
  logic [N_SYM-1:0] err_neg;
  logic [N_SYM-1:0] dec_pos;
  logic [N_SYM-1:0] prev_err_neg;
  logic [N_SYM-1:0] prev_dec_pos;
  logic [N_SYM-1:0] vote_up;
  logic [N_SYM-1:0] vote_down;

  logic             carry_err_neg_r;
  logic             carry_dec_pos_r;

  always_comb begin
    for (int n = 0; n < N_SYM; n++) begin
      err_neg[n] = i_err[n][ERR_W-1];
      dec_pos[n] = i_dec[n][SYM_W-1];
    end
  end

  assign prev_err_neg = {err_neg[N_SYM-2:0], carry_err_neg_r};
  assign prev_dec_pos = {dec_pos[N_SYM-2:0], carry_dec_pos_r};

  always_comb begin
    logic lead_neg;
    logic lag_neg;
    for (int n = 0; n < N_SYM; n++) begin
      lead_neg     = err_neg[n] ^ ~prev_dec_pos[n];
      lag_neg      = prev_err_neg[n] ^ ~dec_pos[n];
      vote_up[n]   = ~lead_neg & lag_neg;
      vote_down[n] = lead_neg & ~lag_neg;
    end
  end

  // ===========================================================================
  // Carry into the next word
  // ===========================================================================
  // Reset values e = 0 and d = 0 give a non-negative error and a negative
  // decision sign.
  localparam int HALF = N_SYM / 2;

  logic full_rate;
  logic last_err_neg;
  logic last_dec_pos;

  assign full_rate    = i_rate == RATE_R212;
  assign last_err_neg = full_rate ? err_neg[N_SYM-1] : err_neg[HALF-1];
  assign last_dec_pos = full_rate ? dec_pos[N_SYM-1] : dec_pos[HALF-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_err_neg_r <= 1'b0;
      carry_dec_pos_r <= 1'b0;
    end else if (i_valid) begin
      carry_err_neg_r <= last_err_neg;
      carry_dec_pos_r <= last_dec_pos;
    end
  end

  // ===========================================================================
  // Group sums
  // ===========================================================================
  // Groups of the idle upper half sum to zero in R106
  localparam int N_ACTIVE_GROUP = N_GROUP / 2;

  logic signed [N_GROUP-1:0][GROUP_W-1:0] group_nxt;
  logic signed [N_GROUP-1:0][GROUP_W-1:0] group_r;
  logic                                   valid_r;

  always_comb begin
    logic [GROUP_W-2:0] up_count;
    logic [GROUP_W-2:0] down_count;
    for (int g = 0; g < N_GROUP; g++) begin
      up_count   = '0;
      down_count = '0;
      for (int i = 0; i < GROUP; i++) begin
        up_count   = up_count + (GROUP_W - 1)'(vote_up[g*GROUP+i]);
        down_count = down_count + (GROUP_W - 1)'(vote_down[g*GROUP+i]);
      end
      group_nxt[g] = $signed({1'b0, up_count}) - $signed({1'b0, down_count});
      if (!full_rate && g >= N_ACTIVE_GROUP) begin
        group_nxt[g] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_r <= '0;
      valid_r <= 1'b0;
    end else begin
      group_r <= group_nxt;
      valid_r <= i_valid;
    end
  end

  assign o_group = group_r;
  assign o_valid = valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (HALF % GROUP == 0)
    else $fatal(1, "N_SYM / 2 must be a multiple of GROUP");
  end

  a_vote_exclusive :
  assert property (@(posedge i_clk) (vote_up & vote_down) == '0);

  for (genvar g = 0; g < N_GROUP; g++) begin : g_group_check
    a_group_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> (int'($signed(
        group_r[g]
    )) >= -GROUP && int'($signed(
        group_r[g]
    )) <= GROUP));
  end
`endif

endmodule
