// Stand-in for ar_top in the testbench: the synthesized netlist, renamed
// ar_top_netlist, and the reset check on its control outputs
module ar_top
  import ar_pkg::*;
#(
    parameter int unsigned TABLE_SHIFT = 0
) (
    input logic clk,
    input logic rst_n,

    // key streams
    input  logic [NUM_LANES-1:0]             key_valid,
    output logic [NUM_LANES-1:0]             key_ready,
    input  logic [NUM_LANES-1:0][ HDR_W-1:0] key_hdr,
    input  logic [NUM_LANES-1:0][PORT_W-1:0] key_port,
    input  logic [NUM_LANES-1:0][ VRF_W-1:0] key_vrf,
    input  logic [NUM_LANES-1:0][PROF_W-1:0] key_profile,
    input  logic [NUM_LANES-1:0][ TAG_W-1:0] key_tag,

    // result streams
    output logic [NUM_LANES-1:0]                   res_valid,
    input  logic [NUM_LANES-1:0]                   res_ready,
    output logic [NUM_LANES-1:0][       TAG_W-1:0] res_tag,
    output logic [NUM_LANES-1:0][     EPOCH_W-1:0] res_epoch,
    output logic [NUM_LANES-1:0][             1:0] res_status,
    output logic [NUM_LANES-1:0][             3:0] res_reason,
    output logic [NUM_LANES-1:0][             1:0] res_source,
    output logic [NUM_LANES-1:0][     QUEUE_W-1:0] res_queue,
    output logic [NUM_LANES-1:0][            15:0] res_path,
    output logic [NUM_LANES-1:0][       ADJ_W-1:0] res_adj_index,
    output logic [NUM_LANES-1:0][  ADJ_DATA_W-1:0] res_adj_data,
    output logic [NUM_LANES-1:0]                   res_acl_hit,
    output logic [NUM_LANES-1:0][      RULE_W-1:0] res_acl_rule,
    output logic [NUM_LANES-1:0][             1:0] res_acl_action,
    output logic [NUM_LANES-1:0][MEMBER_IDX_W-1:0] res_member,
    output logic [NUM_LANES-1:0]                   res_backup,

    // update stream
    input  logic             upd_tvalid,
    output logic             upd_tready,
    input  logic [UPD_W-1:0] upd_tdata,
    input  logic             upd_tlast,

    // liveness events
    input  logic              live_valid,
    output logic              live_ready,
    input  logic [LIVE_W-1:0] live_index,
    input  logic              live_state,

    // register access
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [11:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [11:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,

    output logic irq
);

  // The netlist is built for one table size only
  initial begin
    if (TABLE_SHIFT != `AR_NETLIST_TABLE_SHIFT) begin
      $fatal(1, "ar_top: the testbench asks for TABLE_SHIFT %0d, the netlist has %0d", TABLE_SHIFT,
             `AR_NETLIST_TABLE_SHIFT);
    end
  end

  ar_top_netlist u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .key_valid(key_valid),
      .key_ready(key_ready),
      .key_hdr(key_hdr),
      .key_port(key_port),
      .key_vrf(key_vrf),
      .key_profile(key_profile),
      .key_tag(key_tag),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_tag(res_tag),
      .res_epoch(res_epoch),
      .res_status(res_status),
      .res_reason(res_reason),
      .res_source(res_source),
      .res_queue(res_queue),
      .res_path(res_path),
      .res_adj_index(res_adj_index),
      .res_adj_data(res_adj_data),
      .res_acl_hit(res_acl_hit),
      .res_acl_rule(res_acl_rule),
      .res_acl_action(res_acl_action),
      .res_member(res_member),
      .res_backup(res_backup),
      .upd_tvalid(upd_tvalid),
      .upd_tready(upd_tready),
      .upd_tdata(upd_tdata),
      .upd_tlast(upd_tlast),
      .live_valid(live_valid),
      .live_ready(live_ready),
      .live_index(live_index),
      .live_state(live_state),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq)
  );

  ar_gate_reset_check u_reset_check (
      .clk(clk),
      .rst_n(rst_n),
      .key_ready(key_ready),
      .res_valid(res_valid),
      .upd_tready(upd_tready),
      .live_ready(live_ready),
      .s_axil_awready(s_axil_awready),
      .s_axil_wready(s_axil_wready),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rvalid(s_axil_rvalid),
      .irq(irq)
  );

endmodule
