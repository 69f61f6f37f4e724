// AXI4-Lite source rules, bound into the unit where its rst_n is the source's reset
bind ar_csr ar_hold_chk #(
    .WIDTH  (15),
    .CHANNEL("AXI4-Lite AW")
) u_aw_hold_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (s_axil_awvalid),
    .ready  (s_axil_awready),
    .payload({s_axil_awprot, s_axil_awaddr})
);

bind ar_csr ar_hold_chk #(
    .WIDTH  (36),
    .CHANNEL("AXI4-Lite W")
) u_w_hold_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (s_axil_wvalid),
    .ready  (s_axil_wready),
    .payload({s_axil_wstrb, s_axil_wdata})
);

bind ar_csr ar_hold_chk #(
    .WIDTH  (15),
    .CHANNEL("AXI4-Lite AR")
) u_ar_hold_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (s_axil_arvalid),
    .ready  (s_axil_arready),
    .payload({s_axil_arprot, s_axil_araddr})
);
