// Update stream source rule, bound into the unit where its rst_n is the source's reset
bind ar_update_engine ar_hold_chk #(
    .WIDTH  (UPD_W + 1),
    .CHANNEL("update stream")
) u_upd_hold_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (upd_tvalid),
    .ready  (upd_tready),
    .payload({upd_tlast, upd_tdata})
);
