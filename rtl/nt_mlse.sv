// =============================================================================
// nt_mlse.sv : block-parallel four-state sequence detector
// =============================================================================

module nt_mlse
  import nt_pkg::*;
  import nt_mlse_pkg::*;
#(
    parameter int N_SYM = NT_SYMS,
    parameter int BLK   = NT_BLK
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  rate_e                 i_rate,
    input  ffe_out_t  [N_SYM-1:0] i_y,
    input  logic                  i_valid,
    // The detector reads only the mode, a and the levels of the set
    /* verilator lint_off UNUSEDSIGNAL */
    input  coef_t                 i_coef_next,
    /* verilator lint_on UNUSEDSIGNAL */
    output sym_t      [N_SYM-1:0] o_dec,
    output logic                  o_valid,
    output det_mode_e             o_mode
);

  // ===========================================================================
  // Sizes and stages
  // ===========================================================================
  localparam int BLOCKS = N_SYM / BLK;
  localparam int LAST_R106 = BLOCKS / 2 - 1;  // last active block
  localparam int LAST_R212 = BLOCKS - 1;
  localparam int LEVELS = $clog2(BLK);
  localparam int BLOCK_W = BM_W + LEVELS;  // block matrix entry
  localparam int START_W = BLOCK_W;  // warm-up metrics
  localparam int MID_W = BLOCK_W + 1;  // block-end metrics
  localparam int END_W = BLOCK_W + 2;  // window-end metrics
  localparam int ST_BLOCK = LEVELS + 1;  // block matrices
  localparam int ST_START = LEVELS + 2;  // warm-up metrics
  localparam int ST_TRACE = LEVELS + 5;  // block-end and block-start states
  localparam int LATENCY = LEVELS + 6;  // decisions

  // Internal arrays are unpacked and the loops of the unit are kept rolled
  // (unroll_disable), so that Verilator indexes plain arrays of narrow words
  // instead of generating code for every element of the word.
  typedef logic [BLOCK_W-1:0] block_mat_t[STATES][STATES];
  typedef logic [START_W-1:0] start_vec_t[STATES];
  typedef logic [MID_W-1:0] mid_vec_t[STATES];
  typedef logic [END_W-1:0] end_vec_t[STATES];
  typedef sym_t [STATES-1:0] state_vec_t;
  typedef logic signed [PROD_W-1:0] product_t;

  // ===========================================================================
  // Expected values
  // ===========================================================================
  // F(p) = rnd(a L(p) / 2^8), rounded half away from zero.
  localparam product_t HALF = product_t'(2 ** (A_W - 1));

  product_t [STATES-1:0] product;
  product_t [STATES-1:0] feedback;
  expect_t               expect_nxt[STATES][STATES];
  expect_t               expect_r  [STATES][STATES];

  always_comb begin
    for (int p = 0; p < STATES; p++) begin
      product[p]  = $signed({1'b0, i_coef_next.a}) * i_coef_next.level[p];
      feedback[p] = (product[p] + (product[p][PROD_W-1] ? HALF - 1 : HALF)) >>> A_W;
    end
    for (int p = 0; p < STATES; p++) begin
      for (int q = 0; q < STATES; q++) begin
        expect_nxt[p][q] = EXP_W'(i_coef_next.level[q]) + EXP_W'(feedback[p]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    expect_r <= expect_nxt;
  end

  // ===========================================================================
  // Valid and mode
  // ===========================================================================
  // Stage 0 is the input word. The mode of its set is captured with the
  // expected values in every cycle, reset included, so that a word in the
  // first cycle after reset carries the set presented during reset.
  logic             set_mode_r;
  logic [LATENCY:1] valid_r;
  logic [LATENCY:1] mode_r;

  always_ff @(posedge i_clk) begin
    set_mode_r <= i_coef_next.mode;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      mode_r  <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-1:1], i_valid};
      mode_r  <= {mode_r[LATENCY-1:1], set_mode_r};
    end
  end

  // ===========================================================================
  // Block matrices
  // ===========================================================================
  // The tree argmins are held inside the tree until the expansion stage.
  localparam int ARG_HOLD = ST_TRACE - ST_BLOCK;

  block_mat_t block   [BLOCKS];
  arg_mat_t   node_arg[LEVELS][N_SYM/2];

  nt_mlse_tree #(
      .N_SYM(N_SYM),
      .BLK  (BLK),
      .DELAY(ARG_HOLD)
  ) u_tree (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_y     (i_y),
      .i_valid (i_valid),
      .i_expect(expect_r),
      .o_block (block),
      .o_arg   (node_arg)
  );

  // ===========================================================================
  // Warm-up metrics
  // ===========================================================================
  // The column minima of the last active block are carried to block 0 of the
  // next valid word, and stay zero until a valid word has passed.
  function automatic logic [START_W-1:0] minimum(input logic [STATES-1:0][START_W-1:0] cand);
    logic [START_W-1:0] low;
    logic [START_W-1:0] high;
    low  = (cand[1] < cand[0]) ? cand[1] : cand[0];
    high = (cand[3] < cand[2]) ? cand[3] : cand[2];
    return (high < low) ? high : low;
  endfunction

  logic       [STATES-1:0][START_W-1:0] column;
  start_vec_t                           column_min   [BLOCKS];
  start_vec_t                           start_nxt    [BLOCKS];
  start_vec_t                           start_r      [BLOCKS];
  start_vec_t                           carry_nxt;
  start_vec_t                           carry_r;
  block_mat_t                           start_block_r[BLOCKS];

  always_comb begin
    column = '0;
    /* verilator unroll_disable */
    for (int b = 0; b < BLOCKS; b++) begin
      for (int q = 0; q < STATES; q++) begin
        for (int p = 0; p < STATES; p++) begin
          column[p] = block[b][p][q];
        end
        column_min[b][q] = minimum(column);
      end
    end
    start_nxt[0] = carry_r;
    /* verilator unroll_disable */
    for (int b = 1; b < BLOCKS; b++) begin
      start_nxt[b] = column_min[b-1];
    end
  end

  // Carry rate mux
  always_comb begin
    if (i_rate == RATE_R212) begin
      carry_nxt = column_min[LAST_R212];
    end else begin
      carry_nxt = column_min[LAST_R106];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_r <= '{default: '0};
    end else if (valid_r[ST_BLOCK]) begin
      carry_r <= carry_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    start_r       <= start_nxt;
    start_block_r <= block;
  end

  // ===========================================================================
  // Block step
  // ===========================================================================
  mid_vec_t   block_end  [BLOCKS];
  state_vec_t block_arg  [BLOCKS];
  mid_vec_t   block_end_r[BLOCKS];
  state_vec_t block_arg_r[BLOCKS];

  nt_mlse_step #(
      .BLOCKS (BLOCKS),
      .IN_W   (START_W),
      .BLOCK_W(BLOCK_W)
  ) u_block_step (
      .i_metric(start_r),
      .i_block (start_block_r),
      .o_metric(block_end),
      .o_arg   (block_arg)
  );

  always_ff @(posedge i_clk) begin
    block_end_r <= block_end;
    block_arg_r <= block_arg;
  end

  // ===========================================================================
  // Tail step
  // ===========================================================================
  // The tail of the last active block is block 0 of the next word, one stage
  // behind. It is taken as all zero when that word is not valid, so that the
  // window never reads an undefined word.
  block_mat_t next_first;
  block_mat_t tail_r[BLOCKS-1];
  block_mat_t tail[BLOCKS];

  always_ff @(posedge i_clk) begin
    /* verilator unroll_disable */
    for (int b = 0; b < BLOCKS - 1; b++) begin
      tail_r[b] <= start_block_r[b+1];
    end
  end

  always_comb begin
    if (valid_r[ST_START]) begin
      next_first = start_block_r[0];
    end else begin
      next_first = '{default: '0};
    end
  end

  // Tail rate mux of block LAST_R106
  always_comb begin
    /* verilator unroll_disable */
    for (int b = 0; b < BLOCKS - 1; b++) begin
      tail[b] = tail_r[b];
    end
    if (i_rate == RATE_R106) begin
      tail[LAST_R106] = next_first;
    end
    tail[LAST_R212] = next_first;
  end

  end_vec_t   window_end      [BLOCKS];
  end_vec_t   window_end_r    [BLOCKS];
  state_vec_t tail_arg        [BLOCKS];
  state_vec_t tail_arg_r      [BLOCKS];
  state_vec_t block_arg_hold_r[BLOCKS];

  nt_mlse_step #(
      .BLOCKS (BLOCKS),
      .IN_W   (MID_W),
      .BLOCK_W(BLOCK_W)
  ) u_tail_step (
      .i_metric(block_end_r),
      .i_block (tail),
      .o_metric(window_end),
      .o_arg   (tail_arg)
  );

  always_ff @(posedge i_clk) begin
    window_end_r     <= window_end;
    tail_arg_r       <= tail_arg;
    block_arg_hold_r <= block_arg_r;
  end

  // ===========================================================================
  // Window end, block end and block start
  // ===========================================================================
  // The three state choices have a stage of their own. Shared with the tail
  // step and the expansion, they left both stages under 300 ps of slack at the
  // slow corner before placement.
  function automatic sym_t best_state(input logic [STATES-1:0][END_W-1:0] cand);
    logic             low_pick;
    logic             high_pick;
    logic [END_W-1:0] low;
    logic [END_W-1:0] high;
    low_pick  = cand[1] < cand[0];
    low       = low_pick ? cand[1] : cand[0];
    high_pick = cand[3] < cand[2];
    high      = high_pick ? cand[3] : cand[2];
    return (high < low) ? {1'b1, high_pick} : {1'b0, low_pick};
  endfunction

  logic [STATES-1:0][END_W-1:0] window;
  sym_t                         end_state          [BLOCKS];
  sym_t                         block_end_state    [BLOCKS];
  sym_t                         block_start_state  [BLOCKS];
  sym_t                         block_end_state_r  [BLOCKS];
  sym_t                         block_start_state_r[BLOCKS];

  always_comb begin
    window = '0;
    /* verilator unroll_disable */
    for (int b = 0; b < BLOCKS; b++) begin
      for (int q = 0; q < STATES; q++) begin
        window[q] = window_end_r[b][q];
      end
      end_state[b]         = best_state(window);
      block_end_state[b]   = tail_arg_r[b][end_state[b]];
      block_start_state[b] = block_arg_hold_r[b][block_end_state[b]];
    end
  end

  always_ff @(posedge i_clk) begin
    block_end_state_r   <= block_end_state;
    block_start_state_r <= block_start_state;
  end

  // ===========================================================================
  // Expansion and decisions
  // ===========================================================================
  sym_t [N_SYM-1:0] dec;
  sym_t [N_SYM-1:0] dec_r;

  nt_mlse_trace #(
      .N_SYM(N_SYM),
      .BLK  (BLK)
  ) u_trace (
      .i_block_start(block_start_state_r),
      .i_block_end  (block_end_state_r),
      .i_node_arg   (node_arg),
      .o_dec        (dec)
  );

  always_ff @(posedge i_clk) begin
    dec_r <= dec;
  end

  assign o_dec   = dec_r;
  assign o_valid = valid_r[LATENCY];
  assign o_mode  = det_mode_e'(mode_r[LATENCY]);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (N_SYM % (2 * BLK) != 0 || BLK != 2 ** LEVELS || BLK < 2) begin : g_size_check
    $error("N_SYM must be a multiple of 2 BLK, and BLK a power of two");
  end

  if (BLK == NT_BLK && LATENCY != MLSE_LATENCY) begin : g_latency_check
    $error("MLSE_LATENCY differs from the pipeline depth");
  end

