// =============================================================================
// nt_regs_bank.sv : shadow and committed banks with commit hold
// =============================================================================

module nt_regs_bank
  import nt_pkg::*;
  import nt_regs_pkg::*;
  import nt_preset_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  rate_e       i_rate,
    input  logic        i_rate_load,
    input  logic        i_rate_busy,
    input  logic        i_wr,
    input  bank_idx_t   i_wr_index,
    input  word_t       i_wr_word,
    input  logic        i_commit_req,
    input  logic        i_preset_load,
    input  logic        i_restore,
    input  logic        i_fallback,
    output bank_t       o_shadow,
    output bank_t       o_committed,
    output logic        o_host_commit,
    output logic        o_preset_applied,
    output bank_t       o_commit_bank,
    output logic        o_commit_pend,
    output logic        o_preset,
    output preset_idx_t o_preset_index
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
      shadow_r <= reset_bank(RATE_R106);
    end else begin
      shadow_r <= shadow_nxt;
    end
  end

  // ===========================================================================
  // Commit and hold
  // ===========================================================================
  // A restore or fallback owns the live bank in its cycle, so a host commit
  // that meets one waits a cycle. A rate change holds it until the change
  // ends, and requests that arrive meanwhile merge into the one held commit.
  // The committed bank loads together with the live bank, and o_commit_bank
  // is the committed bank as it stands at the end of the cycle, which is what
  // a restore or fallback must read.
  logic        commit_want;
  logic        held_r;
  logic        held_nxt;
  logic        bank_busy;

  bank_t       committed_r;

  // Preset flag and index
  logic        preset_r;
  preset_idx_t index_r;
  preset_idx_t index_next;
  logic        load;

  assign bank_busy = i_restore || i_fallback || i_rate_busy;
  assign commit_want = i_commit_req || held_r;
  assign o_host_commit = commit_want && !bank_busy;
  assign held_nxt = commit_want && bank_busy;

  // A host commit wins over a preset load, and a restore drops it. A load
  // that meets a fallback is still applied, and the fallback takes the
  // preset from o_commit_bank. The reset set of the new rate wins over all.
  assign index_next = preset_next(index_r);
  assign load = i_preset_load && preset_r && !commit_want && !i_restore && !i_rate_load;

  always_comb begin
    o_commit_bank = committed_r;
    if (i_rate_load) begin
      o_commit_bank = reset_bank(i_rate);
    end else if (o_host_commit) begin
      o_commit_bank = shadow_r;
    end else if (load) begin
      o_commit_bank = preset_bank(i_rate, index_next);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r      <= 1'b0;
      committed_r <= reset_bank(RATE_R106);
      preset_r    <= 1'b1;
      index_r     <= PRESET_FIRST;
    end else begin
      held_r      <= held_nxt;
      committed_r <= o_commit_bank;
      if (i_rate_load) begin
        preset_r <= 1'b1;
        index_r  <= PRESET_FIRST;
      end else begin
        if (o_host_commit) preset_r <= 1'b0;
        if (load) index_r <= index_next;
      end
    end
  end

  assign o_shadow = shadow_r;
  assign o_committed = committed_r;
  assign o_commit_pend = held_r;
  assign o_preset_applied = load;
  assign o_preset = preset_r;
  assign o_preset_index = index_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Outside a rate change a held commit waits one cycle, because the
  // sequencer never restores in two consecutive cycles
  a_hold_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r && !i_rate_busy && $past(
      !i_rate_busy
  ) |-> !bank_busy);

  a_held_applied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r && !i_rate_busy && $past(
      !i_rate_busy
  ) |-> o_host_commit);

  // A held commit and the next request can be applied back to back
  a_commit_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_host_commit |=> !o_host_commit || i_commit_req);

  a_commit_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_host_commit |-> !bank_busy);

  // A commit during a rate change is held, never dropped
  a_held_in_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rate_busy && commit_want |=> held_r);

  a_commit_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_host_commit |=> o_committed == $past(
      o_shadow
  ));

  a_committed_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_host_commit && !load && !i_rate_load |=>
      $stable(
      o_committed
  ));

  a_load_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |=> o_committed == preset_bank(
      $past(i_rate), index_r
  ) && index_r == $past(
      index_next
  ));

  a_load_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !load && !i_rate_load |=> $stable(
      index_r
  ));

  a_load_not_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> !commit_want);

  a_load_needs_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> preset_r);

  a_flag_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_host_commit |=> !preset_r);

  a_flag_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_host_commit && !i_rate_load |=> $stable(
      preset_r
  ));

  a_index_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(index_r) < N_PRESETS);

  // The rate change loads the reset set of the new rate, which is its P0
  a_rate_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rate_load |=> o_committed == reset_bank(
      i_rate
  ) && preset_r && index_r == PRESET_FIRST);

  a_rate_load_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rate_load |-> !o_host_commit && !load);

  a_preset_zero_r106 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) preset_bank(
      RATE_R106, PRESET_FIRST
  ) == reset_bank(
      RATE_R106
  ));

  a_preset_zero_r212 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) preset_bank(
      RATE_R212, PRESET_FIRST
  ) == reset_bank(
      RATE_R212
  ));
`endif

endmodule
