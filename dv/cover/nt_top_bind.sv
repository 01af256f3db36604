// =============================================================================
// nt_top_bind.sv : binds the test-plan cover points into nt_top
// =============================================================================

bind nt_top nt_top_cover #(
    .N_SYM  (N_SYM),
    .N_SLICE(N_SLICE)
) u_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_adc_data(i_adc_data),
    .i_tx_valid(i_tx_valid),
    .i_psel    (i_psel),
    .i_penable (i_penable),
    .i_pwrite  (i_pwrite),
    .i_paddr   (i_paddr),
    .o_pslverr (o_pslverr),
    .o_rx_valid(o_rx_valid),
    .o_tx_ready(o_tx_ready),
    .o_pi_code (o_pi_code)
);
