// =============================================================================
// nt_regs_rate.sv : rate in force and rate change controller
// =============================================================================

module nt_regs_rate
  import nt_pkg::*;
  import nt_regs_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  rate_e i_request,
    output rate_e o_rate,
    output logic  o_busy,
    output logic  o_restart,
    output logic  o_tx_open
);

  // ===========================================================================
  // Phases
  // ===========================================================================
  // DRAIN lets the last host word taken reach the DAC port, and RESTART is
  // the lane reset cycle followed by the cycle in which that reset ends.
  typedef enum logic [1:0] {
    PH_RUN     = 2'd0,
    PH_DRAIN   = 2'd1,
    PH_RESTART = 2'd2
  } phase_e;

  localparam int COUNT_W = $clog2(TX_LATENCY + RESTART_CYCLES);
  localparam logic [COUNT_W-1:0] DRAIN_LAST = COUNT_W'(TX_LATENCY - 1);
  localparam logic [COUNT_W-1:0] RESTART_LAST = COUNT_W'(RESTART_CYCLES - 1);

  phase_e               phase_r;
  phase_e               phase_nxt;
  logic   [COUNT_W-1:0] count_r;
  logic   [COUNT_W-1:0] count_nxt;
  rate_e                rate_r;
  rate_e                rate_nxt;
  logic                 restart_r;
  logic                 restart_nxt;

  always_comb begin
    phase_nxt   = phase_r;
    count_nxt   = count_r + 1'b1;
    rate_nxt    = rate_r;
    restart_nxt = 1'b0;

    case (phase_r)
      PH_RUN: begin
        count_nxt = '0;
        if (i_request != rate_r) phase_nxt = PH_DRAIN;
      end
      PH_DRAIN: begin
        if (count_r == DRAIN_LAST) begin
          phase_nxt   = PH_RESTART;
          count_nxt   = '0;
          rate_nxt    = i_request;
          restart_nxt = 1'b1;
        end
      end
      // A rate written during the change starts the next change at once
      PH_RESTART: begin
        if (count_r == RESTART_LAST) begin
          phase_nxt = (i_request != rate_r) ? PH_DRAIN : PH_RUN;
          count_nxt = '0;
        end
      end
      default: begin
        phase_nxt = PH_RUN;
        count_nxt = '0;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r   <= PH_RUN;
      count_r   <= '0;
      rate_r    <= RATE_R106;
      restart_r <= 1'b0;
    end else begin
      phase_r   <= phase_nxt;
      count_r   <= count_nxt;
      rate_r    <= rate_nxt;
      restart_r <= restart_nxt;
    end
  end

  assign o_rate    = rate_r;
  assign o_busy    = phase_r != PH_RUN;
  assign o_restart = restart_r;
  assign o_tx_open = phase_r == PH_RUN;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_phase_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r != 2'd3);

  a_restart_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      restart_r == (phase_r == PH_RESTART && count_r == '0));

  // The rate in force changes only in the first RESTART cycle
  a_rate_at_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && rate_r != $past(
      rate_r
  ) |-> restart_r);

  a_rate_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !restart_nxt |=> $stable(rate_r));

  a_tx_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |-> !o_tx_open);

  // DRAIN lasts TX_LATENCY cycles, RESTART follows it at once
  a_drain_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r != PH_DRAIN && phase_nxt == PH_DRAIN |=> (phase_r == PH_DRAIN) [* TX_LATENCY] ##1
      restart_r);

  a_restart_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      restart_r |-> (phase_r == PH_RESTART) [* RESTART_CYCLES] ##1 phase_r != PH_RESTART);
`endif

endmodule
