// =============================================================================
// nt_adapt_guard.sv : divergence guard
// =============================================================================

module nt_adapt_guard
  import nt_pkg::*;
  import nt_regs_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    // The mode and the VGA code have no clamp or order check
    /* verilator lint_off UNUSEDSIGNAL */
    input  coef_t               i_live,
    input  freeze_t             i_freeze,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                i_main_en,
    input  logic                i_cdr_en,
    input  logic                i_adapt_en,
    input  logic                i_hold,
    input  guard_t              i_guard,
    input  logic    [MSE_W-1:0] i_mse,
    input  logic                i_mse_valid,
    input  logic                i_clear,
    output logic                o_diverged
);

  localparam int DIFF_W = LVL_W + 1;
  localparam tap_t TAP_MAX = tap_t'((1 << (TAP_W - 1)) - 1);
  localparam tap_t TAP_MIN = tap_t'(-(1 << (TAP_W - 1)));
  localparam h1_t H1_MAX = h1_t'((1 << (H1_W - 1)) - 1);
  localparam h1_t H1_MIN = h1_t'(-(1 << (H1_W - 1)));
  localparam h2_t H2_MAX = h2_t'((1 << (H2_W - 1)) - 1);
  localparam h2_t H2_MIN = h2_t'(-(1 << (H2_W - 1)));
  localparam target_t A_MAX = '1;

  // ===========================================================================
  // Level order and spacing
  // ===========================================================================
  logic level_bad;
  logic level_bad_r;

  always_comb begin
    level_bad = 1'b0;
    for (int q = 0; q < NT_LEVELS - 1; q++) begin
      logic signed [DIFF_W-1:0] spacing;
      spacing = DIFF_W'(i_live.level[q+1]) - DIFF_W'(i_live.level[q]);
      if (spacing <= 0 || spacing < $signed({1'b0, i_guard.min_spacing})) begin
        level_bad = 1'b1;
      end
    end
    if (i_freeze.levels) level_bad = 1'b0;
  end

  // ===========================================================================
  // Adapting coefficient at its clamp
  // ===========================================================================
  logic clamped;
  logic clamped_r;

  always_comb begin
    logic [MAIN_W-1:0] main_pos;
    main_pos = i_live.main_pos;
    clamped  = 1'b0;
    for (int k = 0; k < NT_TAPS; k++) begin
      logic held;
      held = i_freeze.tap[k] || (k == int'(main_pos) && !i_main_en)
          || (i_cdr_en && main_pos != '0 && k == int'(main_pos) - 1);
      if (!held && (i_live.ffe[k] == TAP_MAX || i_live.ffe[k] == TAP_MIN)) begin
        clamped = 1'b1;
      end
    end
    if (!i_freeze.h1 && (i_live.h1 == H1_MAX || i_live.h1 == H1_MIN)) clamped = 1'b1;
    if (!i_freeze.h2 && (i_live.h2 == H2_MAX || i_live.h2 == H2_MIN)) clamped = 1'b1;
    if (!i_freeze.a && i_live.a == A_MAX) clamped = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_bad_r <= 1'b0;
      clamped_r   <= 1'b0;
    end else begin
      level_bad_r <= level_bad;
      clamped_r   <= clamped;
    end
  end

  // ===========================================================================
  // Arming
  // ===========================================================================
  // A lane that is still acquiring runs above the MSE limit, so the guard
  // waits for a window at or below the limit. The window that was open when
  // the guard was disarmed holds older errors and never arms it.
  logic disarm;
  logic window_seen_r;
  logic armed_r;

  assign disarm = i_clear || !i_adapt_en;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || disarm) begin
      window_seen_r <= 1'b0;
      armed_r       <= 1'b0;
    end else if (i_mse_valid) begin
      window_seen_r <= 1'b1;
      if (window_seen_r && !i_hold && i_mse <= i_guard.mse_limit) begin
        armed_r <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Flag
  // ===========================================================================
  logic mse_high;
  logic mse_raised;
  logic fire;
  logic diverged_r;

  assign mse_high = i_mse_valid && i_mse > i_guard.mse_limit;
  assign mse_raised = i_mse_valid && i_mse > (i_guard.mse_limit >> 1);
  assign fire = armed_r && i_adapt_en && !i_hold
      && (level_bad_r || mse_high || (clamped_r && mse_raised));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      diverged_r <= 1'b0;
    end else if (fire) begin
      diverged_r <= 1'b1;
    end
  end

  assign o_diverged = diverged_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_diverged_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_diverged && !i_clear |=> o_diverged);

  a_diverged_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> !o_diverged);

  a_diverged_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_diverged) |-> $past(fire));

  // Never flagged before a window at or below the limit
  a_diverged_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_diverged) |-> $past(armed_r));
`endif

endmodule
