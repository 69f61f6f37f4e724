// Register block assertions, bound into ar_csr
module ar_csr_chk
  import ar_pkg::*;
#(
    parameter int unsigned NUM_COUNTERS = 1,
    parameter int unsigned COUNTER_W = 48
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       awvalid,
    input logic                                       awready,
    input logic                                       wvalid,
    input logic                                       wready,
    input logic                                       bvalid,
    input logic                                       bready,
    input logic   [             1:0]                  bresp,
    input logic                                       arvalid,
    input logic                                       arready,
    input logic                                       rvalid,
    input logic                                       rready,
    input logic   [            31:0]                  rdata,
    input logic   [             1:0]                  rresp,
    input logic                                       comp_valid,
    input logic                                       comp_pop,
    input logic                                       ind_valid,
    input logic                                       ind_ready,
    input logic                                       ind_lane,
    input table_e                                     ind_table,
    input logic   [      ADDR_W-1:0]                  ind_addr,
    input logic                                       ind_clear,
    input logic                                       fo_valid,
    input logic                                       fo_pop,
    input logic                                       fo_clear,
    input logic                                       snapshot_go,
    input logic                                       clear_go,
    input logic   [   NUM_LANES-1:0]                  rpf_checked,
    input logic   [   NUM_LANES-1:0]                  rpf_failed,
    input logic   [NUM_COUNTERS-1:0][ECC_COUNT_W-1:0] count_steps,
    input logic   [NUM_COUNTERS-1:0][  COUNTER_W-1:0] snapshot
);

  // Checks also pause in the first cycle after reset, because disable iff
  // reads the current reset value and a reset released at the clock edge
  // would otherwise let attempts start on reset-time samples.
  logic out_of_reset;
  logic live;

  always_ff @(posedge clk) out_of_reset <= rst_n;
  assign live = rst_n && out_of_reset;

  logic aw_pending;
  logic w_pending;
  logic ar_pending;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pending <= 1'b0;
      w_pending  <= 1'b0;
      ar_pending <= 1'b0;
    end else begin
      if (aw_fire) aw_pending <= 1'b1;
      else if (b_fire) aw_pending <= 1'b0;
      if (w_fire) w_pending <= 1'b1;
      else if (b_fire) w_pending <= 1'b0;
      if (ar_fire) ar_pending <= 1'b1;
      else if (r_fire) ar_pending <= 1'b0;
    end
  end

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !awready && !wready && !arready && !bvalid && !rvalid)
  else $error("csr: AXI4-Lite ready or valid out of reset");

  a_ind_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !ind_valid && !comp_pop && !fo_pop && !fo_clear)
  else $error("csr: request out of reset");

  // Output handshake stability
  a_b_stable :
  assert property (@(posedge clk) disable iff (!live) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else $error("csr: B changed before its handshake");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!live) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else $error("csr: R changed before its handshake");

  a_ind_stable :
  assert property (@(posedge clk) disable iff (!live)
      ind_valid && !ind_ready |=> ind_valid && $stable(
      ind_lane
  ) && $stable(
      ind_table
  ) && $stable(
      ind_addr
  ) && $stable(
      ind_clear
  ))
  else $error("csr: indirect read request changed before ind_ready");

  // One transaction per channel
  a_one_write :
  assert property (@(posedge clk) disable iff (!live)
      !(aw_fire && aw_pending) && !(w_fire && w_pending))
  else $error("csr: second write accepted before the response");

  a_one_read :
  assert property (@(posedge clk) disable iff (!live) !(ar_fire && ar_pending))
  else $error("csr: second read accepted before the response");

  a_b_after_write :
  assert property (@(posedge clk) disable iff (!live) bvalid |-> aw_pending && w_pending)
  else $error("csr: write response without address and data");

  a_r_after_read :
  assert property (@(posedge clk) disable iff (!live) rvalid |-> ar_pending)
  else $error("csr: read response without an address");

  a_okay :
  assert property (@(posedge clk) disable iff (!live)
      (bvalid |-> bresp == 2'b00) and (rvalid |-> rresp == 2'b00))
  else $error("csr: response other than OKAY");

  // Completion FIFO
  a_pop_non_empty :
  assert property (@(posedge clk) disable iff (!live) comp_pop |-> $past(comp_valid))
  else $error("csr: completion pop of an empty FIFO");

  a_pop_single :
  assert property (@(posedge clk) disable iff (!live) comp_pop |=> !comp_pop)
  else $error("csr: completion pop longer than one cycle");

  // Failover log
  a_fo_pop_non_empty :
  assert property (@(posedge clk) disable iff (!live) fo_pop |-> $past(fo_valid) && fo_valid)
  else $error("csr: failover log pop of an empty log");

  a_fo_pop_single :
  assert property (@(posedge clk) disable iff (!live) fo_pop |=> !fo_pop)
  else $error("csr: failover log pop longer than one cycle");

  a_fo_clear_single :
  assert property (@(posedge clk) disable iff (!live) fo_clear |=> !fo_clear)
  else $error("csr: failover log clear longer than one cycle");

  a_fo_pop_after_clear :
  assert property (@(posedge clk) disable iff (!live) fo_clear |=> !fo_pop)
  else $error("csr: failover log pop right after a clear");

  // A key whose reverse-path check failed is also a checked key
  a_rpf_failed_checked :
  assert property (@(posedge clk) disable iff (!live) (rpf_failed & ~rpf_checked) == '0)
  else $error("csr: RPF failed pulse without a checked pulse");

  // Counters against whole-width counters that see each step, snapshot
  // and clear in its own cycle. The block takes all three a cycle late, so its
  // snapshot must equal the reference snapshot of the cycle before.
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] reference_count;
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] reference_snapshot;
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] reference_snapshot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reference_count <= '0;
      reference_snapshot <= '0;
      reference_snapshot_q <= '0;
    end else begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        if (clear_go) begin
          reference_count[index] <= COUNTER_W'(count_steps[index]);
        end else begin
          reference_count[index] <= reference_count[index] + COUNTER_W'(count_steps[index]);
        end
      end
      if (snapshot_go) reference_snapshot <= reference_count;
      reference_snapshot_q <= reference_snapshot;
    end
  end

  a_counter_snapshot :
  assert property (@(posedge clk) disable iff (!live) snapshot == reference_snapshot_q)
  else $error("csr: counter snapshot differs from the whole-width reference");

