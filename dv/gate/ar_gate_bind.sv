// Reset check on the netlist's top
bind ar_top ar_gate_reset_check #(
    .TABLE_SHIFT(TABLE_SHIFT)
) u_reset_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .key_ready     (key_ready),
    .res_valid     (res_valid),
    .upd_tready    (upd_tready),
    .live_ready    (live_ready),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .irq           (irq)
);
