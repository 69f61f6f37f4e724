// Register block on AXI4-Lite: identification, status, interrupts, the
// completion and failover log windows, error logs, event counters with
// snapshots, the liveness map words and the indirect table read. Each channel
// takes one transaction at a time. A write completes one cycle after both its
// address and data are held, and a read answers two cycles after its address
// is held, because the wide counter and map selections are registered first.
module ar_csr
  import ar_pkg::*;
#(
    // Low half of each counter. The unit test narrows it to reach the carry.
    parameter int unsigned COUNTER_LOW_W = 24
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    // verilator lint_off UNUSEDSIGNAL
    // Registers are whole words, so the byte address bits and the protection
    // attributes are ignored.
    input  logic           [11:0] s_axil_awaddr,
    input  logic           [ 2:0] s_axil_awprot,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    input  logic           [31:0] s_axil_wdata,
    input  logic           [ 3:0] s_axil_wstrb,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    output logic           [ 1:0] s_axil_bresp,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    // verilator lint_off UNUSEDSIGNAL
    input  logic           [11:0] s_axil_araddr,
    input  logic           [ 2:0] s_axil_arprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic           [31:0] s_axil_rdata,
    output logic           [ 1:0] s_axil_rresp,
    output logic                  irq,
           ar_stat_if.csr         stat,
           ar_fo_if.csr           fo,
           ar_rdret_if.dst        rdret         [NUM_LANES]
);

  // Register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] REG_COMP_COUNT = 12'h020;
  localparam logic [11:0] REG_COMP_LO = 12'h024;
  localparam logic [11:0] REG_COMP_HI = 12'h028;
  localparam logic [11:0] REG_UPD_ERR_COUNT = 12'h030;
  localparam logic [11:0] REG_UPD_ERR_CODE = 12'h034;
  localparam logic [11:0] REG_UPD_ERR_HDR_LO = 12'h038;
  localparam logic [11:0] REG_UPD_ERR_HDR_HI = 12'h03C;
  localparam logic [11:0] REG_ECC_SBE_COUNT = 12'h040;
  localparam logic [11:0] REG_ECC_DBE_COUNT = 12'h044;
  localparam logic [11:0] REG_ECC_LOG = 12'h048;
  localparam logic [11:0] REG_ECC_LOST = 12'h04C;
  localparam logic [11:0] REG_KICK_BOUND = 12'h050;
  localparam logic [11:0] REG_SCRUB_INTERVAL = 12'h054;
  localparam logic [11:0] REG_STASH_USED = 12'h058;
  localparam logic [11:0] REG_IND_CTRL = 12'h060;
  localparam logic [11:0] REG_IND_STATUS = 12'h064;
  localparam logic [11:0] REG_IND_DATA = 12'h080;
  localparam logic [11:0] REG_FO_COUNT = 12'h0C0;
  localparam logic [11:0] REG_FO_OVERFLOW = 12'h0C4;
  localparam logic [11:0] REG_FO_LO = 12'h0C8;
  localparam logic [11:0] REG_FO_HI = 12'h0CC;
  localparam logic [11:0] REG_LANE_COUNTERS = 12'h100;
  localparam int unsigned LANE_STRIDE_LOG2 = 6;
  localparam logic [11:0] REG_LANE_COUNTERS_B = 12'h200;
  localparam int unsigned LANE_B_STRIDE_LOG2 = 7;
  localparam logic [11:0] REG_SHARED_COUNTERS = 12'h300;
  localparam logic [11:0] REG_LIVE_WORD = 12'h400;
  localparam int unsigned LIVE_WORD_INDEX_W = 7;

  localparam logic [31:0] ID_VALUE = 32'h4152_4642;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0100;
  localparam logic [7:0] KICK_BOUND_RESET = 8'd10;
  localparam logic [15:0] SCRUB_INTERVAL_RESET = 16'd256;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // Interrupt status bits
  localparam int unsigned IRQ_COMPLETION = 0;
  localparam int unsigned IRQ_UPDATE_ERROR = 1;
  localparam int unsigned IRQ_ECC_DBE = 2;
  localparam int unsigned IRQ_ECC_SBE = 3;
  localparam int unsigned IRQ_FO_NOT_EMPTY = 4;
  localparam int unsigned IRQ_FO_OVERFLOW = 5;
  localparam int unsigned IRQ_INSERT_FAIL = 6;
  localparam int unsigned IRQ_W = 7;

  // Event counters, lane blocks A and B, then the shared block
  localparam int unsigned COUNTER_W = 48;
  localparam int unsigned LANE_A_COUNTERS = 5;
  localparam int unsigned LANE_B_COUNTERS = 14;
  localparam int unsigned LANE_COUNTERS = LANE_A_COUNTERS + LANE_B_COUNTERS;
  localparam int unsigned SHARED_COUNTERS = 3;
  localparam int unsigned SHARED_BASE = NUM_LANES * LANE_COUNTERS;
  localparam int unsigned NUM_COUNTERS = SHARED_BASE + SHARED_COUNTERS;

  localparam int unsigned LANE_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;

  // Write channel
  logic aw_ready_q;
  logic w_ready_q;
  logic aw_held;
  logic w_held;
  logic [11:2] write_addr;
  logic [31:0] write_data;
  logic [3:0] write_strb;
  logic b_valid_q;
  logic write_go;
  logic aw_held_next;
  logic w_held_next;
  logic b_valid_next;
  logic [31:0] write_mask;
  logic write_ctrl;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_ecc_log;
  logic write_kick_bound;
  logic write_scrub_interval;
  logic write_ind_ctrl;
  logic write_fo_overflow;
  // verilator lint_off UNUSEDSIGNAL
  // Bits 23:20 belong to no register field.
  logic [31:0] write_bits;
  // verilator lint_on UNUSEDSIGNAL

  // Read channel
  logic ar_ready_q;
  logic ar_held;
  logic [11:2] read_addr;
  logic r_valid_q;
  logic [31:0] r_data_q;
  logic read_prepare;
  logic read_prepared_q;
  logic read_go;
  logic ar_held_next;
  logic r_valid_next;
  logic [31:0] read_value;
  logic [31:0] counter_value;
  logic [31:0] counter_word_q;
  logic live_window;
  logic [31:0] live_word_q;

  // Register state
  logic init_done_q;
  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_enable;
  logic [IRQ_W-1:0] irq_events;
  logic irq_q;
  logic [4:0] comp_count_before;
  logic comp_pop_q;
  logic comp_pop_before;
  logic comp_pushed;
  logic fo_clear_q;
  logic fo_pop_q;
  logic fo_valid_q;
  logic [15:0] fo_overflow_before;

  logic [31:0] upd_err_count;
  logic [3:0] upd_err_code;
  logic [63:0] upd_err_hdr;
  logic [31:0] sbe_count;
  logic [31:0] dbe_count;
  logic [31:0] ecc_log_value;
  logic [15:0] ecc_lost;
  logic [7:0] kick_bound;
  logic [15:0] scrub_interval;
  logic [STASH_INDEX_W:0] stash_used_q;

  logic [NUM_COUNTERS-1:0][ECC_COUNT_W-1:0] count_steps;
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] snapshot;
  logic snapshot_go;
  logic clear_go;

  logic ind_valid_q;
  logic ind_busy;
  logic [LANE_W-1:0] ind_lane_q;
  logic [TABLE_W-1:0] ind_table_q;
  logic [ADDR_W-1:0] ind_addr_q;
  logic ind_clear_q;
  logic [NODE_W-1:0] ind_data;
  logic ind_data_valid;
  logic ind_sbe;
  logic ind_dbe;
  logic ind_request;
  logic [31:0] ind_ctrl_value;
  logic ind_lane_next;
  logic [TABLE_W-1:0] ind_table_next;
  logic [ADDR_W-1:0] ind_addr_next;
  logic ind_clear_next;
  logic [NUM_LANES-1:0] ret_valid;
  rdret_t ret[NUM_LANES];
  logic ret_take;
  rdret_t ret_sel;

  // AXI4-Lite write channel
  assign write_go = aw_held && w_held && !b_valid_q;
  assign aw_held_next = (aw_held || (s_axil_awvalid && aw_ready_q)) && !write_go;
  assign w_held_next = (w_held || (s_axil_wvalid && w_ready_q)) && !write_go;
  assign b_valid_next = write_go || (b_valid_q && !s_axil_bready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_ready_q <= 1'b0;
      w_ready_q <= 1'b0;
      aw_held <= 1'b0;
      w_held <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      aw_held <= aw_held_next;
      w_held <= w_held_next;
      b_valid_q <= b_valid_next;
      aw_ready_q <= !aw_held_next && !b_valid_next;
      w_ready_q <= !w_held_next && !b_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && aw_ready_q) write_addr <= s_axil_awaddr[11:2];
    if (s_axil_wvalid && w_ready_q) begin
      write_data <= s_axil_wdata;
      write_strb <= s_axil_wstrb;
    end
  end

  for (genvar byte_index = 0; byte_index < 4; byte_index++) begin : g_strobe
    assign write_mask[8*byte_index+:8] = {8{write_strb[byte_index]}};
  end
  assign write_bits = write_data & write_mask;

  assign write_ctrl = write_go && (write_addr == REG_CTRL[11:2]);
  assign write_irq_status = write_go && (write_addr == REG_IRQ_STATUS[11:2]);
  assign write_irq_enable = write_go && (write_addr == REG_IRQ_ENABLE[11:2]);
  assign write_ecc_log = write_go && (write_addr == REG_ECC_LOG[11:2]);
  assign write_kick_bound = write_go && (write_addr == REG_KICK_BOUND[11:2]);
  assign write_scrub_interval = write_go && (write_addr == REG_SCRUB_INTERVAL[11:2]);
  assign write_ind_ctrl = write_go && (write_addr == REG_IND_CTRL[11:2]);
  assign write_fo_overflow = write_go && (write_addr == REG_FO_OVERFLOW[11:2]);

  // AXI4-Lite read channel
  assign read_prepare = ar_held && !read_prepared_q && !r_valid_q;
  assign read_go = ar_held && read_prepared_q && !r_valid_q;
  assign ar_held_next = (ar_held || (s_axil_arvalid && ar_ready_q)) && !read_go;
  assign r_valid_next = read_go || (r_valid_q && !s_axil_rready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_ready_q <= 1'b0;
      ar_held <= 1'b0;
      read_prepared_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      ar_held <= ar_held_next;
      read_prepared_q <= read_prepare;
      r_valid_q <= r_valid_next;
      ar_ready_q <= !ar_held_next && !r_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && ar_ready_q) read_addr <= s_axil_araddr[11:2];
    if (read_go) r_data_q <= read_value;
  end

  assign s_axil_awready = aw_ready_q;
  assign s_axil_wready = w_ready_q;
  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp = RESP_OKAY;
  assign s_axil_arready = ar_ready_q;
  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rdata = r_data_q;
  assign s_axil_rresp = RESP_OKAY;

  // Interrupts. The update engine drops a popped record at the end of the
  // comp_pop cycle, so we add the pop back before comparing counts. Otherwise
  // a push that meets a pop leaves the count unchanged and goes unseen.
  assign comp_pushed = ({1'b0, stat.comp_count} + 6'(comp_pop_before)) > {1'b0, comp_count_before};
  assign irq_events[IRQ_COMPLETION] = comp_pushed;
  assign irq_events[IRQ_UPDATE_ERROR] = stat.upd_error;
  assign irq_events[IRQ_ECC_DBE] = stat.ecc_dbe != '0;
  assign irq_events[IRQ_ECC_SBE] = stat.ecc_sbe != '0;
  assign irq_events[IRQ_FO_NOT_EMPTY] = fo_valid_q;
  assign irq_events[IRQ_FO_OVERFLOW] = fo.overflow > fo_overflow_before;
  assign irq_events[IRQ_INSERT_FAIL] = stat.em_insert_fail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      irq_status <= '0;
      irq_enable <= '0;
      irq_q <= 1'b0;
      comp_count_before <= '0;
      comp_pop_q <= 1'b0;
      comp_pop_before <= 1'b0;
      fo_valid_q <= 1'b0;
      fo_overflow_before <= '0;
    end else begin
      init_done_q <= stat.init_done;
      comp_count_before <= stat.comp_count;
      comp_pop_before <= comp_pop_q;
      comp_pop_q <= read_go && (read_addr == REG_COMP_HI[11:2]) && stat.comp_valid;
      fo_valid_q <= fo.valid;
      fo_overflow_before <= fo.overflow;

      // Events win over a clear in the same cycle so none is lost
      if (write_irq_status) begin
        irq_status <= (irq_status & ~write_bits[IRQ_W-1:0]) | irq_events;
      end else begin
        irq_status <= irq_status | irq_events;
      end
      if (write_irq_enable) begin
        irq_enable <= (irq_enable & ~write_mask[IRQ_W-1:0]) | write_bits[IRQ_W-1:0];
      end
      irq_q <= |(irq_status & irq_enable);
    end
  end

  assign irq = irq_q;
  assign stat.comp_pop = comp_pop_q;

  // Failover log. A pop is dropped when a clear lands in the cycle of the
  // read or the cycle after, so it cannot remove an entry added after the clear.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fo_clear_q <= 1'b0;
      fo_pop_q   <= 1'b0;
    end else begin
      fo_clear_q <= write_fo_overflow && write_bits[31];
      fo_pop_q <= read_go && (read_addr == REG_FO_HI[11:2]) && fo.valid && !fo_clear_q
          && !(write_fo_overflow && write_bits[31]);
    end
  end

  assign fo.pop = fo_pop_q;
  assign fo.clear = fo_clear_q;
  assign fo.live_word_index = read_addr[2+:LIVE_WORD_INDEX_W];

  // Counter commands
  assign snapshot_go = write_ctrl && write_bits[0];
  assign clear_go = write_ctrl && write_bits[1];

  // Update error log and table errors
  ar_csr_errors u_errors (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear_go      (clear_go),
      .log_clear     (write_ecc_log && write_bits[31]),
      .upd_error     (stat.upd_error),
      .upd_error_code(stat.upd_error_code),
      .upd_error_hdr (stat.upd_error_hdr),
      .ecc_sbe       (stat.ecc_sbe),
      .ecc_dbe       (stat.ecc_dbe),
      .ecc_table     (stat.ecc_table),
      .ecc_addr      (stat.ecc_addr),
      .upd_err_count (upd_err_count),
      .upd_err_code  (upd_err_code),
      .upd_err_hdr   (upd_err_hdr),
      .sbe_count     (sbe_count),
      .dbe_count     (dbe_count),
      .log_value     (ecc_log_value),
      .lost_count    (ecc_lost)
  );

  // Controls
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kick_bound <= KICK_BOUND_RESET;
      scrub_interval <= SCRUB_INTERVAL_RESET;
      stash_used_q <= '0;
    end else begin
      stash_used_q <= stat.stash_used;
      if (write_kick_bound) begin
        kick_bound <= (kick_bound & ~write_mask[7:0]) | write_bits[7:0];
      end
      if (write_scrub_interval) begin
        scrub_interval <= (scrub_interval & ~write_mask[15:0]) | write_bits[15:0];
      end
    end
  end

  assign stat.kick_bound = kick_bound;
  assign stat.scrub_interval = scrub_interval;

  // Counter events
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_events
    logic result_cpu;
    logic cpu_receive;
    logic cpu_acl;
    logic cpu_both_down;
    logic cpu_default;

    assign result_cpu = stat.result_sent[lane] && (stat.result_status[lane] == STATUS_CPU);
    assign cpu_receive = result_cpu && (stat.result_reason[lane] == RSN_RECEIVE);
    assign cpu_acl = result_cpu && (stat.result_reason[lane] == RSN_ACL_CPU);
    assign cpu_both_down = result_cpu && (stat.result_reason[lane] == RSN_BOTH_DOWN);
    assign cpu_default = result_cpu && (stat.result_reason[lane] == RSN_DEFAULT);

    // The table error counters step by the number found in the cycle, the others by one
    assign count_steps[lane*LANE_COUNTERS+:LANE_COUNTERS] = {
      ECC_COUNT_W'(stat.rpf_failed[lane]),
      ECC_COUNT_W'(stat.rpf_checked[lane]),
      ECC_COUNT_W'(stat.scrub_pass[lane]),
      ECC_COUNT_W'(stat.failover[lane]),
      ECC_COUNT_W'(stat.acl_hit[lane]),
      ECC_COUNT_W'(stat.stash_hit[lane]),
      ECC_COUNT_W'(stat.em_hit[lane]),
      stat.ecc_dbe[lane],
      stat.ecc_sbe[lane],
      ECC_COUNT_W'(result_cpu && !cpu_receive && !cpu_acl && !cpu_both_down && !cpu_default),
      ECC_COUNT_W'(cpu_default),
      ECC_COUNT_W'(cpu_both_down),
      ECC_COUNT_W'(cpu_acl),
      ECC_COUNT_W'(cpu_receive),
      ECC_COUNT_W'(stat.error_punt[lane]),
      ECC_COUNT_W'(stat.default_answer[lane]),
      ECC_COUNT_W'(stat.wave_slot[lane]),
      ECC_COUNT_W'(stat.result_sent[lane]),
      ECC_COUNT_W'(stat.key_accepted[lane])
    };
  end

  assign count_steps[SHARED_BASE+:SHARED_COUNTERS] = {
    ECC_COUNT_W'(stat.em_delete), ECC_COUNT_W'(stat.em_insert_fail), ECC_COUNT_W'(stat.em_insert_ok)
  };

  ar_csr_counters #(
      .NUM_COUNTERS (NUM_COUNTERS),
      .COUNTER_W    (COUNTER_W),
      .COUNTER_LOW_W(COUNTER_LOW_W),
      .STEP_W       (ECC_COUNT_W)
  ) u_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .steps      (count_steps),
      .snapshot_go(snapshot_go),
      .clear_go   (clear_go),
      .snapshot   (snapshot)
  );

  // Indirect read
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_rdret
    assign ret_valid[lane] = rdret[lane].valid;
    assign ret[lane] = rdret[lane].ret;
  end

  assign ret_sel = ret[ind_lane_q];
  assign ret_take = ind_busy && !ind_valid_q && ret_valid[ind_lane_q] && (ret_sel.rtag == '0);
  assign ind_ctrl_value = {ind_busy, 1'(ind_lane_q), ind_table_q, ind_clear_q, 4'b0, ind_addr_q};
  assign ind_lane_next = (ind_lane_q[0] & ~write_mask[30]) | write_bits[30];
  assign ind_table_next = (ind_table_q & ~write_mask[29:25]) | write_bits[29:25];
  assign ind_addr_next = (ind_addr_q & ~write_mask[ADDR_W-1:0]) | write_bits[ADDR_W-1:0];
  assign ind_clear_next = (ind_clear_q & ~write_mask[24]) | write_bits[24];
  assign ind_request = write_ind_ctrl && write_bits[31] && !ind_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ind_valid_q <= 1'b0;
      ind_busy <= 1'b0;
      ind_lane_q <= '0;
      ind_table_q <= '0;
      ind_addr_q <= '0;
      ind_clear_q <= 1'b0;
      ind_data_valid <= 1'b0;
      ind_sbe <= 1'b0;
      ind_dbe <= 1'b0;
      ind_data <= '0;
    end else begin
      if (ind_request) begin
        ind_valid_q <= 1'b1;
        ind_busy <= 1'b1;
        ind_lane_q <= LANE_W'(ind_lane_next);
        ind_table_q <= ind_table_next;
        ind_addr_q <= ind_addr_next;
        ind_clear_q <= ind_clear_next;
        ind_data_valid <= 1'b0;
      end else if (ind_valid_q && stat.ind_ready) begin
        ind_valid_q <= 1'b0;
      end
      if (ret_take) begin
        ind_busy <= 1'b0;
        ind_data_valid <= 1'b1;
        ind_sbe <= ret_sel.sbe;
        ind_dbe <= ret_sel.dbe;
        ind_data <= ret_sel.data;
      end
    end
  end

  assign stat.ind_valid = ind_valid_q;
  assign stat.ind_lane  = ind_lane_q[0];
  assign stat.ind_table = table_e'(ind_table_q);
  assign stat.ind_addr  = ind_addr_q;
  assign stat.ind_clear = ind_clear_q;

  // Counter and map words, registered a cycle ahead of the read data
  function automatic logic [11:3] counter_word(input logic [11:0] base, input int stride_log2,
                                               input int lane, input int index);
    return 9'((32'(base) + (lane << stride_log2) + 8 * index) >> 3);
  endfunction

  always_comb begin
    counter_value = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int index = 0; index < LANE_COUNTERS; index++) begin
        if (index < LANE_A_COUNTERS) begin
          if (read_addr[11:3] == counter_word(
                  REG_LANE_COUNTERS, LANE_STRIDE_LOG2, lane, index
              )) begin
            counter_value |= read_addr[2] ?
                32'(snapshot[lane*LANE_COUNTERS+index][COUNTER_W-1:32]) :
                snapshot[lane*LANE_COUNTERS+index][31:0];
          end
        end else begin
          if (read_addr[11:3] == counter_word(
                  REG_LANE_COUNTERS_B, LANE_B_STRIDE_LOG2, lane, index - LANE_A_COUNTERS
              )) begin
            counter_value |= read_addr[2] ?
                32'(snapshot[lane*LANE_COUNTERS+index][COUNTER_W-1:32]) :
                snapshot[lane*LANE_COUNTERS+index][31:0];
          end
        end
      end
    end
    for (int index = 0; index < SHARED_COUNTERS; index++) begin
      if (read_addr[11:3] == counter_word(REG_SHARED_COUNTERS, 0, 0, index)) begin
        counter_value |= read_addr[2] ? 32'(snapshot[SHARED_BASE+index][COUNTER_W-1:32]) :
            snapshot[SHARED_BASE+index][31:0];
      end
    end
  end

  assign live_window = read_addr[11:2+LIVE_WORD_INDEX_W] == REG_LIVE_WORD[11:2+LIVE_WORD_INDEX_W];

  always_ff @(posedge clk) begin
    if (read_prepare) begin
      counter_word_q <= counter_value;
      live_word_q <= live_window ? fo.live_word : '0;
    end
  end

  // Read data
  always_comb begin
    read_value = '0;
    unique case (read_addr)
      REG_ID[11:2]: read_value = ID_VALUE;
      REG_VERSION[11:2]: read_value = VERSION_VALUE;
      REG_STATUS[11:2]: read_value = {28'b0, fo.valid, ind_busy, stat.comp_valid, init_done_q};
      REG_IRQ_STATUS[11:2]: read_value = 32'(irq_status);
      REG_IRQ_ENABLE[11:2]: read_value = 32'(irq_enable);
      REG_COMP_COUNT[11:2]: read_value = 32'(stat.comp_count);
      REG_COMP_LO[11:2]: read_value = stat.comp_valid ? stat.comp[31:0] : '0;
      REG_COMP_HI[11:2]: read_value = stat.comp_valid ? stat.comp[63:32] : '0;
      REG_UPD_ERR_COUNT[11:2]: read_value = upd_err_count;
      REG_UPD_ERR_CODE[11:2]: read_value = 32'(upd_err_code);
      REG_UPD_ERR_HDR_LO[11:2]: read_value = upd_err_hdr[31:0];
      REG_UPD_ERR_HDR_HI[11:2]: read_value = upd_err_hdr[63:32];
      REG_ECC_SBE_COUNT[11:2]: read_value = sbe_count;
      REG_ECC_DBE_COUNT[11:2]: read_value = dbe_count;
      REG_ECC_LOG[11:2]: read_value = ecc_log_value;
      REG_ECC_LOST[11:2]: read_value = 32'(ecc_lost);
      REG_KICK_BOUND[11:2]: read_value = 32'(kick_bound);
      REG_SCRUB_INTERVAL[11:2]: read_value = 32'(scrub_interval);
      REG_STASH_USED[11:2]: read_value = 32'(stash_used_q);
      REG_IND_CTRL[11:2]: read_value = ind_ctrl_value;
      REG_IND_STATUS[11:2]: read_value = {29'b0, ind_dbe, ind_sbe, ind_data_valid};
      REG_FO_COUNT[11:2]: read_value = 32'(fo.count);
      REG_FO_OVERFLOW[11:2]: read_value = 32'(fo.overflow);
      REG_FO_LO[11:2]: begin
        read_value = fo.valid ? {1'b1, 18'b0, fo.entry.state, fo.entry.index} : '0;
      end
      REG_FO_HI[11:2]: read_value = fo.valid ? fo.entry.stamp : '0;
      default: begin
        if (read_addr[11:6] == REG_IND_DATA[11:6]) begin
          read_value = ind_data[32*read_addr[5:2]+:32];
        end else begin
          read_value = counter_word_q | live_word_q;
        end
      end
    endcase
  end

endmodule
