// Top-level testbench of ar_top, driven by the C++ harness

`ifndef AR_TABLE_SHIFT
`define AR_TABLE_SHIFT 4
`endif

module tb_top;
  import ar_pkg::*;
  import ar_tb_pkg::*;

  localparam int unsigned TableShift = `AR_TABLE_SHIFT;

  // RAM codes of the harness's flip requests
  localparam int FlipVrfBind = 0;
  localparam int FlipRoot4 = 1;
  localparam int FlipRoot6 = 2;
  localparam int FlipPath = 3;
  localparam int FlipGroup = 4;
  localparam int FlipMember = 5;
  localparam int FlipAdj = 6;
  localparam int FlipPair = 7;
  localparam int FlipBank = 8;
  localparam int FlipExact = 9;
  localparam int FlipAclCount = 10;
  localparam int FlipAclRule = 11;
  localparam int FlipRpfRoot4 = 12;
  localparam int FlipRpfRoot6 = 13;
  localparam int FlipRpfMap = 14;
  localparam int FlipRpfSet = 15;

  typedef enum logic [1:0] {
    AxiIdle,
    AxiRead,
    AxiWrite
  } axi_state_e;

  logic                                         clk;
  logic                                         rst_n;

  logic       [NUM_LANES-1:0]                   key_valid;
  logic       [NUM_LANES-1:0]                   key_ready;
  logic       [NUM_LANES-1:0][       HDR_W-1:0] key_hdr;
  logic       [NUM_LANES-1:0][      PORT_W-1:0] key_port;
  logic       [NUM_LANES-1:0][       VRF_W-1:0] key_vrf;
  logic       [NUM_LANES-1:0][      PROF_W-1:0] key_profile;
  logic       [NUM_LANES-1:0][       TAG_W-1:0] key_tag;

  logic       [NUM_LANES-1:0]                   res_valid;
  logic       [NUM_LANES-1:0]                   res_ready;
  logic       [NUM_LANES-1:0][       TAG_W-1:0] res_tag;
  logic       [NUM_LANES-1:0][     EPOCH_W-1:0] res_epoch;
  logic       [NUM_LANES-1:0][             1:0] res_status;
  logic       [NUM_LANES-1:0][             3:0] res_reason;
  logic       [NUM_LANES-1:0][             1:0] res_source;
  logic       [NUM_LANES-1:0][     QUEUE_W-1:0] res_queue;
  logic       [NUM_LANES-1:0][            15:0] res_path;
  logic       [NUM_LANES-1:0][       ADJ_W-1:0] res_adj_index;
  logic       [NUM_LANES-1:0][  ADJ_DATA_W-1:0] res_adj_data;
  logic       [NUM_LANES-1:0]                   res_acl_hit;
  logic       [NUM_LANES-1:0][      RULE_W-1:0] res_acl_rule;
  logic       [NUM_LANES-1:0][             1:0] res_acl_action;
  logic       [NUM_LANES-1:0][MEMBER_IDX_W-1:0] res_member;
  logic       [NUM_LANES-1:0]                   res_backup;
  logic       [NUM_LANES-1:0][             1:0] res_rpf_verdict;

  logic                                         upd_tvalid;
  logic                                         upd_tready;
  logic       [    UPD_W-1:0]                   upd_tdata;
  logic                                         upd_tlast;

  logic                                         live_valid;
  logic                                         live_ready;
  logic       [   LIVE_W-1:0]                   live_index;
  logic                                         live_state;

  logic                                         s_axil_awvalid;
  logic                                         s_axil_awready;
  logic       [         11:0]                   s_axil_awaddr;
  logic       [          2:0]                   s_axil_awprot;
  logic                                         s_axil_wvalid;
  logic                                         s_axil_wready;
  logic       [         31:0]                   s_axil_wdata;
  logic       [          3:0]                   s_axil_wstrb;
  logic                                         s_axil_bvalid;
  logic                                         s_axil_bready;
  logic       [          1:0]                   s_axil_bresp;
  logic                                         s_axil_arvalid;
  logic                                         s_axil_arready;
  logic       [         11:0]                   s_axil_araddr;
  logic       [          2:0]                   s_axil_arprot;
  logic                                         s_axil_rvalid;
  logic                                         s_axil_rready;
  logic       [         31:0]                   s_axil_rdata;
  logic       [          1:0]                   s_axil_rresp;

  logic                                         irq;

  axi_state_e                                   axi_state;
  logic                                         reset_armed;

  logic                                         flip_valid;
  int                                           flip_ram;
  int                                           flip_lane;
  int                                           flip_copy;
  int                                           flip_column;
  int                                           flip_bank;
  int                                           flip_row;
  logic       [        511:0]                   flip_mask;

  ar_top #(
      .TABLE_SHIFT(TableShift)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .key_valid     (key_valid),
      .key_ready     (key_ready),
      .key_hdr       (key_hdr),
      .key_port      (key_port),
      .key_vrf       (key_vrf),
      .key_profile   (key_profile),
      .key_tag       (key_tag),
      .res_valid     (res_valid),
      .res_ready     (res_ready),
      .res_tag       (res_tag),
      .res_epoch     (res_epoch),
      .res_status    (res_status),
      .res_reason    (res_reason),
      .res_source    (res_source),
      .res_queue     (res_queue),
      .res_path      (res_path),
      .res_adj_index (res_adj_index),
      .res_adj_data  (res_adj_data),
      .res_acl_hit   (res_acl_hit),
      .res_acl_rule  (res_acl_rule),
      .res_acl_action(res_acl_action),
      .res_member    (res_member),
      .res_backup    (res_backup),
      .res_rpf_verdict(res_rpf_verdict),
      .upd_tvalid    (upd_tvalid),
      .upd_tready    (upd_tready),
      .upd_tdata     (upd_tdata),
      .upd_tlast     (upd_tlast),
      .live_valid    (live_valid),
      .live_ready    (live_ready),
      .live_index    (live_index),
      .live_state    (live_state),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq)
  );

  // Clock
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Harness start and driven values before the first edge
  initial begin
    string test_name;
    int seed;
    int test_case;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    if (!$value$plusargs("case=%d", test_case)) test_case = 0;
    rst_n = 1'b0;
    key_valid = '0;
    key_hdr = '0;
    key_port = '0;
    key_vrf = '0;
    key_profile = '0;
    key_tag = '0;
    res_ready = '0;
    upd_tvalid = 1'b0;
    upd_tdata = '0;
    upd_tlast = 1'b0;
    live_valid = 1'b0;
    live_index = '0;
    live_state = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_rready = 1'b0;
    axi_state = AxiIdle;
    reset_armed = 1'b0;
    flip_valid = 1'b0;
    ar_tb_exact_engine(int'($test$plusargs("exact_engine")) |
                       (int'($test$plusargs("exact_counters")) << 1) |
                       (int'($test$plusargs("error_counts")) << 2));
    ar_tb_case(test_case);
    ar_tb_start(test_name, seed, TableShift);
  end

  // The units take rst_n through registers of ar_top that start unknown, so
  // the bound checkers are held off until the first edge has loaded them. The
  // block comes after the harness start to keep that process's random seed.
  initial begin
    $assertoff;
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  // One harness step per rising edge
  always @(posedge clk) begin
    int unknown;
    bit next_rst_n;
    bit finish;
    bit failed;
    axi_state_e axi_next;
    bit [HDR_W-1:0] header;
    bit [PORT_W-1:0] port;
    bit [VRF_W-1:0] vrf;
    bit [PROF_W-1:0] profile;
    bit [TAG_W-1:0] tag;
    bit [UPD_W-1:0] data;
    bit last;
    bit [LIVE_W-1:0] index;
    bit state;
    bit write;
    bit [11:0] addr;
    bit [31:0] wdata;
    bit aw_level;
    bit [11:0] aw_addr;
    bit w_level;
    bit [31:0] w_data;
    bit b_level;
    bit ar_level;
    bit [11:0] ar_addr;
    bit r_level;
    int ram;
    int target_lane;
    int copy;
    int column;
    int bank;
    int row;
    bit [511:0] mask;

    // Results, sampled before this edge updates them
    unknown = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (reset_armed && $isunknown(res_valid[lane])) unknown = 1;
      if (res_valid[lane] === 1'b1 && $isunknown(
              {
                res_tag[lane],
                res_epoch[lane],
                res_status[lane],
                res_reason[lane],
                res_source[lane],
                res_queue[lane],
                res_path[lane],
                res_adj_index[lane],
                res_adj_data[lane],
                res_acl_hit[lane],
                res_acl_rule[lane],
                res_acl_action[lane],
                res_member[lane],
                res_backup[lane],
                res_rpf_verdict[lane]
              }
          )) begin
        unknown = 1;
      end
      ar_tb_result(lane, int'(res_valid[lane] === 1'b1), int'(res_ready[lane]), int'(res_tag[lane]),
                   int'(res_epoch[lane]), int'(res_status[lane]), int'(res_reason[lane]),
                   int'(res_source[lane]), int'(res_queue[lane]), int'(res_path[lane]),
                   int'(res_adj_index[lane]), longint'(res_adj_data[lane]), int'(res_acl_hit[lane]),
                   int'(res_acl_rule[lane]), int'(res_acl_action[lane]), int'(res_member[lane]),
                   int'(res_backup[lane]), int'(res_rpf_verdict[lane]));
    end
    if (reset_armed && $isunknown(
            {
              key_ready,
              upd_tready,
              live_ready,
              irq,
              s_axil_awready,
              s_axil_wready,
              s_axil_bvalid,
              s_axil_arready,
              s_axil_rvalid
            }
        )) begin
      unknown = 1;
    end
    // Outputs are known from the first edge that samples rst_n low
    if (!rst_n) reset_armed <= 1'b1;

    // Register access. Handshakes in the first cycle with rst_n low still
    // count, and the reset then drops the request.
    ar_tb_axi_port(int'(s_axil_awvalid), int'(s_axil_awready === 1'b1), int'(s_axil_wvalid),
                   int'(s_axil_wready === 1'b1), int'(s_axil_arvalid),
                   int'(s_axil_arready === 1'b1), int'(s_axil_bvalid === 1'b1),
                   int'(s_axil_rvalid === 1'b1));
    axi_next = axi_state;
    if (axi_state == AxiRead) begin
      if (s_axil_arvalid && s_axil_arready) s_axil_arvalid <= 1'b0;
      if (s_axil_rvalid && s_axil_rready) begin
        ar_tb_axi_done(0, int'(s_axil_araddr), int'(s_axil_rdata), int'(s_axil_rresp));
        s_axil_rready <= 1'b0;
        axi_next = AxiIdle;
      end
    end else if (axi_state == AxiWrite) begin
      if (s_axil_awvalid && s_axil_awready) s_axil_awvalid <= 1'b0;
      if (s_axil_wvalid && s_axil_wready) s_axil_wvalid <= 1'b0;
      if (s_axil_bvalid && s_axil_bready) begin
        ar_tb_axi_done(1, int'(s_axil_awaddr), 0, int'(s_axil_bresp));
        s_axil_bready <= 1'b0;
        axi_next = AxiIdle;
      end
    end
    if (!rst_n) begin
      axi_next = AxiIdle;
      s_axil_arvalid <= 1'b0;
      s_axil_rready  <= 1'b0;
      s_axil_awvalid <= 1'b0;
      s_axil_wvalid  <= 1'b0;
      s_axil_bready  <= 1'b0;
    end

    ar_tb_irq(int'(irq === 1'b1));
    ar_tb_cycle(int'(rst_n), int'(key_valid), int'(key_ready), int'(upd_tvalid),
                int'(upd_tready === 1'b1), int'(live_valid), int'(live_ready === 1'b1), unknown,
                next_rst_n, finish, failed);
    rst_n <= next_rst_n;

    // Next values of the inputs
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      key_valid[lane] <= ar_tb_key(lane, header, port, vrf, profile, tag);
      key_hdr[lane] <= header;
      key_port[lane] <= port;
      key_vrf[lane] <= vrf;
      key_profile[lane] <= profile;
      key_tag[lane] <= tag;
      res_ready[lane] <= ar_tb_res_ready(lane);
    end

    upd_tvalid <= ar_tb_update(data, last);
    upd_tdata  <= data;
    upd_tlast  <= last;

    live_valid <= ar_tb_live(index, state);
    live_index <= index;
    live_state <= state;

    // Levels from the harness take the place of the transaction master
    if (ar_tb_axi_levels(aw_level, aw_addr, w_level, w_data, b_level, ar_level, ar_addr, r_level))
    begin
      axi_next = AxiIdle;
      s_axil_awvalid <= aw_level;
      s_axil_awaddr  <= aw_addr;
      s_axil_wvalid  <= w_level;
      s_axil_wdata   <= w_data;
      s_axil_wstrb   <= 4'hF;
      s_axil_bready  <= b_level;
      s_axil_arvalid <= ar_level;
      s_axil_araddr  <= ar_addr;
      s_axil_rready  <= r_level;
    end else if (axi_next == AxiIdle && ar_tb_axi_next(write, addr, wdata)) begin
      if (write) begin
        axi_next = AxiWrite;
        s_axil_awvalid <= 1'b1;
        s_axil_awaddr  <= addr;
        s_axil_wvalid  <= 1'b1;
        s_axil_wdata   <= wdata;
        s_axil_wstrb   <= 4'hF;
        s_axil_bready  <= 1'b1;
      end else begin
        axi_next = AxiRead;
        s_axil_arvalid <= 1'b1;
        s_axil_araddr  <= addr;
        s_axil_rready  <= 1'b1;
      end
    end
    axi_state <= axi_next;

    // Next flip request
    flip_valid <= ar_tb_flip(ram, target_lane, copy, column, bank, row, mask);
    flip_ram <= ram;
    flip_lane <= target_lane;
    flip_copy <= copy;
    flip_column <= column;
    flip_bank <= bank;
    flip_row <= row;
    flip_mask <= mask;

    if (finish) begin
      if (failed) begin
        $display("TEST FAILED");
        $error("tb_top: the harness reported a failure");
      end else begin
        $display("TEST PASSED");
      end
      $finish;
    end
  end

  // Fault injection on the falling edge, away from the RAM models' writes.
  // The mask is cut or zero-extended to each RAM's stored width, which is
  // safe because the harness sets data bits only.
  // A netlist has no RAM wrappers to reach, so its runs inject no faults
