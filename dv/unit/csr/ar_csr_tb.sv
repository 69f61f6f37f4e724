// Unit testbench of the register block with stand-ins for the status sources
module ar_csr_tb;
  import ar_pkg::*;

  localparam int unsigned MAX_CYCLES = 1_500_000;
  localparam int unsigned MIN_CHECKS = 3_000;

  // Counters of a lane: block A first, then block B
  localparam int unsigned A_COUNTERS = 5;
  localparam int unsigned B_COUNTERS = 14;
  localparam int unsigned NUM_COUNTERS = A_COUNTERS + B_COUNTERS;
  localparam int unsigned SHARED_COUNTERS = 3;
  localparam int unsigned CPU_RECEIVE = 5;
  localparam int unsigned CPU_ACL = 6;
  localparam int unsigned CPU_BOTH_DOWN = 7;
  localparam int unsigned CPU_DEFAULT = 8;
  localparam int unsigned CPU_OTHER = 9;
  localparam int unsigned LANE_SBE = 10;
  localparam int unsigned LANE_DBE = 11;
  localparam int unsigned RPF_CHECKED = 17;
  localparam int unsigned RPF_FAILED = 18;

  // Single-bit event sources of a lane, in this order
  localparam int unsigned SRC_KEY = 0;
  localparam int unsigned SRC_RESULT = 1;
  localparam int unsigned SRC_WAVE = 2;
  localparam int unsigned SRC_DEFAULT = 3;
  localparam int unsigned SRC_ERROR = 4;
  localparam int unsigned SRC_EM = 5;
  localparam int unsigned SRC_STASH = 6;
  localparam int unsigned SRC_ACL = 7;
  localparam int unsigned SRC_FAILOVER = 8;
  localparam int unsigned SRC_SCRUB = 9;
  localparam int unsigned NUM_SOURCES = 10;
  localparam int unsigned LIVE_WORDS = 128;

  // Register map, from the register table of the interface specification
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] VERSION = 12'h004;
  localparam logic [11:0] CTRL = 12'h008;
  localparam logic [11:0] STATUS = 12'h00C;
  localparam logic [11:0] IRQ_STATUS = 12'h010;
  localparam logic [11:0] IRQ_ENABLE = 12'h014;
  localparam logic [11:0] COMP_COUNT = 12'h020;
  localparam logic [11:0] COMP_LO = 12'h024;
  localparam logic [11:0] COMP_HI = 12'h028;
  localparam logic [11:0] UPD_ERR_COUNT = 12'h030;
  localparam logic [11:0] UPD_ERR_CODE = 12'h034;
  localparam logic [11:0] UPD_ERR_HDR_LO = 12'h038;
  localparam logic [11:0] UPD_ERR_HDR_HI = 12'h03C;
  localparam logic [11:0] ECC_SBE_COUNT = 12'h040;
  localparam logic [11:0] ECC_DBE_COUNT = 12'h044;
  localparam logic [11:0] ECC_LOG = 12'h048;
  localparam logic [11:0] ECC_LOST = 12'h04C;
  localparam logic [11:0] KICK_BOUND = 12'h050;
  localparam logic [11:0] SCRUB_INTERVAL = 12'h054;
  localparam logic [11:0] STASH_USED = 12'h058;
  localparam logic [11:0] IND_CTRL = 12'h060;
  localparam logic [11:0] IND_STATUS = 12'h064;
  localparam logic [11:0] IND_DATA = 12'h080;
  localparam logic [11:0] FO_COUNT = 12'h0C0;
  localparam logic [11:0] FO_OVERFLOW = 12'h0C4;
  localparam logic [11:0] FO_LO = 12'h0C8;
  localparam logic [11:0] FO_HI = 12'h0CC;
  localparam logic [11:0] LANE_COUNTERS = 12'h100;
  localparam logic [11:0] LANE_COUNTERS_B = 12'h200;
  localparam logic [11:0] SHARED = 12'h300;
  localparam logic [11:0] LIVE_WORD = 12'h400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic awvalid = 1'b0;
  logic awready;
  logic [11:0] awaddr = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic bvalid;
  logic bready = 1'b0;
  logic [1:0] bresp;
  logic arvalid = 1'b0;
  logic arready;
  logic [11:0] araddr = '0;
  logic rvalid;
  logic rready = 1'b0;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic irq;

  ar_stat_if stat_bus ();
  ar_fo_if fo_bus ();
  ar_rdret_if rdret_bus[NUM_LANES] ();

  ar_csr u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr (awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_bresp  (bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr (araddr),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .irq           (irq),
      .stat          (stat_bus),
      .fo            (fo_bus),
      .rdret         (rdret_bus)
  );

  // Twin with a 3-bit low half, so the carry between the counter halves is
  // taken many times. Its outputs must match those of the full-width DUT.
  localparam int unsigned NARROW_LOW_W = 3;

  logic narrow_awready;
  logic narrow_wready;
  logic narrow_bvalid;
  logic [1:0] narrow_bresp;
  logic narrow_arready;
  logic narrow_rvalid;
  logic [31:0] narrow_rdata;
  logic [1:0] narrow_rresp;
  logic narrow_irq;

  ar_stat_if narrow_stat ();
  ar_fo_if narrow_fo ();
  ar_rdret_if narrow_rdret[NUM_LANES] ();

  ar_csr #(
      .COUNTER_LOW_W(NARROW_LOW_W)
  ) u_narrow (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(narrow_awready),
      .s_axil_awaddr (awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (narrow_wready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_bvalid (narrow_bvalid),
      .s_axil_bready (bready),
      .s_axil_bresp  (narrow_bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(narrow_arready),
      .s_axil_araddr (araddr),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (narrow_rvalid),
      .s_axil_rready (rready),
      .s_axil_rdata  (narrow_rdata),
      .s_axil_rresp  (narrow_rresp),
      .irq           (narrow_irq),
      .stat          (narrow_stat),
      .fo            (narrow_fo),
      .rdret         (narrow_rdret)
  );

  always #1 clk = ~clk;

  // Random numbers
  logic [63:0] rng_state;

  function automatic logic [31:0] draw();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int unsigned draw_range(int unsigned low, int unsigned high);
    return low + (draw() % (high - low + 1));
  endfunction

  // Stand-ins for the status sources
  logic init_done = 1'b0;
  logic [63:0] comp_queue[$];
  logic upd_error = 1'b0;
  logic [3:0] upd_error_code = '0;
  logic [63:0] upd_error_hdr = '0;
  logic [NUM_LANES-1:0][ECC_COUNT_W-1:0] ecc_sbe = '0;
  logic [NUM_LANES-1:0][ECC_COUNT_W-1:0] ecc_dbe = '0;
  logic [NUM_LANES-1:0][TABLE_W-1:0] ecc_table = '0;
  logic [NUM_LANES-1:0][ADDR_W-1:0] ecc_addr = '0;
  logic [NUM_LANES-1:0][NUM_SOURCES-1:0] sources = '0;
  status_e result_status[NUM_LANES] = '{default: STATUS_FORWARD};
  reason_e result_reason[NUM_LANES] = '{default: RSN_NONE};
  rpf_verdict_e rpf_verdict[NUM_LANES] = '{default: VERDICT_NONE};
  logic [SHARED_COUNTERS-1:0] shared_events = '0;
  logic [STASH_INDEX_W:0] stash_used = '0;
  logic [63:0] fo_queue[$];
  logic [15:0] fo_overflow = '0;
  logic [31:0] live_map[LIVE_WORDS];
  logic fo_valid = 1'b0;
  fo_entry_t fo_head = '0;
  logic [6:0] fo_count = '0;
  logic ind_ready = 1'b0;
  logic [NUM_LANES-1:0] ret_valid = '0;
  rdret_t ret_data[NUM_LANES];
  logic push_on_pop = 1'b0;
  logic [63:0] push_on_pop_record;

  logic comp_valid = 1'b0;
  logic [63:0] comp_head = '0;
  logic [4:0] comp_count = '0;

  assign stat_bus.comp_valid = comp_valid;
  assign stat_bus.comp = completion_t'(comp_head);
  assign stat_bus.comp_count = comp_count;
  assign stat_bus.upd_error = upd_error;
  assign stat_bus.upd_error_code = upd_error_code;
  assign stat_bus.upd_error_hdr = msg_hdr_t'(upd_error_hdr);
  assign stat_bus.ecc_sbe = ecc_sbe;
  assign stat_bus.ecc_dbe = ecc_dbe;
  assign stat_bus.ecc_table = ecc_table;
  assign stat_bus.ecc_addr = ecc_addr;
  assign stat_bus.init_done = init_done;
  assign stat_bus.ind_ready = ind_ready;
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assign stat_bus.key_accepted[lane] = sources[lane][SRC_KEY];
    assign stat_bus.result_sent[lane] = sources[lane][SRC_RESULT];
    assign stat_bus.wave_slot[lane] = sources[lane][SRC_WAVE];
    assign stat_bus.default_answer[lane] = sources[lane][SRC_DEFAULT];
    assign stat_bus.error_punt[lane] = sources[lane][SRC_ERROR];
    assign stat_bus.em_hit[lane] = sources[lane][SRC_EM];
    assign stat_bus.stash_hit[lane] = sources[lane][SRC_STASH];
    assign stat_bus.acl_hit[lane] = sources[lane][SRC_ACL];
    assign stat_bus.failover[lane] = sources[lane][SRC_FAILOVER];
    assign stat_bus.scrub_pass[lane] = sources[lane][SRC_SCRUB];
    assign stat_bus.result_status[lane] = result_status[lane];
    assign stat_bus.result_reason[lane] = result_reason[lane];
    assign stat_bus.rpf_checked[lane] = rpf_verdict[lane] != VERDICT_NONE;
    assign stat_bus.rpf_failed[lane] = rpf_verdict[lane] == VERDICT_FAIL;
    assign rdret_bus[lane].valid = ret_valid[lane];
    assign rdret_bus[lane].ret = ret_data[lane];
  end
  assign stat_bus.em_insert_ok = shared_events[0];
  assign stat_bus.em_insert_fail = shared_events[1];
  assign stat_bus.em_delete = shared_events[2];
  assign stat_bus.stash_used = stash_used;
  assign fo_bus.valid = fo_valid;
  assign fo_bus.entry = fo_head;
  assign fo_bus.count = fo_count;
  assign fo_bus.overflow = fo_overflow;
  assign fo_bus.live_word = live_map[fo_bus.live_word_index];

  // Same inputs for the twin
  assign narrow_stat.comp_valid = comp_valid;
  assign narrow_stat.comp = completion_t'(comp_head);
  assign narrow_stat.comp_count = comp_count;
  assign narrow_stat.upd_error = upd_error;
  assign narrow_stat.upd_error_code = upd_error_code;
  assign narrow_stat.upd_error_hdr = msg_hdr_t'(upd_error_hdr);
  assign narrow_stat.ecc_sbe = ecc_sbe;
  assign narrow_stat.ecc_dbe = ecc_dbe;
  assign narrow_stat.ecc_table = ecc_table;
  assign narrow_stat.ecc_addr = ecc_addr;
  assign narrow_stat.init_done = init_done;
  assign narrow_stat.ind_ready = ind_ready;
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_narrow_lane
    assign narrow_stat.key_accepted[lane] = sources[lane][SRC_KEY];
    assign narrow_stat.result_sent[lane] = sources[lane][SRC_RESULT];
    assign narrow_stat.wave_slot[lane] = sources[lane][SRC_WAVE];
    assign narrow_stat.default_answer[lane] = sources[lane][SRC_DEFAULT];
    assign narrow_stat.error_punt[lane] = sources[lane][SRC_ERROR];
    assign narrow_stat.em_hit[lane] = sources[lane][SRC_EM];
    assign narrow_stat.stash_hit[lane] = sources[lane][SRC_STASH];
    assign narrow_stat.acl_hit[lane] = sources[lane][SRC_ACL];
    assign narrow_stat.failover[lane] = sources[lane][SRC_FAILOVER];
    assign narrow_stat.scrub_pass[lane] = sources[lane][SRC_SCRUB];
    assign narrow_stat.result_status[lane] = result_status[lane];
    assign narrow_stat.result_reason[lane] = result_reason[lane];
    assign narrow_stat.rpf_checked[lane] = rpf_verdict[lane] != VERDICT_NONE;
    assign narrow_stat.rpf_failed[lane] = rpf_verdict[lane] == VERDICT_FAIL;
    assign narrow_rdret[lane].valid = ret_valid[lane];
    assign narrow_rdret[lane].ret = ret_data[lane];
  end
  assign narrow_stat.em_insert_ok = shared_events[0];
  assign narrow_stat.em_insert_fail = shared_events[1];
  assign narrow_stat.em_delete = shared_events[2];
  assign narrow_stat.stash_used = stash_used;
  assign narrow_fo.valid = fo_valid;
  assign narrow_fo.entry = fo_head;
  assign narrow_fo.count = fo_count;
  assign narrow_fo.overflow = fo_overflow;
  assign narrow_fo.live_word = live_map[narrow_fo.live_word_index];

  // Register model
  int unsigned errors;
  int unsigned checks;
  int unsigned cycle;
  int unsigned pops_seen;
  int unsigned requests_seen;
  int unsigned fo_pops_seen;
  int unsigned fo_clears_seen;
  int unsigned live_reads;
  logic [6:0] model_irq_status;
  logic [6:0] model_irq_enable;
  logic [7:0] model_kick;
  logic [15:0] model_scrub;
  logic [31:0] model_upd_count;
  logic [3:0] model_upd_code;
  logic [63:0] model_upd_hdr;
  logic [31:0] model_sbe;
  logic [31:0] model_dbe;
  logic [31:0] model_log;
  logic [15:0] model_lost;
  logic [31:0] model_ind_ctrl;
  logic [2:0] model_ind_status;
  logic [NODE_W-1:0] model_ind_data;
  logic [47:0] model_count[NUM_LANES][NUM_COUNTERS];
  logic [47:0] model_snapshot[NUM_LANES][NUM_COUNTERS];
  logic [47:0] model_shared[SHARED_COUNTERS];
  logic [47:0] model_shared_snapshot[SHARED_COUNTERS];
  logic model_busy;
  logic [31:0] request_seen;

  task automatic fail(input string message);
    errors++;
    if (errors == 1) $display("TEST FAILED");
    if (errors <= 20) $error("cycle %0d: %s", cycle, message);
  endtask

  task automatic model_reset();
    model_irq_status = '0;
    model_irq_enable = '0;
    model_kick = 8'd10;
    model_scrub = 16'd256;
    model_upd_count = '0;
    model_upd_code = '0;
    model_upd_hdr = '0;
    model_sbe = '0;
    model_dbe = '0;
    model_log = '0;
    model_lost = '0;
    model_ind_ctrl = '0;
    model_ind_status = '0;
    model_ind_data = '0;
    model_busy = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        model_count[lane][index] = '0;
        model_snapshot[lane][index] = '0;
      end
    end
    for (int index = 0; index < SHARED_COUNTERS; index++) begin
      model_shared[index] = '0;
      model_shared_snapshot[index] = '0;
    end
  endtask

  function automatic logic [11:0] counter_address(input int lane, input int index);
    if (index < A_COUNTERS) return LANE_COUNTERS + 12'(64 * lane + 8 * index);
    return LANE_COUNTERS_B + 12'(128 * lane + 8 * (index - A_COUNTERS));
  endfunction

  // The lane counter whose low or high word sits at a register word. The candidate comes from
  // the block and offset, and the forward map above must give the word back. A loop over every
  // counter here, inlined at each read, took Verilator's front end past 6 GB.
  function automatic logic counter_word(input logic [11:0] word, output int lane,
                                        output int index);
    int unsigned offset;
    lane  = 0;
    index = 0;
    if (word >= LANE_COUNTERS && word < LANE_COUNTERS + 12'(64 * NUM_LANES)) begin
      offset = 32'(word - LANE_COUNTERS);
      lane   = int'(offset / 64);
      index  = int'((offset % 64) / 8);
      if (index >= A_COUNTERS) return 1'b0;
    end else if (word >= LANE_COUNTERS_B && word < LANE_COUNTERS_B + 12'(128 * NUM_LANES)) begin
      offset = 32'(word - LANE_COUNTERS_B);
      lane   = int'(offset / 128);
      index  = A_COUNTERS + int'((offset % 128) / 8);
      if (index >= NUM_COUNTERS) return 1'b0;
    end else begin
      return 1'b0;
    end
    return word == counter_address(lane, index) || word == counter_address(lane, index) + 12'd4;
  endfunction

  function automatic logic [31:0] expected_read(input logic [11:0] addr);
    logic [11:0] word;
    int counter_lane;
    int counter_index;
    word = {addr[11:2], 2'b00};
    case (word)
      ID: return 32'h4152_4642;
      VERSION: return 32'h0001_0100;
      STATUS: return {28'b0, fo_queue.size() != 0, model_busy, comp_queue.size() != 0, init_done};
      IRQ_STATUS: return 32'(model_irq_status);
      IRQ_ENABLE: return 32'(model_irq_enable);
      COMP_COUNT: return 32'(comp_queue.size());
      COMP_LO: return comp_queue.size() != 0 ? comp_queue[0][31:0] : 32'd0;
      COMP_HI: return comp_queue.size() != 0 ? comp_queue[0][63:32] : 32'd0;
      UPD_ERR_COUNT: return model_upd_count;
      UPD_ERR_CODE: return 32'(model_upd_code);
      UPD_ERR_HDR_LO: return model_upd_hdr[31:0];
      UPD_ERR_HDR_HI: return model_upd_hdr[63:32];
      ECC_SBE_COUNT: return model_sbe;
      ECC_DBE_COUNT: return model_dbe;
      ECC_LOG: return model_log;
      ECC_LOST: return 32'(model_lost);
      KICK_BOUND: return 32'(model_kick);
      SCRUB_INTERVAL: return 32'(model_scrub);
      STASH_USED: return 32'(stash_used);
      FO_COUNT: return 32'(fo_queue.size());
      FO_OVERFLOW: return 32'(fo_overflow);
      FO_LO: return fo_queue.size() != 0 ? {1'b1, 18'b0, fo_queue[0][12:0]} : 32'd0;
      FO_HI: return fo_queue.size() != 0 ? fo_queue[0][44:13] : 32'd0;
      IND_CTRL: return {model_busy, model_ind_ctrl[30:0]};
      IND_STATUS: return 32'(model_ind_status);
      default: begin
        if (word >= IND_DATA && word < IND_DATA + 12'h040) begin
          return model_ind_data[32*((word-IND_DATA)>>2)+:32];
        end
        if (word >= LIVE_WORD && word < LIVE_WORD + 12'(4 * LIVE_WORDS)) begin
          return live_map[(word-LIVE_WORD)>>2];
        end
        if (counter_word(word, counter_lane, counter_index)) begin
          if (word == counter_address(counter_lane, counter_index)) begin
            return model_snapshot[counter_lane][counter_index][31:0];
          end
          return 32'(model_snapshot[counter_lane][counter_index][47:32]);
        end
        for (int index = 0; index < SHARED_COUNTERS; index++) begin
          if (word == SHARED + 12'(8 * index)) return model_shared_snapshot[index][31:0];
          if (word == SHARED + 12'(8 * index + 4)) return 32'(model_shared_snapshot[index][47:32]);
        end
        return 32'd0;
      end
    endcase
  endfunction

  // Gives up after 200 cycles of one wait
  int unsigned stall_cycles;
  function automatic bit cycle_count_stall(input int unsigned progress);
    static int unsigned last_progress;
    if (progress != last_progress) begin
      last_progress = progress;
      stall_cycles  = 0;
    end
    stall_cycles++;
    return stall_cycles > 200;
  endfunction

  // AXI4-Lite master, transfers are sampled before the edge
  int unsigned order_counts[3];

  task automatic axi_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb);
    int unsigned order;
    logic aw_done;
    logic w_done;
    order = draw_range(0, 2);
    order_counts[order]++;
    aw_done = 1'b0;
    w_done  = 1'b0;
    if (order != 1) begin
      awvalid <= 1'b1;
      awaddr  <= addr;
    end
    if (order != 0) begin
      wvalid <= 1'b1;
      wdata  <= data;
      wstrb  <= strb;
    end
    while (!aw_done || !w_done) begin
      @(posedge clk);
      if (awvalid && awready) begin
        aw_done = 1'b1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        w_done = 1'b1;
        wvalid <= 1'b0;
      end
      if (order == 0 && aw_done && !w_done && !wvalid) begin
        repeat (draw_range(0, 3)) @(posedge clk);
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= strb;
      end
      if (order == 1 && w_done && !aw_done && !awvalid) begin
        repeat (draw_range(0, 3)) @(posedge clk);
        awvalid <= 1'b1;
        awaddr  <= addr;
      end
    end
    repeat (draw_range(0, 3)) @(posedge clk);
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid);
    checks++;
    if (bresp !== 2'b00) fail("write response not OKAY");
    bready <= 1'b0;
  endtask

  task automatic axi_read(input logic [11:0] addr, output logic [31:0] data);
    arvalid <= 1'b1;
    araddr  <= addr;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    repeat (draw_range(0, 3)) @(posedge clk);
    rready <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    checks++;
    if (rresp !== 2'b00) fail("read response not OKAY");
    rready <= 1'b0;
  endtask

  task automatic check_read(input logic [11:0] addr);
    logic [31:0] value;
    logic [31:0] expected;
    expected = expected_read(addr);
    axi_read(addr, value);
    checks++;
    if (value !== expected) begin
      fail($sformatf("read 0x%03h gave 0x%08h, expected 0x%08h", addr, value, expected));
    end
  endtask

  task automatic check_all();
    for (int addr = 0; addr < 12'h600; addr += 4) check_read(12'(addr));
  endtask

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Model of one register write
  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb);
    logic [31:0] bits;
    logic [31:0] mask;
    mask = strobe_mask(strb);
    bits = data & mask;
    axi_write(addr, data, strb);
    case ({
      addr[11:2], 2'b00
    })
      CTRL: begin
        if (bits[0]) begin
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            for (int index = 0; index < NUM_COUNTERS; index++) begin
              model_snapshot[lane][index] = model_count[lane][index];
            end
          end
          for (int index = 0; index < SHARED_COUNTERS; index++) begin
            model_shared_snapshot[index] = model_shared[index];
          end
        end
        if (bits[1]) begin
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            for (int index = 0; index < NUM_COUNTERS; index++) model_count[lane][index] = '0;
          end
          for (int index = 0; index < SHARED_COUNTERS; index++) model_shared[index] = '0;
          model_upd_count = '0;
          model_sbe = '0;
          model_dbe = '0;
        end
      end
      IRQ_STATUS: begin
        model_irq_status &= ~bits[6:0];
        if (fo_queue.size() != 0) model_irq_status[4] = 1'b1;
      end
      IRQ_ENABLE: model_irq_enable = (model_irq_enable & ~mask[6:0]) | bits[6:0];
      FO_OVERFLOW: begin
        if (bits[31]) begin
          fo_queue.delete();
          fo_overflow = '0;
        end
      end
      ECC_LOG: begin
        if (bits[31]) begin
          model_log  = '0;
          model_lost = '0;
        end
      end
      KICK_BOUND: model_kick = (model_kick & ~mask[7:0]) | bits[7:0];
      SCRUB_INTERVAL: model_scrub = (model_scrub & ~mask[15:0]) | bits[15:0];
      IND_CTRL: begin
        if (bits[31] && !model_busy) begin
          model_ind_ctrl = ((model_ind_ctrl & ~mask) | bits) & 32'h7F0F_FFFF;
          model_busy = 1'b1;
          model_ind_status = '0;
        end
      end
      default: ;
    endcase
    // Let the write settle before the model is compared again
    repeat (3) @(posedge clk);
  endtask

  // Event sources
  // Reasons drawn for results, weighted towards the four counted CPU reasons
  function automatic reason_e draw_reason();
    case (draw_range(
        0, 5
    ))
      0: return RSN_RECEIVE;
      1: return RSN_ACL_CPU;
      2: return RSN_BOTH_DOWN;
      3: return RSN_DEFAULT;
      default: return reason_e'(draw_range(0, 11));
    endcase
  endfunction

  task automatic drive_events();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int index = 0; index < NUM_SOURCES; index++) begin
        sources[lane][index] <= draw_range(0, 2) == 0;
      end
      result_status[lane] <= status_e'(draw_range(0, 3));
      result_reason[lane] <= draw_reason();
      rpf_verdict[lane]   <= rpf_verdict_e'(draw_range(0, 3));
    end
    for (int index = 0; index < SHARED_COUNTERS; index++) begin
      shared_events[index] <= draw_range(0, 3) == 0;
    end
  endtask

  task automatic quiet_events();
    sources <= '0;
    shared_events <= '0;
    rpf_verdict <= '{default: VERDICT_NONE};
  endtask

  task automatic count_burst(input int unsigned cycles);
    repeat (cycles) begin
      @(posedge clk);
      drive_events();
    end
    @(posedge clk);
    quiet_events();
    stash_used <= (STASH_INDEX_W + 1)'(draw_range(0, STASH_DEPTH));
    repeat (3) @(posedge clk);
  endtask

  // Counter model, decoding each lane's sources by the counter table
  function automatic logic [NUM_COUNTERS-1:0] lane_counts(input int lane);
    logic [NUM_COUNTERS-1:0] counts;
    logic cpu;
    counts = '0;
    counts[0] = sources[lane][SRC_KEY];
    counts[1] = sources[lane][SRC_RESULT];
    counts[2] = sources[lane][SRC_WAVE];
    counts[3] = sources[lane][SRC_DEFAULT];
    counts[4] = sources[lane][SRC_ERROR];
    cpu = sources[lane][SRC_RESULT] && result_status[lane] == STATUS_CPU;
    if (cpu) begin
      case (result_reason[lane])
        RSN_RECEIVE: counts[CPU_RECEIVE] = 1'b1;
        RSN_ACL_CPU: counts[CPU_ACL] = 1'b1;
        RSN_BOTH_DOWN: counts[CPU_BOTH_DOWN] = 1'b1;
        RSN_DEFAULT: counts[CPU_DEFAULT] = 1'b1;
        default: counts[CPU_OTHER] = 1'b1;
      endcase
    end
    // The table error counters step by a number, added beside the others
    counts[LANE_SBE] = 1'b0;
    counts[LANE_DBE] = 1'b0;
    counts[12] = sources[lane][SRC_EM];
    counts[13] = sources[lane][SRC_STASH];
    counts[14] = sources[lane][SRC_ACL];
    counts[15] = sources[lane][SRC_FAILOVER];
    counts[16] = sources[lane][SRC_SCRUB];
    counts[RPF_CHECKED] = rpf_verdict[lane] inside {VERDICT_PASS, VERDICT_FAIL, VERDICT_ERROR};
    counts[RPF_FAILED] = rpf_verdict[lane] == VERDICT_FAIL;
    return counts;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        logic [NUM_COUNTERS-1:0] counts;
        counts = lane_counts(lane);
        for (int index = 0; index < NUM_COUNTERS; index++) begin
          if (counts[index]) model_count[lane][index]++;
        end
        model_count[lane][LANE_SBE] += 48'(ecc_sbe[lane]);
        model_count[lane][LANE_DBE] += 48'(ecc_dbe[lane]);
      end
      for (int index = 0; index < SHARED_COUNTERS; index++) begin
        if (shared_events[index]) model_shared[index]++;
      end
      if (shared_events[1]) model_irq_status[6] = 1'b1;
      if (fo_valid) model_irq_status[4] = 1'b1;
    end
  end

  task automatic error_event(input logic [3:0] code, input logic [63:0] hdr);
    @(posedge clk);
    upd_error <= 1'b1;
    upd_error_code <= code;
    upd_error_hdr <= hdr;
    @(posedge clk);
    upd_error <= 1'b0;
    model_upd_count++;
    model_upd_code = code;
    model_upd_hdr = hdr;
    model_irq_status[1] = 1'b1;
    repeat (3) @(posedge clk);
  endtask

  function automatic logic [31:0] saturating_sum(input logic [31:0] value, input int unsigned step);
    longint unsigned sum;
    sum = longint'(value) + longint'(step);
    return (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(sum);
  endfunction

  // One cycle of table error reports, `sbe` and `dbe` errors per lane
  task automatic ecc_event(input int unsigned sbe[NUM_LANES], input int unsigned dbe[NUM_LANES]);
    int unsigned sbe_total;
    int unsigned dbe_total;
    int unsigned lost;
    @(posedge clk);
    sbe_total = 0;
    dbe_total = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      ecc_sbe[lane]   <= ECC_COUNT_W'(sbe[lane]);
      ecc_dbe[lane]   <= ECC_COUNT_W'(dbe[lane]);
      ecc_table[lane] <= TABLE_W'(draw_range(0, 30));
      ecc_addr[lane]  <= ADDR_W'(draw());
      sbe_total += sbe[lane];
      dbe_total += dbe[lane];
    end
    @(posedge clk);
    ecc_sbe <= '0;
    ecc_dbe <= '0;
    model_sbe = saturating_sum(model_sbe, sbe_total);
    model_dbe = saturating_sum(model_dbe, dbe_total);
    if (sbe_total != 0) model_irq_status[3] = 1'b1;
    if (dbe_total != 0) model_irq_status[2] = 1'b1;
    lost = dbe_total;
    if (dbe_total != 0 && !model_log[31]) begin
      for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
        if (dbe[lane] != 0) model_log = {1'b1, 1'(lane), ecc_table[lane], 5'b0, ecc_addr[lane]};
      end
      lost = dbe_total - 1;
    end
    model_lost = (32'(model_lost) + lost > 32'hFFFF) ? 16'hFFFF : 16'(32'(model_lost) + lost);
    repeat (3) @(posedge clk);
  endtask

  // Errors per lane and cycle at random, often none or one, sometimes up to the most a lane finds
  task automatic draw_errors(output int unsigned count[NUM_LANES]);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      case (draw_range(0, 3))
        0: count[lane] = 0;
        1: count[lane] = 1;
        2: count[lane] = draw_range(2, 5);
        default: count[lane] = draw_range(0, 39);
      endcase
    end
  endtask

  task automatic push_record(input logic [63:0] record);
    @(posedge clk);
    comp_queue.push_back(record);
    model_irq_status[0] = 1'b1;
    repeat (3) @(posedge clk);
  endtask

  // Completion FIFO stand-in: a pop removes the head at the edge, and the
  // outputs follow the queue through registers to avoid races with the DUT
  always @(posedge clk) begin
    if (rst_n && stat_bus.comp_pop) begin
      pops_seen++;
      if (comp_queue.size() == 0) begin
        fail("pop of an empty completion FIFO");
      end else begin
        void'(comp_queue.pop_front());
      end
      if (push_on_pop) begin
        comp_queue.push_back(push_on_pop_record);
        model_irq_status[0] = 1'b1;
        push_on_pop <= 1'b0;
      end
    end
    comp_valid <= comp_queue.size() != 0;
    comp_head  <= comp_queue.size() != 0 ? comp_queue[0] : 64'd0;
    comp_count <= 5'(comp_queue.size());
  end

  // Failover log stand-in, with a clear taking precedence over a pop
  always @(posedge clk) begin
    if (rst_n && fo_bus.clear) begin
      fo_clears_seen++;
      fo_queue.delete();
      fo_overflow = '0;
    end
    if (rst_n && fo_bus.pop && !fo_bus.clear) begin
      fo_pops_seen++;
      if (fo_queue.size() == 0) begin
        fail("pop of an empty failover log");
      end else begin
        void'(fo_queue.pop_front());
      end
    end
    fo_valid <= fo_queue.size() != 0;
    fo_head  <= fo_queue.size() != 0 ? fo_entry_t'(fo_queue[0][44:0]) : '0;
    fo_count <= 7'(fo_queue.size());
  end

  task automatic push_fo_entry();
    @(posedge clk);
    fo_queue.push_back({19'b0, draw(), 1'(draw()), 12'(draw())});
    model_irq_status[4] = 1'b1;
    repeat (3) @(posedge clk);
  endtask

  task automatic set_fo_overflow(input logic [15:0] value);
    @(posedge clk);
    if (value > fo_overflow) model_irq_status[5] = 1'b1;
    fo_overflow = value;
    repeat (3) @(posedge clk);
  endtask

  // Twin outputs, read data only while it is valid
  int unsigned narrow_checks;
  int unsigned narrow_wraps;
  int unsigned busy_snapshots;
  logic busy_done;

  always @(posedge clk) begin
    if (rst_n) begin
      narrow_checks++;
      if ({narrow_awready, narrow_wready, narrow_bvalid, narrow_bresp, narrow_arready,
           narrow_rvalid, narrow_rresp, narrow_irq} !== {awready, wready, bvalid, bresp, arready,
           rvalid, rresp, irq}) begin
        fail("AXI4-Lite outputs of the narrow twin differ");
      end
      // The read address register is not reset, so the map index is
      // compared only while a read holds it
      if (rvalid && narrow_fo.live_word_index !== fo_bus.live_word_index) begin
        fail("map word index of the narrow twin differs");
      end
      if (rvalid && narrow_rdata !== rdata) begin
        fail($sformatf("narrow twin read 0x%08h, the DUT 0x%08h", narrow_rdata, rdata));
      end
      if ({narrow_stat.comp_pop, narrow_stat.ind_valid, narrow_stat.ind_clear,
           narrow_stat.kick_bound, narrow_stat.scrub_interval, narrow_fo.pop, narrow_fo.clear} !==
          {stat_bus.comp_pop, stat_bus.ind_valid, stat_bus.ind_clear, stat_bus.kick_bound,
           stat_bus.scrub_interval, fo_bus.pop, fo_bus.clear}) begin
        fail("status outputs of the narrow twin differ");
      end
    end
  end

  // Carries out of the twin's low half, from the model counts
  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        logic [NUM_COUNTERS-1:0] counts;
        counts = lane_counts(lane);
        for (int index = 0; index < NUM_COUNTERS; index++) begin
          if (counts[index] && (&model_count[lane][index][NARROW_LOW_W-1:0])) narrow_wraps++;
        end
      end
    end
  end

  // Update engine stand-in for indirect reads
  logic [31:0] pending_request;
  logic request_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      ind_ready <= 1'b0;
      request_open <= 1'b0;
    end else begin
      ind_ready <= (draw() % 4) == 0;
      if (stat_bus.ind_valid && ind_ready) begin
        requests_seen++;
        if (request_open) fail("second indirect request while one is open");
        request_open <= 1'b1;
        request_seen <= {
          1'b1, stat_bus.ind_lane, stat_bus.ind_table, stat_bus.ind_clear, 4'b0, stat_bus.ind_addr
        };
      end
    end
  end

  task automatic return_read(input logic [NUM_LANES-1:0] lanes, input logic [RTAG_W-1:0] rtag,
                             input logic accept);
    logic [NODE_W-1:0] data;
    for (int word = 0; word < NODE_W / 32; word++) data[32*word+:32] = draw();
    @(posedge clk);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      ret_data[lane].rtag <= rtag;
      ret_data[lane].sbe  <= draw_range(0, 1) == 1;
      ret_data[lane].dbe  <= draw_range(0, 1) == 1;
      ret_data[lane].data <= data ^ NODE_W'(lane);
    end
    ret_valid <= lanes;
    @(posedge clk);
    ret_valid <= '0;
    if (accept) begin
      model_busy = 1'b0;
      request_open <= 1'b0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane == int'(model_ind_ctrl[30])) begin
          model_ind_data   = ret_data[lane].data;
          model_ind_status = {ret_data[lane].dbe, ret_data[lane].sbe, 1'b1};
        end
      end
    end
    repeat (3) @(posedge clk);
  endtask

  task automatic reset_block(input int unsigned cycles);
    rst_n <= 1'b0;
    init_done <= 1'b0;
    repeat (cycles) @(posedge clk);
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    bready  <= 1'b0;
    rready  <= 1'b0;
    comp_queue.delete();
    fo_queue.delete();
    fo_overflow = '0;
    sources <= '0;
    shared_events <= '0;
    rpf_verdict <= '{default: VERDICT_NONE};
    stash_used <= '0;
    model_reset();
    rst_n <= 1'b1;
  endtask

  logic [11:0] addr_list_read_only[] = '{
      ID,
      VERSION,
      STATUS,
      COMP_COUNT,
      COMP_LO,
      COMP_HI,
      UPD_ERR_COUNT,
      UPD_ERR_CODE,
      UPD_ERR_HDR_LO,
      UPD_ERR_HDR_HI,
      ECC_SBE_COUNT,
      ECC_DBE_COUNT,
      IND_STATUS,
      IND_DATA,
      LANE_COUNTERS,
      STASH_USED,
      FO_COUNT,
      FO_LO,
      LANE_COUNTERS_B,
      SHARED,
      LIVE_WORD
  };

  function automatic logic listed(input logic [11:0] addr);
    int counter_lane;
    int counter_index;
    if (addr < 12'h018 || addr == ECC_LOG || addr == ECC_LOST || addr == KICK_BOUND || addr == SCRUB_INTERVAL ||
        addr == IND_CTRL || (addr >= COMP_COUNT && addr <= COMP_HI) ||
        (addr >= UPD_ERR_COUNT && addr <= ECC_DBE_COUNT) || addr == IND_STATUS ||
        (addr >= IND_DATA && addr < IND_DATA + 12'h040)) begin
      return 1'b1;
    end
    if (addr == STASH_USED || (addr >= FO_COUNT && addr <= FO_HI)) return 1'b1;
    if (addr >= LIVE_WORD && addr < LIVE_WORD + 12'(4 * LIVE_WORDS)) return 1'b1;
    if (addr >= SHARED && addr < SHARED + 12'(8 * SHARED_COUNTERS)) return 1'b1;
    return counter_word(addr, counter_lane, counter_index);
  endfunction

  rpf_verdict_e verdict_order[4] = '{VERDICT_PASS, VERDICT_FAIL, VERDICT_ERROR, VERDICT_NONE};

  // Stimulus
  initial begin
    int unsigned seed;
    logic [31:0] value;
    logic [11:0] addr;
    int unsigned records;
    int unsigned sbe_draw[NUM_LANES];
    int unsigned dbe_draw[NUM_LANES];

    if ($value$plusargs("seed=%d", seed)) begin
      rng_state = {32'h1234_5678, seed} ^ 64'h5DEE_CE66_D1CE_4E5B;
    end else begin
      rng_state = {$urandom, $urandom} | 64'd1;
    end
    errors = 0;
    checks = 0;
    pops_seen = 0;
    requests_seen = 0;
    order_counts = '{0, 0, 0};
    request_seen = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) ret_data[lane] = '0;
    for (int word = 0; word < LIVE_WORDS; word++) live_map[word] = draw();
    fo_pops_seen = 0;
    fo_clears_seen = 0;
    live_reads = 0;
    model_reset();

    // Reset values, with an access in the first cycle after reset
    reset_block(4);
    arvalid <= 1'b1;
    araddr  <= ID;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    rready <= 1'b0;
    checks++;
    if (rdata !== 32'h4152_4642) fail("first read after reset");
    checks++;
    if (stat_bus.kick_bound !== 8'd10 || stat_bus.scrub_interval !== 16'd256) begin
      fail("control outputs not at their reset values");
    end
    check_all();
    init_done <= 1'b1;
    repeat (3) @(posedge clk);
    check_read(STATUS);

    // A second write offered while the first response is held back must wait
    // for that response and get one of its own
    begin
      int unsigned responses;
      awvalid <= 1'b1;
      awaddr  <= KICK_BOUND;
      wvalid  <= 1'b1;
      wdata   <= 32'h0000_0033;
      wstrb   <= 4'hF;
      fork
        begin
          do @(posedge clk); while (!(awvalid && awready));
          awvalid <= 1'b0;
        end
        begin
          do @(posedge clk); while (!(wvalid && wready));
          wvalid <= 1'b0;
        end
      join
      do @(posedge clk); while (!bvalid);
      awvalid <= 1'b1;
      awaddr  <= KICK_BOUND;
      wvalid  <= 1'b1;
      wdata   <= 32'h0000_0044;
      responses = 0;
      repeat (20) begin
        @(posedge clk);
        if (awvalid && awready) awvalid <= 1'b0;
        if (wvalid && wready) wvalid <= 1'b0;
        checks++;
        if (stat_bus.kick_bound !== 8'h33) fail("second write performed before the first response");
      end
      bready <= 1'b1;
      while (responses < 2) begin
        @(posedge clk);
        if (awvalid && awready) awvalid <= 1'b0;
        if (wvalid && wready) wvalid <= 1'b0;
        if (bvalid && bready) responses++;
        checks++;
        if (cycle_count_stall(responses)) break;
      end
      bready <= 1'b0;
      repeat (3) @(posedge clk);
      checks++;
      if (responses != 2) fail("two writes did not get two responses");
      checks++;
      if (stat_bus.kick_bound !== 8'h44) fail("second write lost");
      model_kick = 8'h44;
    end

    // Read-write registers with random strobes, then writes that must be ignored
    repeat (40) begin
      write_reg(IRQ_ENABLE, draw(), 4'(draw()));
      write_reg(KICK_BOUND, draw(), 4'(draw()));
      write_reg(SCRUB_INTERVAL, draw(), 4'(draw()));
      checks++;
      if (stat_bus.kick_bound !== model_kick || stat_bus.scrub_interval !== model_scrub) begin
        fail("control outputs differ from their registers");
      end
      check_read(IRQ_ENABLE);
      check_read(KICK_BOUND);
      check_read(SCRUB_INTERVAL);
    end
    foreach (addr_list_read_only[i]) write_reg(addr_list_read_only[i], draw(), 4'hF);
    repeat (60) begin
      do addr = 12'(draw_range(0, 12'hFFF)) & 12'hFFC; while (listed(addr));
      write_reg(addr, draw(), 4'hF);
      check_read(addr);
    end
    check_all();

    // Counters, snapshots and clear
    repeat (6) begin
      count_burst(draw_range(50, 400));
      write_reg(CTRL, 32'h1, 4'h1);
      count_burst(draw_range(10, 100));
      check_all();
      write_reg(CTRL, draw_range(0, 1) == 1 ? 32'h3 : 32'h2, 4'h1);
      count_burst(draw_range(10, 100));
      write_reg(CTRL, 32'h1, 4'h1);
      check_all();
    end

    // Reverse-path counters with one verdict per lane at a time, then a clear
    foreach (verdict_order[step]) begin
      repeat (draw_range(
          20, 200
      )) begin
        @(posedge clk);
        rpf_verdict[0] <= verdict_order[step];
        rpf_verdict[1] <= verdict_order[(step+1)%4];
      end
      @(posedge clk);
      quiet_events();
      repeat (3) @(posedge clk);
      write_reg(CTRL, 32'h1, 4'h1);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        check_read(counter_address(lane, RPF_CHECKED));
        check_read(counter_address(lane, RPF_CHECKED) + 12'd4);
        check_read(counter_address(lane, RPF_FAILED));
        check_read(counter_address(lane, RPF_FAILED) + 12'd4);
      end
    end
    write_reg(CTRL, 32'h3, 4'h1);
    write_reg(CTRL, 32'h1, 4'h1);
    check_all();

    // Snapshots and clears while events arrive, so some meet a carry that is
    // still on its way. Only the twin comparison checks the values here, and a
    // clear after the events brings the model back in step.
    repeat (4) begin
      busy_done = 1'b0;
      fork
        begin
          while (!busy_done) begin
            @(posedge clk);
            drive_events();
          end
          quiet_events();
        end
        begin
          repeat (8) begin
            write_reg(CTRL, draw_range(0, 3) == 0 ? 32'h3 : 32'h1, 4'h1);
            busy_snapshots++;
            for (int lane = 0; lane < NUM_LANES; lane++) begin
              for (int index = 0; index < NUM_COUNTERS; index++) begin
                axi_read(counter_address(lane, index), value);
                axi_read(counter_address(lane, index) + 12'd4, value);
              end
            end
          end
          busy_done = 1'b1;
        end
      join
      write_reg(CTRL, 32'h2, 4'h1);
      count_burst(draw_range(10, 100));
      write_reg(CTRL, 32'h1, 4'h1);
      check_all();
    end

    // Update errors, table errors and interrupts
    write_reg(IRQ_ENABLE, 32'h0, 4'hF);
    repeat (10) begin
      error_event(4'(draw_range(1, 8)), {draw(), draw()});
      draw_errors(sbe_draw);
      draw_errors(dbe_draw);
      ecc_event(sbe_draw, dbe_draw);
      check_read(IRQ_STATUS);
      check_read(ECC_LOG);
      check_read(ECC_LOST);
      if (draw_range(0, 2) == 0) write_reg(ECC_LOG, 32'h8000_0000, 4'h8);
      write_reg(ECC_LOG, 32'h7FFF_FFFF, 4'hF);
      check_read(ECC_LOG);
      check_read(UPD_ERR_COUNT);
      check_read(UPD_ERR_CODE);
      check_read(UPD_ERR_HDR_LO);
      check_read(UPD_ERR_HDR_HI);
      check_read(ECC_SBE_COUNT);
      check_read(ECC_DBE_COUNT);
      checks++;
      if (irq !== 1'b0) fail("irq with every source disabled");
      value = draw() & 32'h7F;
      write_reg(IRQ_ENABLE, value, 4'hF);
      checks++;
      if (irq !== |(model_irq_status & model_irq_enable))
        fail("irq differs from status and enable");
      write_reg(IRQ_STATUS, draw(), 4'(draw()));
      check_read(IRQ_STATUS);
      checks++;
      if (irq !== |(model_irq_status & model_irq_enable)) fail("irq after W1C");
      write_reg(IRQ_ENABLE, 32'h0, 4'hF);
    end

    // Both lanes in one cycle, then a clear of every counter
    write_reg(ECC_LOG, 32'h8000_0000, 4'hF);
    ecc_event('{1, 1}, '{1, 1});
    check_read(ECC_LOG);
    check_read(ECC_LOST);
    check_read(ECC_SBE_COUNT);
    check_read(ECC_DBE_COUNT);
    write_reg(CTRL, 32'h2, 4'h1);
    check_all();
    error_event(4'(draw_range(1, 8)), {draw(), draw()});
    draw_errors(sbe_draw);
    ecc_event(sbe_draw, '{2, 3});
    check_all();

    // Several uncorrectable errors of lane 1 alone, then the most both lanes can find in a
    // cycle until the lost count holds at its top
    write_reg(ECC_LOG, 32'h8000_0000, 4'h8);
    ecc_event('{0, 4}, '{0, 3});
    check_read(ECC_LOG);
    check_read(ECC_LOST);
    while (model_lost != 16'hFFFF) ecc_event('{39, 39}, '{39, 39});
    ecc_event('{0, 0}, '{1, 0});
    check_read(ECC_LOST);
    check_read(ECC_LOG);
    check_read(ECC_DBE_COUNT);
    check_all();
    write_reg(ECC_LOG, 32'h8000_0000, 4'h8);
    check_read(ECC_LOST);
    check_read(ECC_LOG);

    // Completion FIFO read path
    repeat (8) begin
      records = draw_range(0, 16);
      for (int i = 0; i < records; i++) push_record({draw(), draw()});
      check_read(COMP_COUNT);
      check_read(STATUS);
      check_read(IRQ_STATUS);
      for (int i = 0; i <= records; i++) begin
        write_reg(IRQ_STATUS, 32'h1, 4'h1);
        check_read(COMP_LO);
        if (i < records && draw_range(0, 3) == 0) begin
          push_on_pop <= 1'b1;
          push_on_pop_record <= {draw(), draw()};
          records++;
        end
        check_read(COMP_HI);
        repeat (3) @(posedge clk);
        check_read(COMP_COUNT);
        check_read(IRQ_STATUS);
      end
      push_on_pop <= 1'b0;
      check_read(STATUS);
    end

    // Indirect reads
    repeat (20) begin
      value = draw();
      write_reg(IND_CTRL, value | 32'h8000_0000, draw_range(0, 3) == 0 ? 4'(draw()) : 4'hF);
      if (model_busy) begin
        do @(posedge clk); while (!request_open);
        @(posedge clk);
        checks++;
        if (request_seen !== {1'b1, model_ind_ctrl[30:0]}) fail("indirect request fields");
        check_read(STATUS);
        check_read(IND_CTRL);
        write_reg(IND_CTRL, draw() | 32'h8000_0000, 4'hF);
        return_read(~(NUM_LANES'(1) << model_ind_ctrl[30]), '0, 1'b0);
        return_read(NUM_LANES'(1) << model_ind_ctrl[30], RTAG_W'(draw_range(1, 15)), 1'b0);
        check_read(IND_CTRL);
        return_read(draw_range(0, 1) == 1 ? '1 : NUM_LANES'(1) << model_ind_ctrl[30], '0, 1'b1);
      end
      check_read(IND_CTRL);
      check_read(IND_STATUS);
      for (int word = 0; word < NODE_W / 32; word++) check_read(IND_DATA + 12'(4 * word));
    end
    check_all();

    // Indirect reads of the reverse-path tables from both lanes
    for (int table_id = 27; table_id <= 30; table_id++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        value = {1'b1, 1'(lane), 5'(table_id), 5'b0, 20'(draw())};
        write_reg(IND_CTRL, value, 4'hF);
        do @(posedge clk); while (!request_open);
        @(posedge clk);
        checks++;
        if (request_seen !== value || stat_bus.ind_table !== table_e'(table_id)) begin
          fail($sformatf(
               "request for table %0d lane %0d went out as 0x%08h", table_id, lane, request_seen));
        end
        return_read(NUM_LANES'(1) << lane, '0, 1'b1);
        check_read(IND_CTRL);
        check_read(IND_STATUS);
        for (int word = 0; word < NODE_W / 32; word++) check_read(IND_DATA + 12'(4 * word));
      end
    end

    // Failover log window, its interrupts and clear
    write_reg(IRQ_STATUS, 32'h7F, 4'hF);
    check_read(IRQ_STATUS);
    repeat (8) begin
      records = draw_range(0, 12);
      for (int i = 0; i < records; i++) push_fo_entry();
      if (draw_range(0, 1) == 1) set_fo_overflow(16'(draw()));
      check_read(STATUS);
      check_read(FO_COUNT);
      check_read(FO_OVERFLOW);
      check_read(IRQ_STATUS);
      write_reg(IRQ_ENABLE, 32'h30, 4'h1);
      checks++;
      if (irq !== |(model_irq_status & model_irq_enable)) fail("irq from the failover log bits");
      for (int i = 0; i <= records; i++) begin
        write_reg(IRQ_STATUS, 32'h30, 4'h1);
        check_read(IRQ_STATUS);
        check_read(FO_LO);
        if (draw_range(0, 3) == 0) push_fo_entry();
        check_read(FO_HI);
        repeat (3) @(posedge clk);
        check_read(FO_COUNT);
      end
      write_reg(IRQ_STATUS, 32'h30, 4'h1);
      check_read(IRQ_STATUS);
      for (int i = 0; i < 3; i++) push_fo_entry();
      set_fo_overflow(fo_overflow + 16'd1);
      write_reg(FO_OVERFLOW, draw() & 32'h7FFF_FFFF, 4'hF);
      check_read(FO_COUNT);
      check_read(FO_OVERFLOW);
      write_reg(FO_OVERFLOW, 32'h8000_0000, draw_range(0, 1) == 1 ? 4'h8 : 4'h7);
      check_read(FO_COUNT);
      check_read(FO_OVERFLOW);
      check_read(FO_HI);
      write_reg(IRQ_STATUS, 32'h30, 4'h1);
      check_read(IRQ_STATUS);
      write_reg(IRQ_ENABLE, 32'h0, 4'hF);
    end

    // A read of FO_HI that meets a clear removes nothing else
    repeat (4) begin
      for (int i = 0; i < 3; i++) push_fo_entry();
      fork
        axi_read(FO_HI, value);
        write_reg(FO_OVERFLOW, 32'h8000_0000, 4'hF);
      join
      repeat (4) @(posedge clk);
      check_read(FO_COUNT);
      check_read(FO_LO);
    end

    // Liveness map words, with the map changed between passes
    repeat (3) begin
      for (int word = 0; word < LIVE_WORDS; word++) live_map[word] = draw();
      for (int word = 0; word < LIVE_WORDS; word++) begin
        check_read(LIVE_WORD + 12'(4 * word));
        live_reads++;
      end
    end

    // Insert failures and the stash level
    write_reg(IRQ_STATUS, 32'h7F, 4'hF);
    count_burst(draw_range(20, 60));
    check_read(IRQ_STATUS);
    check_read(STASH_USED);
    write_reg(CTRL, 32'h1, 4'h1);
    check_all();

    // Reset in the middle of a write, then everything back at its reset value
    awvalid <= 1'b1;
    awaddr  <= KICK_BOUND;
    repeat (4) @(posedge clk);
    reset_block(draw_range(1, 6));
    write_reg(KICK_BOUND, 32'h55, 4'hF);
    model_kick = 8'h55;
    check_all();

    finish_test();
  end

  task automatic finish_test();
    logic passed;
    passed = (errors == 0);
    if (checks < MIN_CHECKS) begin
      $error("only %0d checks", checks);
      passed = 1'b0;
    end
    if (pops_seen < 20 || requests_seen < 10 || order_counts[0] == 0 || order_counts[1] == 0 ||
        order_counts[2] == 0 || narrow_wraps < 1000 || busy_snapshots < 32 || fo_pops_seen < 20 ||
        fo_clears_seen < 4 || live_reads < 3 * LIVE_WORDS) begin
      $error("cases not exercised: %0d pops, %0d requests, write orders %0d %0d %0d, %0d carries",
             pops_seen, requests_seen, order_counts[0], order_counts[1], order_counts[2],
             narrow_wraps);
      $error("cases not exercised: %0d log pops, %0d log clears, %0d map reads", fo_pops_seen,
             fo_clears_seen, live_reads);
      passed = 1'b0;
    end
    $display("csr: %0d checks, %0d pops, %0d indirect reads, %0d twin cycles, %0d carries", checks,
             pops_seen, requests_seen, narrow_checks, narrow_wraps);
    $display("csr: %0d log pops, %0d log clears, %0d map reads", fo_pops_seen, fo_clears_seen,
             live_reads);
    if (passed) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) begin
      $error("watchdog: no end after %0d cycles", MAX_CYCLES);
      $display("TEST FAILED");
      $finish;
    end
  end

endmodule