`ifndef SYNTHESIS
  // Packed copy of the carry for the sampled-value functions
  logic [STATES-1:0][START_W-1:0] carry_word;

  always_comb begin
    for (int q = 0; q < STATES; q++) begin
      carry_word[q] = carry_r[q];
    end
  end

  // Window end state is the lowest index of the minimum
  logic end_ok;

  always_comb begin
    end_ok = 1'b1;
    /* verilator unroll_disable */
    for (int b = 0; b < BLOCKS; b++) begin
      for (int q = 0; q < STATES; q++) begin
        if (window_end_r[b][end_state[b]] > window_end_r[b][q]) end_ok = 1'b0;
        if (sym_t'(q) < end_state[b] && window_end_r[b][end_state[b]] >= window_end_r[b][q]) begin
          end_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    a_end_state :
    assert (end_ok)
    else $error("end state is not the lowest-index minimum");
  end

  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(i_valid, LATENCY))
  else $error("o_valid without a valid input %0d cycles before", LATENCY);

  a_carry_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !valid_r[ST_BLOCK] |=> $stable(
      carry_word
  ))
  else $error("warm-up carry changed without a valid word");

  a_dec_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_dec))
  else $error("unknown decision in a valid word");

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_valid, o_mode}))
  else $error("unknown valid or mode");

  a_rate_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> $stable(i_rate))
  else $error("i_rate changed out of reset");
`endif

endmodule
