// =============================================================================
// nt_regs_apb.sv : APB4 slave handshake and write merge
// =============================================================================

module nt_regs_apb
  import nt_regs_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_hold,
    input  logic                i_psel,
    input  logic                i_penable,
    input  logic                i_pwrite,
    input  logic   [ADDR_W-1:0] i_paddr,
    input  word_t               i_pwdata,
    input  logic   [STRB_W-1:0] i_pstrb,
    output word_t               o_prdata,
    output logic                o_pready,
    output logic                o_pslverr,
    output waddr_t              o_rd_addr,
    input  word_t               i_rd_data,
    input  logic                i_rd_hit,
    input  logic                i_rd_ro,
    output logic                o_wr,
    output waddr_t              o_wr_addr,
    output word_t               o_wr_mask,
    output word_t               o_wr_merged,
    output word_t               o_wr_ones
);

  // ===========================================================================
  // Phases and decode
  // ===========================================================================
  localparam int BYTE_W = 8;

  logic   setup;
  logic   access;
  logic   capture;
  logic   error;
  word_t  strobe_mask;

  word_t  data_r;
  waddr_t addr_r;
  logic   read_r;
  logic   read_nxt;
  logic   error_r;
  logic   error_nxt;

  assign setup = i_psel && !i_penable;
  assign access = i_psel && i_penable;
  assign o_rd_addr = i_paddr[ADDR_W-1:2];

  assign error = !i_rd_hit || (i_paddr[1:0] != 2'b00) || (i_pwrite && i_rd_ro);

  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      strobe_mask[b*BYTE_W+:BYTE_W] = {BYTE_W{i_pstrb[b]}};
    end
  end

  // Ready rises at the edge that ends reset, so an access phase can complete
  // in the first cycle after it. The reset input gates it so that an access
  // phase in the first reset cycle is held rather than taken. The hold input
  // adds a wait state while the units behind the registers are in reset.
  logic ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  assign o_pready = ready_r && i_rst_n && !i_hold;

  // ===========================================================================
  // Setup-phase capture
  // ===========================================================================
  // The address, the register value and the response are captured at the end
  // of the setup phase, so the access phase starts from flops. While an access
  // phase waits for ready the capture repeats, so an access that waits out the
  // end of reset returns the register values after reset. An access phase
  // presented in reset is abandoned: if the requester still holds it after the
  // reset, it ends with an error and no write.
  assign capture  = setup || (access && !o_pready);

  always_comb begin
    if (setup) begin
      read_nxt  = !i_pwrite && !error;
      error_nxt = error;
    end else if (access && !i_rst_n) begin
      read_nxt  = 1'b0;
      error_nxt = 1'b1;
    end else if (access && !o_pready) begin
      read_nxt  = read_r;
      error_nxt = error_r;
    end else begin
      read_nxt  = 1'b0;
      error_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    read_r  <= read_nxt;
    error_r <= error_nxt;
    if (capture) begin
      data_r <= i_rd_data;
      addr_r <= o_rd_addr;
    end
  end

  // Response outputs are zero until ready
  assign o_prdata = read_r && o_pready ? data_r : '0;
  assign o_pslverr = error_r && access && o_pready;

  // ===========================================================================
  // Write of the access phase
  // ===========================================================================
  // Nothing but the APB writes changes the registers merged here, so the value
  // captured in the setup phase is still current.
  assign o_wr = access && i_pwrite && o_pready && !error_r;
  assign o_wr_addr = addr_r;
  assign o_wr_mask = strobe_mask;
  assign o_wr_merged = (data_r & ~strobe_mask) | (i_pwdata & strobe_mask);
  assign o_wr_ones = i_pwdata & strobe_mask;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_pready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);

  a_pready_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access && $past(
      i_rst_n
  ) && !i_hold |-> o_pready);

  a_pready_hold :
  assert property (@(posedge i_clk) i_hold |-> !o_pready);

  a_pslverr_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> access);

  a_prdata_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_prdata != '0 |-> access && !i_pwrite);

  a_error_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> !o_wr);

  a_write_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr |-> o_wr_addr == o_rd_addr);

  // Requester side of the handshake
  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> access);

  a_access_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  ));
`endif

endmodule
