// Araucaria-FIB top level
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
    output logic [NUM_LANES-1:0][             1:0] res_rpf_verdict,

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

  logic [NUM_LANES-1:0]                             lane_init_done;
  logic [NUM_LANES-1:0]                             count_init_done;
  logic                                             init_done;
  logic [NUM_LANES-1:0][LIVE_READS-1:0][LIVE_W-1:0] live_read_index;
  logic [NUM_LANES-1:0][LIVE_READS-1:0]             live_read_up;

  ar_stat_if stat ();
  ar_op_if op[NUM_LANES] ();
  ar_rdret_if rdret[NUM_LANES] ();
  ar_wave_if wave[NUM_LANES] ();
  ar_emq_if emq[NUM_LANES] ();
  ar_emq_if emq_merged ();
  ar_stash_op_if stash_op[NUM_LANES] ();
  ar_stash_if stash ();
  ar_fo_if fo ();

  logic                 ports_open;

  // Handshake outputs of the units, before the reset gate
  logic [NUM_LANES-1:0] lane_key_ready;
  logic [NUM_LANES-1:0] lane_res_valid;
  logic [NUM_LANES-1:0] lane_in_reset;
  logic                 update_tready;
  logic                 live_map_ready;
  logic                 csr_awready;
  logic                 csr_wready;
  logic                 csr_bvalid;
  logic                 csr_arready;
  logic                 csr_rvalid;
  logic                 csr_irq;

  // Reset registers, one per unit
  (* keep *)logic                 top_rst_n;
  (* keep *)logic                 update_rst_n;
  (* keep *)logic                 csr_rst_n;
  (* keep *)logic                 live_rst_n;
  (* keep *)logic                 stash_rst_n;
  (* keep *)logic                 emq_merge_rst_n;

  // Exact-match messages are performed by the insert engine, which waits for the quad reads
  // that the table memory answers
  localparam bit EM_UPDATES = 1'b1;

  // Every unit takes its reset from a register of its own, so the port drives only these flops
  // and is timed like any data input. They are kept because synthesis joins equal registers.
  always_ff @(posedge clk) begin
    top_rst_n       <= rst_n;
    update_rst_n    <= rst_n;
    csr_rst_n       <= rst_n;
    live_rst_n      <= rst_n;
    stash_rst_n     <= rst_n;
    emq_merge_rst_n <= rst_n;
  end

  // A unit's outputs keep their old values in the first cycle of its reset, so every
  // handshake output is held low by the unit's reset register itself. No transfer is
  // made while the logic behind a port is in reset.
  assign upd_tready     = update_tready & update_rst_n;
  assign live_ready     = live_map_ready & live_rst_n;
  assign s_axil_awready = csr_awready & csr_rst_n;
  assign s_axil_wready  = csr_wready & csr_rst_n;
  assign s_axil_bvalid  = csr_bvalid & csr_rst_n;
  assign s_axil_arready = csr_arready & csr_rst_n;
  assign s_axil_rvalid  = csr_rvalid & csr_rst_n;
  assign irq            = csr_irq & csr_rst_n;
  assign key_ready      = lane_key_ready & ~lane_in_reset;
  assign res_valid      = lane_res_valid & ~lane_in_reset;

  assign init_done      = &lane_init_done && &count_init_done;
  assign stat.init_done = init_done;

  // The lane and liveness ports register their ready from init_done, so the
  // update port opens one cycle later too and every port opens together.
  always_ff @(posedge clk) begin
    if (!top_rst_n) ports_open <= 1'b0;
    else ports_open <= init_done;
  end

  // shared units
  ar_update_engine #(
      .TABLE_SHIFT(TABLE_SHIFT),
      .EM_ENABLE  (EM_UPDATES)
  ) u_update (
      .clk       (clk),
      .rst_n     (update_rst_n),
      .init_done (ports_open),
      .upd_tvalid(upd_tvalid),
      .upd_tready(update_tready),
      .upd_tdata (upd_tdata),
      .upd_tlast (upd_tlast),
      .op        (op),
      .wave      (wave),
      .emq       (emq_merged),
      .stash     (stash),
      .stat      (stat)
  );

  ar_csr u_csr (
      .clk           (clk),
      .rst_n         (csr_rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(csr_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (csr_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (csr_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(csr_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (csr_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (csr_irq),
      .stat          (stat),
      .fo            (fo),
      .rdret         (rdret)
  );

  ar_live_map u_live (
      .clk       (clk),
      .rst_n     (live_rst_n),
      .init_done (init_done),
      .live_valid(live_valid),
      .live_ready(live_map_ready),
      .live_index(live_index),
      .live_state(live_state),
      .read_index(live_read_index),
      .read_up   (live_read_up),
      .fo        (fo)
  );

  // Exact-match stash
  ar_em_stash u_stash (
      .clk     (clk),
      .rst_n   (stash_rst_n),
      .stash   (stash),
      .stash_op(stash_op)
  );

  // Quad reads are queued in both lanes and the first answer of the two is used. A lane holds
  // at most the queue's own depth of quad reads plus eight past it (two in the queue's output
  // buffer, two at the dispatcher, one in the pending registers and three being read).
  ar_emq_merge #(
      .LEAD_MAX(ar_upd_pkg::QUEUE_DEPTH + 8)
  ) u_emq_merge (
      .clk     (clk),
      .rst_n   (emq_merge_rst_n),
      .lane_emq(emq),
      .emq     (emq_merged)
  );

  // lanes
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    result_t res_data;

    ar_slot_if slot ();
    ar_cfg_if cfg ();
    ar_kb_if kb ();
    ar_src_if src ();
    ar_src_if rpf_src ();
    ar_rpf_if rpf ();
    ar_dec_if dec ();
    ar_res_if res ();
    ar_rd_if #(
        .ADDR_BITS(VRF_W),
        .DATA_BITS(BIND_W)
    ) vrf_bind_rd ();
    ar_rd_if #(
        .ADDR_BITS(VRF_W),
        .DATA_BITS(NODE_W)
    ) root4_rd ();
    ar_rd_if #(
        .ADDR_BITS(VRF_W),
        .DATA_BITS(NODE_W)
    ) root6_rd ();
    ar_rd_if #(
        .ADDR_BITS(COL_ADDR_W),
        .DATA_BITS(NODE_W)
    ) lpm_col_rd[NUM_COLS] ();
    ar_rd_if #(
        .ADDR_BITS(COL_ADDR_W),
        .DATA_BITS(NODE_W)
    ) acl_col_rd[NUM_COLS] ();
    ar_rd_if #(
        .ADDR_BITS(VRF_W),
        .DATA_BITS(NODE_W)
    ) rpf_root4_rd ();
    ar_rd_if #(
        .ADDR_BITS(VRF_W),
        .DATA_BITS(NODE_W)
    ) rpf_root6_rd ();
    ar_rd_if #(
        .ADDR_BITS(COL_ADDR_W),
        .DATA_BITS(NODE_W)
    ) rpf_col_rd[NUM_COLS] ();
    ar_rd_if #(
        .ADDR_BITS(RPF_MAP_LOG2),
        .DATA_BITS(RPF_MAP_W)
    ) rpf_map_rd ();
    ar_rd_if #(
        .ADDR_BITS(RPF_SET_LOG2),
        .DATA_BITS(RPF_SET_W)
    ) rpf_set_rd ();
    ar_rd_if #(
        .ADDR_BITS(PATH_LOG2),
        .DATA_BITS(PATH_W)
    ) path_rd ();
    ar_rd_if #(
        .ADDR_BITS(GROUP_LOG2),
        .DATA_BITS(GROUP_W)
    ) group_rd ();
    ar_rd_if #(
        .ADDR_BITS(MEMBER_LOG2),
        .DATA_BITS(MEMBER_W)
    ) member_rd[MEMBER_COPIES] ();
    ar_rd_if #(
        .ADDR_BITS(PAIR_LOG2),
        .DATA_BITS(PAIR_W)
    ) pair_rd[PAIR_COPIES] ();
    ar_rd_if #(
        .ADDR_BITS(ADJ_LOG2),
        .DATA_BITS(ADJ_DATA_W)
    ) adj_rd ();
    ar_rd_if #(
        .ADDR_BITS(EM_LOG2),
        .DATA_BITS(EM_ENTRY_W)
    ) em_rd[NUM_EM_TABLES] ();
    ar_rd_if #(
        .ADDR_BITS(ACL_RULE_LOG2),
        .DATA_BITS(ACL_RULE_W)
    ) acl_rule_rd[ACL_RULE_COPIES] ();
    ar_count_if count ();

    // Reset registers of the lane's units
    (* keep *)logic lane_ctrl_rst_n;
    (* keep *)logic table_mem_rst_n;
    (* keep *)logic key_builder_rst_n;
    (* keep *)logic lpm_rst_n;
    (* keep *)logic rpf_lpm_rst_n;
    (* keep *)logic rpf_rst_n;
    (* keep *)logic em_rst_n;
    (* keep *)logic acl_rst_n;
    (* keep *)logic acl_count_rst_n;
    (* keep *)logic result_builder_rst_n;
    (* keep *)logic fib_rst_n;

    always_ff @(posedge clk) begin
      lane_ctrl_rst_n      <= rst_n;
      table_mem_rst_n      <= rst_n;
      key_builder_rst_n    <= rst_n;
      lpm_rst_n            <= rst_n;
      rpf_lpm_rst_n        <= rst_n;
      rpf_rst_n            <= rst_n;
      em_rst_n             <= rst_n;
      acl_rst_n            <= rst_n;
      acl_count_rst_n      <= rst_n;
      result_builder_rst_n <= rst_n;
      fib_rst_n            <= rst_n;
    end

    assign lane_in_reset[lane] = !lane_ctrl_rst_n;

    ar_lane_ctrl #(
        .LANE(lane)
    ) u_lane_ctrl (
        .clk           (clk),
        .rst_n         (lane_ctrl_rst_n),
        .init_done     (init_done),
        .key_valid     (key_valid[lane]),
        .key_ready     (lane_key_ready[lane]),
        .key_hdr       (key_hdr[lane]),
        .key_port      (key_port[lane]),
        .key_vrf       (key_vrf[lane]),
        .key_profile   (key_profile[lane]),
        .key_tag       (key_tag[lane]),
        .res_valid     (lane_res_valid[lane]),
        .res_ready     (res_ready[lane]),
        .res_data      (res_data),
        .slot          (slot),
        .wave          (wave[lane]),
        .res_in        (res),
        .key_accepted  (stat.key_accepted[lane]),
        .result_sent   (stat.result_sent[lane]),
        .result_status (stat.result_status[lane]),
        .result_reason (stat.result_reason[lane]),
        .wave_slot     (stat.wave_slot[lane]),
        .default_answer(stat.default_answer[lane]),
        .error_punt    (stat.error_punt[lane])
    );

    assign res_tag[lane]         = res_data.tag;
    assign res_epoch[lane]       = res_data.epoch;
    assign res_status[lane]      = res_data.status;
    assign res_reason[lane]      = res_data.reason;
    assign res_source[lane]      = res_data.source;
    assign res_queue[lane]       = res_data.cpu_queue;
    assign res_path[lane]        = res_data.path;
    assign res_adj_index[lane]   = res_data.adj_index;
    assign res_adj_data[lane]    = res_data.adj_data;
    assign res_acl_hit[lane]     = res_data.acl_hit;
    assign res_acl_rule[lane]    = res_data.acl_rule;
    assign res_acl_action[lane]  = res_data.acl_action;
    assign res_member[lane]      = res_data.member;
    assign res_backup[lane]      = res_data.backup;
    assign res_rpf_verdict[lane] = res_data.rpf_verdict;

    ar_table_mem #(
        .LANE       (lane),
        .TABLE_SHIFT(TABLE_SHIFT)
    ) u_table_mem (
        .clk           (clk),
        .rst_n         (table_mem_rst_n),
        .init_done     (lane_init_done[lane]),
        .slot          (slot),
        .op            (op[lane]),
        .rdret         (rdret[lane]),
        .wave          (wave[lane]),
        .cfg           (cfg),
        .vrf_bind_rd   (vrf_bind_rd),
        .root4_rd      (root4_rd),
        .root6_rd      (root6_rd),
        .lpm_col_rd    (lpm_col_rd),
        .acl_col_rd    (acl_col_rd),
        .rpf_root4_rd  (rpf_root4_rd),
        .rpf_root6_rd  (rpf_root6_rd),
        .rpf_col_rd    (rpf_col_rd),
        .rpf_map_rd    (rpf_map_rd),
        .rpf_set_rd    (rpf_set_rd),
        .path_rd       (path_rd),
        .group_rd      (group_rd),
        .member_rd     (member_rd),
        .pair_rd       (pair_rd),
        .adj_rd        (adj_rd),
        .em_rd         (em_rd),
        .emq           (emq[lane]),
        .stash_op      (stash_op[lane]),
        .acl_rule_rd   (acl_rule_rd),
        .count         (count),
        .scrub_pass    (stat.scrub_pass[lane]),
        .ecc_sbe       (stat.ecc_sbe[lane]),
        .ecc_dbe       (stat.ecc_dbe[lane]),
        .ecc_table     (stat.ecc_table[lane]),
        .ecc_addr      (stat.ecc_addr[lane]),
        .scrub_interval(stat.scrub_interval)
    );

    ar_key_builder u_key_builder (
        .clk        (clk),
        .rst_n      (key_builder_rst_n),
        .slot       (slot),
        .cfg        (cfg),
        .vrf_bind_rd(vrf_bind_rd),
        .kb         (kb)
    );

    ar_lpm_pipe u_lpm (
        .clk       (clk),
        .rst_n     (lpm_rst_n),
        .slot      (slot),
        .kb        (kb),
        .root4_rd  (root4_rd),
        .root6_rd  (root6_rd),
        .lpm_col_rd(lpm_col_rd),
        .src       (src)
    );

    // Reverse-path walk of the source address, in lockstep with the LPM
    ar_lpm_pipe #(
        .RPF         (1'b1),
        .RESULT_STAGE(ST_RPF_MAP)
    ) u_rpf_lpm (
        .clk       (clk),
        .rst_n     (rpf_lpm_rst_n),
        .slot      (slot),
        .kb        (kb),
        .root4_rd  (rpf_root4_rd),
        .root6_rd  (rpf_root6_rd),
        .lpm_col_rd(rpf_col_rd),
        .src       (rpf_src)
    );

    ar_rpf_check u_rpf (
        .clk        (clk),
        .rst_n      (rpf_rst_n),
        .kb         (kb),
        .walk       (rpf_src),
        .map_rd     (rpf_map_rd),
        .set_rd     (rpf_set_rd),
        .rpf        (rpf),
        .rpf_checked(stat.rpf_checked[lane]),
        .rpf_failed (stat.rpf_failed[lane])
    );

    ar_em_engine #(
        .LANE       (lane),
        .TABLE_SHIFT(TABLE_SHIFT)
    ) u_em (
        .clk      (clk),
        .rst_n    (em_rst_n),
        .kb       (kb),
        .em_rd    (em_rd),
        .stash    (stash),
        .src      (src),
        .em_hit   (stat.em_hit[lane]),
        .stash_hit(stat.stash_hit[lane])
    );

    // ACL lookup and hit counters
    ar_acl_pipe u_acl (
        .clk        (clk),
        .rst_n      (acl_rst_n),
        .slot       (slot),
        .kb         (kb),
        .cfg        (cfg),
        .acl_col_rd (acl_col_rd),
        .acl_rule_rd(acl_rule_rd),
        .src        (src)
    );

    ar_acl_count #(
        .TABLE_SHIFT(TABLE_SHIFT)
    ) u_acl_count (
        .clk      (clk),
        .rst_n    (acl_count_rst_n),
        .result   (src.acl),
        .count    (count),
        .acl_hit  (stat.acl_hit[lane]),
        .init_done(count_init_done[lane])
    );



    ar_result_builder #(
        .LANE(lane)
    ) u_result_builder (
        .clk  (clk),
        .rst_n(result_builder_rst_n),
        .kb   (kb),
        .src  (src),
        .cfg  (cfg),
        .dec  (dec)
    );

    ar_fib_resolver u_fib (
        .clk       (clk),
        .rst_n     (fib_rst_n),
        .dec       (dec),
        .cfg       (cfg),
        .path_rd   (path_rd),
        .group_rd  (group_rd),
        .member_rd (member_rd),
        .pair_rd   (pair_rd),
        .adj_rd    (adj_rd),
        .live_index(live_read_index[lane]),
        .live_up   (live_read_up[lane]),
        .rpf       (rpf),
        .res       (res),
        .failover  (stat.failover[lane])
    );
  end

endmodule
