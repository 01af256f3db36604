// =============================================================================
// nt_dec_seam_fv.sv : host words across detector mode changes
// =============================================================================

module nt_dec_seam_fv
  import nt_pkg::*;
#(
    parameter int N_SYM  = 8,
    parameter int SEAM_D = MLSE_LATENCY - DFE_LATENCY
) (
    input logic      i_clk,
    input logic                    i_rst_n,
    input rate_e                   i_rate,
    input det_mode_e               i_mode,
    input sym_t      [N_SYM/2-1:0] i_idle_dfe,
    input sym_t      [N_SYM/2-1:0] i_idle_mlse
);

  // ===========================================================================
  // Word stream
  // ===========================================================================
  // Word t enters in cycle t with a free mode and is valid from the second
  // cycle after reset on. The DFE path shows word t in cycle t and the MLSE
  // path shows word t - SEAM_D. Symbols 0 and 1 carry a four-bit tag of the
  // word and symbol 2 names the path, so the host word tells which word left
  // and from which detector. The rate is free and changes only in reset. In
  // R106 the inactive symbols of both paths carry free values, and the host
  // word must still be the tag, the path and zero bits.
  localparam int TAG_W = 4;
  localparam int TAGS = 2 ** TAG_W;
  localparam int WINDOW = 2 * SEAM_D + 2;
  localparam int HISTORY = WINDOW + 1;
  localparam int CHECK_AGE = SEAM_D + 1;
  localparam int AGE_W = 5;
  localparam sym_t PATH_DFE = 2'd0;
  localparam sym_t PATH_MLSE = 2'd3;
  localparam int HALF_SYM = N_SYM / 2;

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [AGE_W-1:0] age_t;

  rate_e                   rate_r;
  logic                    word_valid_r;
  tag_t                    tag_r;
  logic      [HISTORY-1:0] valid_hist_r;
  det_mode_e [HISTORY-1:0] mode_hist_r;
  tag_t      [ SEAM_D-1:0] tag_hist_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= 1'b0;
      valid_hist_r <= '0;
    end else begin
      word_valid_r <= 1'b1;
      valid_hist_r <= {valid_hist_r[HISTORY-2:0], word_valid_r};
    end
    rate_r      <= i_rate;
    tag_r       <= tag_r + 1'b1;
    mode_hist_r <= {mode_hist_r[HISTORY-2:0], i_mode};
    tag_hist_r  <= {tag_hist_r[SEAM_D-2:0], tag_r};
  end

  function automatic logic [2*N_SYM-1:0] host_bits(input tag_t tag, input sym_t path);
    sym_t [N_SYM-1:0] word;
    logic [2*N_SYM-1:0] bits;
    word = '0;
    word[0] = tag[1:0];
    word[1] = tag[3:2];
    word[2] = path;
    for (int n = 0; n < N_SYM; n++) begin
      bits[2*n+1] = word[n][1];
      bits[2*n]   = word[n][1] ^ word[n][0];
    end
    return bits;
  endfunction

  function automatic sym_t [N_SYM-1:0] path_word(input tag_t tag, input sym_t path,
                                                 input logic rate_r212,
                                                 input sym_t [HALF_SYM-1:0] idle);
    sym_t [N_SYM-1:0] word;
    word = '0;
    if (!rate_r212) word[N_SYM-1:HALF_SYM] = idle;
    word[0] = tag[1:0];
    word[1] = tag[3:2];
    word[2] = path;
    return word;
  endfunction

  m_rate :
  assume property (@(posedge i_clk) !i_rst_n || i_rate == rate_r);

  // The first word after reset carries the reset set, which is in DFE mode
  m_first_word :
  assume property (@(posedge i_clk) !(word_valid_r && !valid_hist_r[0]) || i_mode == MODE_DFE);

  // ===========================================================================
  // Decoder
  // ===========================================================================
  logic [2*N_SYM-1:0] bits;
  logic               valid;

  nt_dec #(
      .N_SYM (N_SYM),
      .SEAM_D(SEAM_D)
  ) u_dec (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rate      (i_rate),
      .i_dfe_dec   (path_word(tag_r, PATH_DFE, i_rate == RATE_R212, i_idle_dfe)),
      .i_dfe_valid (word_valid_r),
      .i_dfe_mode  (i_mode),
      .i_mlse_dec  (path_word(tag_hist_r[SEAM_D-1], PATH_MLSE, i_rate == RATE_R212, i_idle_mlse)),
      .i_mlse_valid(valid_hist_r[SEAM_D-1]),
      .i_mlse_mode (mode_hist_r[SEAM_D-1]),
      .i_invert    (1'b0),
      .i_precode   (1'b0),
      .o_bits      (bits),
      .o_valid     (valid),
      .o_seam      ()
  );

  // ===========================================================================
  // Output record
  // ===========================================================================
  // A host word names its tag and path. last_age_r is the age of the word
  // that last left valid, counted in cycles since it entered and saturated.
  // delivered_r marks the tags that left valid since their word entered.
  tag_t            out_tag;
  sym_t            out_path;
  logic            out_known;
  age_t            out_age;
  age_t            last_age_r;
  logic [TAGS-1:0] delivered_r;

  always_comb begin
    out_known = 1'b0;
    out_tag   = '0;
    out_path  = PATH_DFE;
    for (int tag = 0; tag < TAGS; tag++) begin
      if (bits == host_bits(tag_t'(tag), PATH_DFE)) begin
        out_known = 1'b1;
        out_tag   = tag_t'(tag);
        out_path  = PATH_DFE;
      end
      if (bits == host_bits(tag_t'(tag), PATH_MLSE)) begin
        out_known = 1'b1;
        out_tag   = tag_t'(tag);
        out_path  = PATH_MLSE;
      end
    end
    out_age = (out_path == PATH_MLSE) ? age_t'(SEAM_D + 1) : age_t'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_age_r  <= '1;
      delivered_r <= '0;
    end else begin
      if (valid) last_age_r <= out_age + 1'b1;
      else if (last_age_r != '1) last_age_r <= last_age_r + 1'b1;
      for (int tag = 0; tag < TAGS; tag++) begin
        if (tag_t'(tag) == tag_r) delivered_r[tag] <= 1'b0;
        else if (valid && out_tag == tag_t'(tag)) delivered_r[tag] <= 1'b1;
      end
    end
  end

  // The word checked for delivery is SEAM_D + 2 words old. Its window holds
  // the SEAM_D + 1 words on either side, which are all in the history.
  tag_t check_tag;
  logic window_steady;

  assign check_tag = tag_r - tag_t'(CHECK_AGE + 1);

  always_comb begin
    window_steady = 1'b1;
    for (int age = 1; age <= WINDOW; age++) begin
      if (!valid_hist_r[age] || mode_hist_r[age] != mode_hist_r[1]) window_steady = 1'b0;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // A valid host word is the word that its path holds, from the detector of
  // its own mode, newer than the last valid word, and a word with no mode
  // change within SEAM_D + 1 words on either side always leaves valid.
  logic checking_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) checking_r <= 1'b1;
  end

  logic check_word;

  assign check_word = checking_r && i_rst_n && valid;

  a_known_word :
  assert property (@(posedge i_clk) !check_word || out_known);

  a_path_word :
  assert property (@(posedge i_clk) !check_word || out_tag == tag_r - tag_t'(out_age));

  a_own_path :
  assert property (@(posedge i_clk)
      !check_word || (out_path == PATH_MLSE) == (mode_hist_r[out_age-1] == MODE_MLSE));

  a_in_order :
  assert property (@(posedge i_clk) !check_word || out_age < last_age_r);

  a_no_drop :
  assert property (@(posedge i_clk)
      !(checking_r && i_rst_n && window_steady) || delivered_r[check_tag]);

endmodule
