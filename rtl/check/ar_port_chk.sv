// Source rules of the input ports. The sources leave and enter reset with the
// port rst_n, a cycle ahead of the unit reset registers, so these checks are
// bound into ar_top and not into the units.

// Update stream
bind ar_top ar_hold_chk #(
    .WIDTH  (UPD_W + 1),
    .CHANNEL("update stream")
) u_upd_hold_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (upd_tvalid),
    .ready  (upd_tready),
    .payload({upd_tlast, upd_tdata})
);

// Register access
bind ar_top ar_hold_chk #(
    .WIDTH  (15),
    .CHANNEL("AXI4-Lite AW")
) u_aw_hold_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (s_axil_awvalid),
    .ready  (s_axil_awready),
    .payload({s_axil_awprot, s_axil_awaddr})
);

bind ar_top ar_hold_chk #(
    .WIDTH  (36),
    .CHANNEL("AXI4-Lite W")
) u_w_hold_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (s_axil_wvalid),
    .ready  (s_axil_wready),
    .payload({s_axil_wstrb, s_axil_wdata})
);

bind ar_top ar_hold_chk #(
    .WIDTH  (15),
    .CHANNEL("AXI4-Lite AR")
) u_ar_hold_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (s_axil_arvalid),
    .ready  (s_axil_arready),
    .payload({s_axil_arprot, s_axil_araddr})
);