`ifndef AR_GATE_NETLIST
  // verilator lint_off WIDTH
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_flip
    always @(negedge clk) begin
      if (flip_valid && flip_lane == lane) begin
        case (flip_ram)
          FlipVrfBind:
          u_dut.g_lane[lane].u_table_mem.u_vrf_bind.u_ram.u_ram.flip(flip_row, flip_mask);
          FlipRoot4: u_dut.g_lane[lane].u_table_mem.u_root4.u_ram.u_ram.flip(flip_row, flip_mask);
          FlipRoot6: u_dut.g_lane[lane].u_table_mem.u_root6.u_ram.u_ram.flip(flip_row, flip_mask);
          FlipPath:
          u_dut.g_lane[lane].u_table_mem.u_fib.u_path.u_ram.u_ram.flip(flip_row, flip_mask);
          FlipGroup:
          u_dut.g_lane[lane].u_table_mem.u_fib.u_group.u_ram.u_ram.flip(flip_row, flip_mask);
          FlipAdj: u_dut.g_lane[lane].u_table_mem.u_fib.u_adj.u_ram.u_ram.flip(flip_row, flip_mask);
          FlipRpfRoot4:
          u_dut.g_lane[lane].u_table_mem.u_rpf.u_root4.u_ram.u_ram.flip(flip_row, flip_mask);
          FlipRpfRoot6:
          u_dut.g_lane[lane].u_table_mem.u_rpf.u_root6.u_ram.u_ram.flip(flip_row, flip_mask);
          FlipRpfMap: u_dut.g_lane[lane].u_table_mem.u_rpf.u_map.u_ram.u_ram.flip(flip_row, flip_mask);
          FlipRpfSet: u_dut.g_lane[lane].u_table_mem.u_rpf.u_set.u_ram.u_ram.flip(flip_row, flip_mask);
          // The hit counters' RAM wrapper holds its words in mem
          FlipAclCount: u_dut.g_lane[lane].u_acl_count.u_ram.mem[flip_row] ^= flip_mask;
          default: ;
        endcase
      end
    end

    for (genvar copy = 0; copy < MEMBER_COPIES; copy++) begin : g_member
      always @(negedge clk) begin
        if (flip_valid && flip_lane == lane && flip_ram == FlipMember && flip_copy == copy) begin
          u_dut.g_lane[lane].u_table_mem.u_fib.u_member.g_copy[copy].u_table.u_ram.u_ram.flip(
              flip_row, flip_mask);
        end
      end
    end

    for (genvar copy = 0; copy < PAIR_COPIES; copy++) begin : g_pair
      always @(negedge clk) begin
        if (flip_valid && flip_lane == lane && flip_ram == FlipPair && flip_copy == copy) begin
          u_dut.g_lane[lane].u_table_mem.u_fib.u_pair.g_copy[copy].u_table.u_ram.u_ram.flip(
              flip_row, flip_mask);
        end
      end
    end

    for (genvar copy = 0; copy < ACL_RULE_COPIES; copy++) begin : g_rule
      always @(negedge clk) begin
        if (flip_valid && flip_lane == lane && flip_ram == FlipAclRule && flip_copy == copy) begin
          u_dut.g_lane[lane].u_table_mem.u_rule.g_copy[copy].u_table.u_ram.u_ram.flip(flip_row,
                                                                                      flip_mask);
        end
      end
    end

    // The column field names the exact-match table
    for (genvar table_index = 0; table_index < NUM_EM_TABLES; table_index++) begin : g_em
      always @(negedge clk) begin
        if (flip_valid && flip_lane == lane && flip_ram == FlipExact && flip_column == table_index)
        begin
          u_dut.g_lane[lane].u_table_mem.u_em.g_copy[table_index].u_table.u_ram.u_ram.flip(
              flip_row, flip_mask);
        end
      end
    end

    for (genvar column = 0; column < NUM_COLS; column++) begin : g_col
      for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
        always @(negedge clk) begin
          if (flip_valid && flip_lane == lane && flip_ram == FlipBank && flip_column == column &&
              flip_bank == bank) begin
            u_dut.g_lane[lane].u_table_mem.g_col[column].u_column.g_bank[bank].u_bank.u_ram.flip(
                flip_row, flip_mask);
          end
        end
      end
    end
  end
  // verilator lint_on WIDTH
`endif
endmodule
