// =============================================================================
// nt_dec.sv : detector select, precoding decoder, Gray demap
// =============================================================================

module nt_dec
  import nt_pkg::*;
#(
    parameter int N_SYM  = NT_SYMS,
    parameter int SEAM_D = MLSE_LATENCY - DFE_LATENCY
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  rate_e                   i_rate,
    input  sym_t      [  N_SYM-1:0] i_dfe_dec,
    input  logic                    i_dfe_valid,
    input  det_mode_e               i_dfe_mode,
    input  sym_t      [  N_SYM-1:0] i_mlse_dec,
    input  logic                    i_mlse_valid,
    input  det_mode_e               i_mlse_mode,
    input  logic                    i_invert,
    input  logic                    i_precode,
    output logic      [2*N_SYM-1:0] o_bits,
    output logic                    o_valid,
    output logic                    o_seam
);

  localparam int HALF_SYM = N_SYM / 2;
  localparam int HALF_W = N_SYM;

  logic rate_r212;

  assign rate_r212 = (i_rate == RATE_R212);

  // ===========================================================================
  // Path select and seam
  // ===========================================================================
  // A word that is not valid counts as DFE mode, the mode of the reset set,
  // so a path still filling after reset never decodes across a mode change.
  det_mode_e             dfe_mode;
  det_mode_e             mlse_mode;
  logic                  seam;
  sym_t      [N_SYM-1:0] select_word;
  logic                  select_valid;
  logic                  decode;

  assign dfe_mode = i_dfe_valid ? i_dfe_mode : MODE_DFE;
  assign mlse_mode = i_mlse_valid ? i_mlse_mode : MODE_DFE;
  assign seam = (dfe_mode != mlse_mode);
  assign select_word = (dfe_mode == MODE_MLSE) ? i_mlse_dec : i_dfe_dec;
  assign select_valid = (dfe_mode == MODE_MLSE) ? i_mlse_valid : i_dfe_valid;
  assign decode = select_valid && !seam;

  // ===========================================================================
  // Polarity, precoding decode and Gray demap
  // ===========================================================================
  sym_t [  N_SYM-1:0] polarity_sym;
  sym_t [  N_SYM-1:0] gray;
  logic [2*N_SYM-1:0] bits;
  sym_t               carry_r;
  sym_t               carry_nxt;

  always_comb begin
    for (int n = 0; n < N_SYM; n++) begin
      polarity_sym[n] = i_invert ? ~select_word[n] : select_word[n];
    end

    gray[0] = i_precode ? polarity_sym[0] + carry_r : polarity_sym[0];
    for (int n = 1; n < N_SYM; n++) begin
      gray[n] = i_precode ? polarity_sym[n] + polarity_sym[n-1] : polarity_sym[n];
    end

    for (int n = 0; n < N_SYM; n++) begin
      bits[2*n+1] = gray[n][1];
      bits[2*n]   = gray[n][1] ^ gray[n][0];
    end
  end

  // ===========================================================================
  // Output registers
  // ===========================================================================
  // The first word after a seam was decoded with the carry of the other path,
  // so it leaves with valid low.
  logic [2*N_SYM-1:0] bits_r;
  logic               valid_r;
  logic               seam_r;

  // A word is valid only if the previous cycle decoded the same path, so its
  // carry is right, and an MLSE word only if no DFE word left in the last
  // SEAM_D cycles, because those DFE words are newer. Mode changes closer
  // than SEAM_D words apart would otherwise reorder words.
  typedef enum logic [1:0] {
    PATH_NONE = 2'd0,
    PATH_DFE  = 2'd1,
    PATH_MLSE = 2'd2
  } path_e;

  path_e              path;
  path_e              path_r;
  logic               first_r;
  logic  [SEAM_D-1:0] dfe_history_r;
  logic               in_order;
  logic               carry_ok;

  always_comb begin
    path = PATH_NONE;
    if (decode) begin
      path = (dfe_mode == MODE_MLSE) ? PATH_MLSE : PATH_DFE;
    end
  end

  assign in_order  = (path != PATH_MLSE) || (dfe_history_r == '0);
  assign carry_ok  = first_r || (path_r == path);
  assign carry_nxt = rate_r212 ? polarity_sym[N_SYM-1] : polarity_sym[HALF_SYM-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_r       <= '0;
      valid_r       <= 1'b0;
      seam_r        <= 1'b0;
      path_r        <= PATH_NONE;
      first_r       <= 1'b1;
      dfe_history_r <= '0;
    end else begin
      if (decode) begin
        carry_r <= carry_nxt;
        first_r <= 1'b0;
      end
      valid_r       <= decode && carry_ok && in_order;
      seam_r        <= seam;
      path_r        <= path;
      dfe_history_r <= {dfe_history_r[SEAM_D-2:0], path == PATH_DFE};
    end
  end

  // The upper half loads only in R212 and is forced to zero after the
  // register in R106, so it is zero before the first decoded word as well.
  always_ff @(posedge i_clk) begin
    if (decode) begin
      bits_r[HALF_W-1:0] <= bits[HALF_W-1:0];
    end
    if (decode && rate_r212) begin
      bits_r[2*N_SYM-1:HALF_W] <= bits[2*N_SYM-1:HALF_W];
    end
  end

  assign o_bits  = {bits_r[2*N_SYM-1:HALF_W] & {HALF_W{rate_r212}}, bits_r[HALF_W-1:0]};
  assign o_valid = valid_r;
  assign o_seam  = seam_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_rate_stable :
  assert property (@(posedge i_clk) i_rst_n && $past(i_rst_n) |-> $stable(i_rate));

  a_idle_bits :
  assert property (@(posedge i_clk) !rate_r212 |-> o_bits[2*N_SYM-1:HALF_W] == '0);

  a_valid_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid && !o_seam);

  a_seam_not_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_seam |-> !o_valid);

  a_after_seam :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_seam |=> !o_valid);

  a_carry_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(carry_ok && in_order));

  // The DFE path is the shallower one, so no word decodes while it is empty.
  a_valid_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(
      i_dfe_valid && select_valid
  ));

  a_carry_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !decode |=> $stable(carry_r));

  a_dfe_mode_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dfe_valid |-> !$isunknown(i_dfe_mode));

  a_mlse_mode_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mlse_valid |-> !$isunknown(
      i_mlse_mode
  ));
`endif

endmodule