endmodule

bind ar_csr ar_csr_chk #(
    .NUM_COUNTERS(NUM_COUNTERS),
    .COUNTER_W   (COUNTER_W)
) u_csr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .awvalid    (s_axil_awvalid),
    .awready    (s_axil_awready),
    .wvalid     (s_axil_wvalid),
    .wready     (s_axil_wready),
    .bvalid     (s_axil_bvalid),
    .bready     (s_axil_bready),
    .bresp      (s_axil_bresp),
    .arvalid    (s_axil_arvalid),
    .arready    (s_axil_arready),
    .rvalid     (s_axil_rvalid),
    .rready     (s_axil_rready),
    .rdata      (s_axil_rdata),
    .rresp      (s_axil_rresp),
    .comp_valid (stat.comp_valid),
    .comp_pop   (comp_pop_q),
    .ind_valid  (ind_valid_q),
    .ind_ready  (stat.ind_ready),
    .ind_lane   (stat.ind_lane),
    .ind_table  (stat.ind_table),
    .ind_addr   (stat.ind_addr),
    .ind_clear  (stat.ind_clear),
    .fo_valid   (fo.valid),
    .fo_pop     (fo_pop_q),
    .fo_clear   (fo_clear_q),
    .snapshot_go(snapshot_go),
    .clear_go   (clear_go),
    .rpf_checked(stat.rpf_checked),
    .rpf_failed (stat.rpf_failed),
    .count_steps(count_steps),
    .snapshot   (snapshot)
);
