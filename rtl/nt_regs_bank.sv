// =============================================================================
// nt_regs_bank.sv : shadow and committed banks with commit hold
// =============================================================================

module nt_regs_bank
  import nt_pkg::*;
  import nt_regs_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_wr,
    input  bank_idx_t i_wr_index,
    input  word_t     i_wr_word,
    input  logic      i_commit_req,
    input  logic      i_restore,
    input  logic      i_fallback,
    output bank_t     o_shadow,
    output bank_t     o_committed,
    output logic      o_commit,
    output bank_t     o_commit_bank,
    output logic      o_commit_pend
);

  // ===========================================================================
  // Shadow bank
  // ===========================================================================
  bank_t shadow_r;
  bank_t shadow_nxt;

  always_comb begin
    shadow_nxt = shadow_r;
    if (i_wr) begin
      shadow_nxt = bank_write(shadow_r, i_wr_index, i_wr_word);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= reset_bank();
    end else begin
      shadow_r <= shadow_nxt;
    end
  end

  // ===========================================================================
  // Commit and hold
  // ===========================================================================
  // A restore or fallback owns the live bank in its cycle, so a commit that
  // meets one waits a cycle. The committed bank loads together with the live
  // bank, and o_commit_bank is the committed bank as it stands at the end of
  // the cycle, which is what a restore or fallback must read.
  logic  commit_want;
  logic  held_r;
  logic  held_nxt;
  logic  bank_busy;

  bank_t committed_r;

  assign bank_busy = i_restore || i_fallback;
  assign commit_want = i_commit_req || held_r;
  assign o_commit = commit_want && !bank_busy;
  assign held_nxt = commit_want && bank_busy;
  assign o_commit_bank = o_commit ? shadow_r : committed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r      <= 1'b0;
      committed_r <= reset_bank();
    end else begin
      held_r      <= held_nxt;
      committed_r <= o_commit_bank;
    end
  end

  assign o_shadow = shadow_r;
  assign o_committed = committed_r;
  assign o_commit_pend = held_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Two CMD writes are at least two cycles apart
  a_request_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_req |-> !held_r);

  // The sequencer never restores in two consecutive cycles
  a_hold_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r |-> !bank_busy);

  // A held commit and the next request can be applied back to back
  a_commit_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit |=> !o_commit || i_commit_req);

  a_commit_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit |-> !bank_busy);

  a_commit_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit |=> o_committed == $past(
      o_shadow
  ));

  a_committed_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_commit |=> $stable(o_committed));

  a_held_applied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r |-> o_commit);
`endif

endmodule
