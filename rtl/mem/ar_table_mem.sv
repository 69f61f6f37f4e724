// Table memory of one lane: every lookup RAM and configuration register, stored with SECDED.
// Ordinary operations wait in one pending register per RAM or register group and are performed
// in cycles that no key reads that target. A commit wave is loaded behind a barrier and each
// write is performed exactly at its slot's stage, so keys before the wave see none of it. The
// scrubber takes the cycles that are left over.
module ar_table_mem
  import ar_pkg::*;
  import ar_tmem_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Both lanes are built alike, the lane number only names the instance
    parameter int unsigned LANE = 0,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned TABLE_SHIFT = 0
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    output logic                                 init_done,
           ar_slot_if.use_slot                   slot,
           ar_op_if.dst                          op,
           ar_rdret_if.src                       rdret,
           ar_wave_if.mem                        wave,
           ar_cfg_if.mem                         cfg,
           ar_rd_if.mem                          vrf_bind_rd,
           ar_rd_if.mem                          root4_rd,
           ar_rd_if.mem                          root6_rd,
           ar_rd_if.mem                          rpf_root4_rd,
           ar_rd_if.mem                          rpf_root6_rd,
           ar_rd_if.mem                          lpm_col_rd    [       NUM_COLS],
           ar_rd_if.mem                          acl_col_rd    [       NUM_COLS],
           ar_rd_if.mem                          rpf_col_rd    [       NUM_COLS],
           ar_rd_if.mem                          path_rd,
           ar_rd_if.mem                          group_rd,
           ar_rd_if.mem                          member_rd     [  MEMBER_COPIES],
           ar_rd_if.mem                          pair_rd       [    PAIR_COPIES],
           ar_rd_if.mem                          adj_rd,
           ar_rd_if.mem                          rpf_map_rd,
           ar_rd_if.mem                          rpf_set_rd,
           ar_rd_if.mem                          em_rd         [  NUM_EM_TABLES],
           ar_emq_if.src                         emq,
           ar_stash_op_if.src                    stash_op,
           ar_rd_if.mem                          acl_rule_rd   [ACL_RULE_COPIES],
           ar_count_if.mem                       count,
    output logic                                 scrub_pass,
    output logic               [ECC_COUNT_W-1:0] ecc_sbe,
    output logic               [ECC_COUNT_W-1:0] ecc_dbe,
    output table_e                               ecc_table,
    output logic               [     ADDR_W-1:0] ecc_addr,
    input  logic               [           15:0] scrub_interval
);

  // Depths, log2 of words per RAM
  localparam int unsigned EM_DEPTH = scaled_log2(EM_LOG2, TABLE_SHIFT);
  localparam int unsigned RULE_DEPTH = scaled_log2(ACL_RULE_LOG2, TABLE_SHIFT);
  localparam int unsigned INIT_W = deepest_ram_log2(TABLE_SHIFT);

  // Initialisation

  logic [  INIT_W-1:0] init_addr_q;
  logic                init_done_q;
  logic [NUM_RAMS-1:0] ram_init_q;

  ar_tmem_init #(
      .TABLE_SHIFT(TABLE_SHIFT)
  ) u_init (
      .clk     (clk),
      .rst_n   (rst_n),
      .addr    (init_addr_q),
      .ram_init(ram_init_q),
      .done    (init_done_q)
  );

  assign init_done = init_done_q;

  // Dispatch

  targets_t                                 pending;
  logic     [     NUM_RAMS-1:0]             scrub_reserve;
  logic     [     NUM_RAMS-1:0]             scrub_load;
  // verilator lint_off UNUSEDSIGNAL
  // Performed writes are watched by the bound checker only
  targets_t                                 op_write;
  // verilator lint_on UNUSEDSIGNAL
  targets_t                                 op_read;
  targets_t                                 key_busy;
  targets_t                                 wave_deliver;
  targets_t                                 wave_hold;
  logic                                     wave_loading;
  logic                                     wave_idle;
  logic                                     read_outstanding;

  targets_t                                 load;
  logic                                     load_read;
  logic                                     load_quad;
  logic                                     quad_select;
  logic                                     ram_load_read;
  logic     [       ADDR_W-1:0]             load_addr;
  logic     [      COUNT_W-1:0]             load_count_m1;
  logic     [   CODE_MAX_W-1:0]             load_code;
  logic     [NUM_EM_TABLES-1:0][HASH_W-1:0] quad_index;
  logic                                     read_start;
  logic                                     read_count;
  logic     [       RTAG_W-1:0]             read_rtag;
  table_e                                   read_table;
  logic                                     read_clear;
  logic                                     wave_load;
  logic                                     wave_load_last;
  targets_t                                 wave_load_targets;
  logic     [       ADDR_W-1:0]             wave_load_addr;
  logic     [      STAGE_W-1:0]             wave_load_stage;

  ar_tmem_dispatch #(
      .TABLE_SHIFT(TABLE_SHIFT)
  ) u_dispatch (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done_q),
      .op              (op),
      .pending         (pending | targets_t'(scrub_reserve)),
      .read_outstanding(read_outstanding),
      .wave_loading    (wave_loading),
      .wave_idle       (wave_idle),
      .load            (load),
      .load_read       (load_read),
      .load_quad       (load_quad),
      .quad_select     (quad_select),
      .load_addr       (load_addr),
      .load_count_m1   (load_count_m1),
      .load_code       (load_code),
      .quad_index      (quad_index),
      .read_start      (read_start),
      .read_count      (read_count),
      .read_rtag       (read_rtag),
      .read_table      (read_table),
      .read_clear      (read_clear),
      .wave_load       (wave_load),
      .wave_last       (wave_load_last),
      .wave_targets    (wave_load_targets),
      .wave_addr       (wave_load_addr),
      .wave_stage      (wave_load_stage)
  );

  assign ram_load_read = load_read || quad_select;

  // Wave buffer

  // verilator lint_off UNUSEDSIGNAL
  // Address bits above the deepest table are ignored, as on the read ports
  logic [    ADDR_W-1:0] wave_addr;
  // verilator lint_on UNUSEDSIGNAL
  logic [CODE_MAX_W-1:0] wave_code;

  ar_tmem_wave u_wave (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (wave_load),
      .load_last   (wave_load_last),
      .load_targets(wave_load_targets),
      .load_addr   (wave_load_addr),
      .load_stage  (wave_load_stage),
      .load_code   (load_code),
      .loading     (wave_loading),
      .idle        (wave_idle),
      .wave        (wave),
      .deliver     (wave_deliver),
      .deliver_addr(wave_addr),
      .deliver_code(wave_code),
      .hold        (wave_hold)
  );

  // RAM service shared by every group

  logic [  NUM_RAMS-1:0][CODE_MAX_W-1:0] ram_rdata;
  logic [  NUM_RAMS-1:0]                 ram_init;
  logic [  NUM_RAMS-1:0]                 scrub_read;
  logic [  NUM_RAMS-1:0]                 scrub_go;
  logic [    INIT_W-1:0]                 scrub_addr;
  logic [    INIT_W-1:0]                 scrub_load_addr;
  logic [CODE_MAX_W-1:0]                 scrub_load_code;

  assign ram_init = ram_init_q;

  logic [BIND_CODE_W-1:0] vrf_bind_rdata;
  logic [NODE_CODE_W-1:0] root4_rdata;
  logic [NODE_CODE_W-1:0] root6_rdata;

  // Error report sources, in report order
  localparam int unsigned SRC_VRF_BIND = 0;
  localparam int unsigned SRC_ROOT4 = 1;
  localparam int unsigned SRC_ROOT6 = 2;
  localparam int unsigned SRC_RPF_ROOT4 = 3;
  localparam int unsigned SRC_RPF_ROOT6 = 4;
  localparam int unsigned SRC_COL_FIRST = 5;
  localparam int unsigned SRC_EM_FIRST = SRC_COL_FIRST + COL_PORTS * NUM_COLS;
  localparam int unsigned SRC_RULE_FIRST = SRC_EM_FIRST + NUM_EM_TABLES;
  localparam int unsigned SRC_PATH = SRC_RULE_FIRST + ACL_RULE_COPIES;
  localparam int unsigned SRC_GROUP = SRC_PATH + 1;
  localparam int unsigned SRC_MEMBER_FIRST = SRC_GROUP + 1;
  localparam int unsigned SRC_PAIR_FIRST = SRC_MEMBER_FIRST + MEMBER_COPIES;
  localparam int unsigned SRC_ADJ = SRC_PAIR_FIRST + PAIR_COPIES;
  localparam int unsigned SRC_RPF_MAP = SRC_ADJ + 1;
  localparam int unsigned SRC_RPF_SET = SRC_RPF_MAP + 1;
  localparam int unsigned SRC_OP_READ = SRC_RPF_SET + 1;
  localparam int unsigned SRC_QUAD_FIRST = SRC_OP_READ + 1;
  localparam int unsigned SRC_SCRUB = SRC_QUAD_FIRST + NUM_EM_TABLES;
  localparam int unsigned NUM_SOURCES = SRC_SCRUB + 1;

  logic   [NUM_SOURCES-1:0]             source_sbe;
  logic   [NUM_SOURCES-1:0]             source_dbe;
  logic   [NUM_SOURCES-1:0][ADDR_W-1:0] source_addr;
  table_e [NUM_SOURCES-1:0]             source_table;

  // Binding and root tables

  ar_tmem_table #(
      .DEPTH_LOG2(VRF_W),
      .DATA_W    (BIND_W)
  ) u_vrf_bind (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_en        (ram_init[TGT_VRF_BIND]),
      .init_addr      (VRF_W'(init_addr_q)),
      .rd             (vrf_bind_rd),
      .busy           (key_busy[TGT_VRF_BIND]),
      .wave_en        (wave_deliver[TGT_VRF_BIND]),
      .wave_hold      (wave_hold[TGT_VRF_BIND]),
      .wave_addr      (wave_addr[VRF_W-1:0]),
      .wave_code      (wave_code[BIND_CODE_W-1:0]),
      .load           (load[TGT_VRF_BIND]),
      .load_read      (ram_load_read),
      .load_addr      (load_addr[VRF_W-1:0]),
      .load_count_m1  (load_count_m1),
      .load_code      (load_code[BIND_CODE_W-1:0]),
      .scrub_read     (scrub_read[TGT_VRF_BIND]),
      .scrub_addr     (scrub_addr[VRF_W-1:0]),
      .scrub_load     (scrub_load[TGT_VRF_BIND]),
      .scrub_load_addr(scrub_load_addr[VRF_W-1:0]),
      .scrub_load_code(scrub_load_code[BIND_CODE_W-1:0]),
      .scrub_go       (scrub_go[TGT_VRF_BIND]),
      .pending        (pending[TGT_VRF_BIND]),
      .op_write       (op_write[TGT_VRF_BIND]),
      .op_read        (op_read[TGT_VRF_BIND]),
      .rdata          (vrf_bind_rdata),
      .report_sbe     (source_sbe[SRC_VRF_BIND]),
      .report_dbe     (source_dbe[SRC_VRF_BIND]),
      .report_addr    (source_addr[SRC_VRF_BIND])
  );

  ar_tmem_table #(
      .DEPTH_LOG2(ROOT_LOG2),
      .DATA_W    (NODE_W)
  ) u_root4 (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_en        (ram_init[TGT_ROOT4]),
      .init_addr      (ROOT_LOG2'(init_addr_q)),
      .rd             (root4_rd),
      .busy           (key_busy[TGT_ROOT4]),
      .wave_en        (wave_deliver[TGT_ROOT4]),
      .wave_hold      (wave_hold[TGT_ROOT4]),
      .wave_addr      (wave_addr[ROOT_LOG2-1:0]),
      .wave_code      (wave_code[NODE_CODE_W-1:0]),
      .load           (load[TGT_ROOT4]),
      .load_read      (ram_load_read),
      .load_addr      (load_addr[ROOT_LOG2-1:0]),
      .load_count_m1  (load_count_m1),
      .load_code      (load_code[NODE_CODE_W-1:0]),
      .scrub_read     (scrub_read[TGT_ROOT4]),
      .scrub_addr     (scrub_addr[ROOT_LOG2-1:0]),
      .scrub_load     (scrub_load[TGT_ROOT4]),
      .scrub_load_addr(scrub_load_addr[ROOT_LOG2-1:0]),
      .scrub_load_code(scrub_load_code[NODE_CODE_W-1:0]),
      .scrub_go       (scrub_go[TGT_ROOT4]),
      .pending        (pending[TGT_ROOT4]),
      .op_write       (op_write[TGT_ROOT4]),
      .op_read        (op_read[TGT_ROOT4]),
      .rdata          (root4_rdata),
      .report_sbe     (source_sbe[SRC_ROOT4]),
      .report_dbe     (source_dbe[SRC_ROOT4]),
      .report_addr    (source_addr[SRC_ROOT4])
  );

  ar_tmem_table #(
      .DEPTH_LOG2(ROOT_LOG2),
      .DATA_W    (NODE_W)
  ) u_root6 (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_en        (ram_init[TGT_ROOT6]),
      .init_addr      (ROOT_LOG2'(init_addr_q)),
      .rd             (root6_rd),
      .busy           (key_busy[TGT_ROOT6]),
      .wave_en        (wave_deliver[TGT_ROOT6]),
      .wave_hold      (wave_hold[TGT_ROOT6]),
      .wave_addr      (wave_addr[ROOT_LOG2-1:0]),
      .wave_code      (wave_code[NODE_CODE_W-1:0]),
      .load           (load[TGT_ROOT6]),
      .load_read      (ram_load_read),
      .load_addr      (load_addr[ROOT_LOG2-1:0]),
      .load_count_m1  (load_count_m1),
      .load_code      (load_code[NODE_CODE_W-1:0]),
      .scrub_read     (scrub_read[TGT_ROOT6]),
      .scrub_addr     (scrub_addr[ROOT_LOG2-1:0]),
      .scrub_load     (scrub_load[TGT_ROOT6]),
      .scrub_load_addr(scrub_load_addr[ROOT_LOG2-1:0]),
      .scrub_load_code(scrub_load_code[NODE_CODE_W-1:0]),
      .scrub_go       (scrub_go[TGT_ROOT6]),
      .pending        (pending[TGT_ROOT6]),
      .op_write       (op_write[TGT_ROOT6]),
      .op_read        (op_read[TGT_ROOT6]),
      .rdata          (root6_rdata),
      .report_sbe     (source_sbe[SRC_ROOT6]),
      .report_dbe     (source_dbe[SRC_ROOT6]),
      .report_addr    (source_addr[SRC_ROOT6])
  );

  assign key_busy[TGT_VRF_BIND]     = vrf_bind_rd.en;
  assign key_busy[TGT_ROOT4]        = root4_rd.en;
  assign key_busy[TGT_ROOT6]        = root6_rd.en;
  assign source_table[SRC_VRF_BIND] = TBL_VRF_BIND;
  assign source_table[SRC_ROOT4]    = TBL_ROOT4;
  assign source_table[SRC_ROOT6]    = TBL_ROOT6;

  // Search columns

  for (genvar col = 0; col < NUM_COLS; col++) begin : g_col
    localparam int unsigned ROWS = scaled_log2(COL_ROWS_LOG2[col], TABLE_SHIFT);
    localparam int unsigned FIRST = col_target(col, 0);
    localparam int unsigned SOURCE = SRC_COL_FIRST + COL_PORTS * col;

    logic [NUM_BANKS-1:0][NODE_CODE_W-1:0] bank_rdata;

    ar_tmem_column #(
        .ROWS(ROWS)
    ) u_column (
        .clk            (clk),
        .rst_n          (rst_n),
        .init_en        (ram_init[FIRST]),
        .init_addr      (ROWS'(init_addr_q)),
        .carve          (cfg.carve[col]),
        .lpm_rd         (lpm_col_rd[col]),
        .acl_rd         (acl_col_rd[col]),
        .rpf_rd         (rpf_col_rd[col]),
        .key_busy       (key_busy[FIRST+:NUM_BANKS]),
        .wave_en        (wave_deliver[FIRST+:NUM_BANKS]),
        .wave_hold      (wave_hold[FIRST+:NUM_BANKS]),
        .wave_addr      (wave_addr[ROWS-1:0]),
        .wave_code      (wave_code),
        .load           (load[FIRST+:NUM_BANKS]),
        .load_read      (ram_load_read),
        .load_addr      (load_addr[ROWS-1:0]),
        .load_count_m1  (load_count_m1),
        .load_code      (load_code),
        .scrub_read     (scrub_read[FIRST+:NUM_BANKS]),
        .scrub_addr     (scrub_addr[ROWS-1:0]),
        .scrub_load     (scrub_load[FIRST+:NUM_BANKS]),
        .scrub_load_addr(scrub_load_addr[ROWS-1:0]),
        .scrub_load_code(scrub_load_code),
        .scrub_go       (scrub_go[FIRST+:NUM_BANKS]),
        .pending        (pending[FIRST+:NUM_BANKS]),
        .op_write       (op_write[FIRST+:NUM_BANKS]),
        .op_read        (op_read[FIRST+:NUM_BANKS]),
        .rdata          (bank_rdata),
        .report_sbe     (source_sbe[SOURCE+:COL_PORTS]),
        .report_dbe     (source_dbe[SOURCE+:COL_PORTS]),
        .report_addr    (source_addr[SOURCE+:COL_PORTS])
    );

    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      assign ram_rdata[FIRST+bank] = bank_rdata[bank];
    end

    for (genvar port = 0; port < COL_PORTS; port++) begin : g_port
      assign source_table[SOURCE+port] = table_e'(int'(TBL_COL1) + col);
    end
  end

  // Exact-match tables share their free cycles, so that a quad read takes all four in one cycle

  logic     [NUM_EM_TABLES-1:0][ EM_DEPTH-1:0] em_load_addr;
  logic     [NUM_EM_TABLES-1:0][EM_CODE_W-1:0] em_rdata;
  logic                                        quad_reading;
  targets_t                                    quad_reads;

  for (genvar table_index = 0; table_index < NUM_EM_TABLES; table_index++) begin : g_em
    assign em_load_addr[table_index] = quad_select ? quad_index[table_index][EM_DEPTH-1:0] :
        load_addr[EM_DEPTH-1:0];
    assign ram_rdata[TGT_EM_FIRST+table_index] = CODE_MAX_W'(em_rdata[table_index]);
    assign source_table[SRC_EM_FIRST+table_index] = TBL_EM;
    assign source_table[SRC_QUAD_FIRST+table_index] = TBL_EM;
  end

  ar_tmem_copies #(
      .COPIES     (NUM_EM_TABLES),
      .DEPTH_LOG2 (EM_DEPTH),
      .DATA_W     (EM_ENTRY_W),
      .SHARED_FREE(1'b1),
      .COPY_LSB   (EM_LOG2)
  ) u_em (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_en        (ram_init[TGT_EM_FIRST]),
      .init_addr      (EM_DEPTH'(init_addr_q)),
      .rd             (em_rd),
      .key_busy       (key_busy[TGT_EM_FIRST+:NUM_EM_TABLES]),
      .wave_en        (wave_deliver[TGT_EM_FIRST+:NUM_EM_TABLES]),
      .wave_hold      (wave_hold[TGT_EM_FIRST+:NUM_EM_TABLES]),
      .wave_addr      (wave_addr[EM_DEPTH-1:0]),
      .wave_code      (wave_code[EM_CODE_W-1:0]),
      .load           (load[TGT_EM_FIRST+:NUM_EM_TABLES]),
      .load_read      (ram_load_read),
      .load_addr      (em_load_addr),
      .load_count_m1  (load_count_m1),
      .load_code      (load_code[EM_CODE_W-1:0]),
      .scrub_read     (scrub_read[TGT_EM_FIRST+:NUM_EM_TABLES]),
      .scrub_addr     (scrub_addr[EM_DEPTH-1:0]),
      .scrub_load     (scrub_load[TGT_EM_FIRST+:NUM_EM_TABLES]),
      .scrub_load_addr(scrub_load_addr[EM_DEPTH-1:0]),
      .scrub_load_code(scrub_load_code[EM_CODE_W-1:0]),
      .scrub_go       (scrub_go[TGT_EM_FIRST+:NUM_EM_TABLES]),
      .pending        (pending[TGT_EM_FIRST+:NUM_EM_TABLES]),
      .op_write       (op_write[TGT_EM_FIRST+:NUM_EM_TABLES]),
      .op_read        (op_read[TGT_EM_FIRST+:NUM_EM_TABLES]),
      .rdata          (em_rdata),
      .report_sbe     (source_sbe[SRC_EM_FIRST+:NUM_EM_TABLES]),
      .report_dbe     (source_dbe[SRC_EM_FIRST+:NUM_EM_TABLES]),
      .report_addr    (source_addr[SRC_EM_FIRST+:NUM_EM_TABLES])
  );

  ar_tmem_quad #(
      .DEPTH_LOG2(EM_DEPTH)
  ) u_quad (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (load_quad),
      .load_index (quad_index),
      .op_read    (op_read[TGT_EM_FIRST+:NUM_EM_TABLES]),
      .rdata      (em_rdata),
      .reading    (quad_reading),
      .emq        (emq),
      .report_sbe (source_sbe[SRC_QUAD_FIRST+:NUM_EM_TABLES]),
      .report_dbe (source_dbe[SRC_QUAD_FIRST+:NUM_EM_TABLES]),
      .report_addr(source_addr[SRC_QUAD_FIRST+:NUM_EM_TABLES])
  );

  // A quad read is not an indirect read
  always_comb begin
    quad_reads = '0;
    quad_reads[TGT_EM_FIRST+:NUM_EM_TABLES] = {NUM_EM_TABLES{quad_reading}};
  end

  // ACL rules, four read copies

  logic [ACL_RULE_COPIES-1:0][RULE_CODE_W-1:0] rule_rdata;

  ar_tmem_copies #(
      .COPIES    (ACL_RULE_COPIES),
      .DEPTH_LOG2(RULE_DEPTH),
      .DATA_W    (ACL_RULE_W)
  ) u_rule (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_en        (ram_init[TGT_RULE_FIRST]),
      .init_addr      (RULE_DEPTH'(init_addr_q)),
      .rd             (acl_rule_rd),
      .key_busy       (key_busy[TGT_RULE_FIRST+:ACL_RULE_COPIES]),
      .wave_en        (wave_deliver[TGT_RULE_FIRST+:ACL_RULE_COPIES]),
      .wave_hold      (wave_hold[TGT_RULE_FIRST+:ACL_RULE_COPIES]),
      .wave_addr      (wave_addr[RULE_DEPTH-1:0]),
      .wave_code      (wave_code[RULE_CODE_W-1:0]),
      .load           (load[TGT_RULE_FIRST+:ACL_RULE_COPIES]),
      .load_read      (ram_load_read),
      .load_addr      ({ACL_RULE_COPIES{load_addr[RULE_DEPTH-1:0]}}),
      .load_count_m1  (load_count_m1),
      .load_code      (load_code[RULE_CODE_W-1:0]),
      .scrub_read     (scrub_read[TGT_RULE_FIRST+:ACL_RULE_COPIES]),
      .scrub_addr     (scrub_addr[RULE_DEPTH-1:0]),
      .scrub_load     (scrub_load[TGT_RULE_FIRST+:ACL_RULE_COPIES]),
      .scrub_load_addr(scrub_load_addr[RULE_DEPTH-1:0]),
      .scrub_load_code(scrub_load_code[RULE_CODE_W-1:0]),
      .scrub_go       (scrub_go[TGT_RULE_FIRST+:ACL_RULE_COPIES]),
      .pending        (pending[TGT_RULE_FIRST+:ACL_RULE_COPIES]),
      .op_write       (op_write[TGT_RULE_FIRST+:ACL_RULE_COPIES]),
      .op_read        (op_read[TGT_RULE_FIRST+:ACL_RULE_COPIES]),
      .rdata          (rule_rdata),
      .report_sbe     (source_sbe[SRC_RULE_FIRST+:ACL_RULE_COPIES]),
      .report_dbe     (source_dbe[SRC_RULE_FIRST+:ACL_RULE_COPIES]),
      .report_addr    (source_addr[SRC_RULE_FIRST+:ACL_RULE_COPIES])
  );

  for (genvar copy = 0; copy < ACL_RULE_COPIES; copy++) begin : g_rule
    assign ram_rdata[TGT_RULE_FIRST+copy] = CODE_MAX_W'(rule_rdata[copy]);
    assign source_table[SRC_RULE_FIRST+copy] = TBL_ACL_RULE;
  end

  // FIB tables

  ar_tmem_fib #(
      .TABLE_SHIFT(TABLE_SHIFT)
  ) u_fib (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_en        (ram_init[TGT_ADJ:TGT_PATH]),
      .init_addr      (init_addr_q),
      .path_rd        (path_rd),
      .group_rd       (group_rd),
      .member_rd      (member_rd),
      .pair_rd        (pair_rd),
      .adj_rd         (adj_rd),
      .key_busy       (key_busy[TGT_ADJ:TGT_PATH]),
      .wave_en        (wave_deliver[TGT_ADJ:TGT_PATH]),
      .wave_hold      (wave_hold[TGT_ADJ:TGT_PATH]),
      .wave_addr      (wave_addr),
      .wave_code      (wave_code),
      .load           (load[TGT_ADJ:TGT_PATH]),
      .load_read      (ram_load_read),
      .load_addr      (load_addr),
      .load_count_m1  (load_count_m1),
      .load_code      (load_code),
      .scrub_read     (scrub_read[TGT_ADJ:TGT_PATH]),
      .scrub_addr     (scrub_addr),
      .scrub_load     (scrub_load[TGT_ADJ:TGT_PATH]),
      .scrub_load_addr(scrub_load_addr),
      .scrub_load_code(scrub_load_code),
      .scrub_go       (scrub_go[TGT_ADJ:TGT_PATH]),
      .pending        (pending[TGT_ADJ:TGT_PATH]),
      .op_write       (op_write[TGT_ADJ:TGT_PATH]),
      .op_read        (op_read[TGT_ADJ:TGT_PATH]),
      .rdata          (ram_rdata[TGT_ADJ:TGT_PATH]),
      .report_sbe     (source_sbe[SRC_ADJ:SRC_PATH]),
      .report_dbe     (source_dbe[SRC_ADJ:SRC_PATH]),
      .report_table   (source_table[SRC_ADJ:SRC_PATH]),
      .report_addr    (source_addr[SRC_ADJ:SRC_PATH])
  );

  // RPF roots, map and sets. The roots report beside the destination roots, the map and the
  // sets after the adjacencies.

  logic [3:0]             rpf_sbe;
  logic [3:0]             rpf_dbe;
  logic [3:0][ADDR_W-1:0] rpf_addr;

  ar_tmem_rpf #(
      .TABLE_SHIFT(TABLE_SHIFT)
  ) u_rpf (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_en        (ram_init[TGT_RPF_SET:TGT_RPF_ROOT4]),
      .init_addr      (init_addr_q),
      .root4_rd       (rpf_root4_rd),
      .root6_rd       (rpf_root6_rd),
      .map_rd         (rpf_map_rd),
      .set_rd         (rpf_set_rd),
      .key_busy       (key_busy[TGT_RPF_SET:TGT_RPF_ROOT4]),
      .wave_en        (wave_deliver[TGT_RPF_SET:TGT_RPF_ROOT4]),
      .wave_hold      (wave_hold[TGT_RPF_SET:TGT_RPF_ROOT4]),
      .wave_addr      (wave_addr),
      .wave_code      (wave_code),
      .load           (load[TGT_RPF_SET:TGT_RPF_ROOT4]),
      .load_read      (ram_load_read),
      .load_addr      (load_addr),
      .load_count_m1  (load_count_m1),
      .load_code      (load_code),
      .scrub_read     (scrub_read[TGT_RPF_SET:TGT_RPF_ROOT4]),
      .scrub_addr     (scrub_addr),
      .scrub_load     (scrub_load[TGT_RPF_SET:TGT_RPF_ROOT4]),
      .scrub_load_addr(scrub_load_addr),
      .scrub_load_code(scrub_load_code),
      .scrub_go       (scrub_go[TGT_RPF_SET:TGT_RPF_ROOT4]),
      .pending        (pending[TGT_RPF_SET:TGT_RPF_ROOT4]),
      .op_write       (op_write[TGT_RPF_SET:TGT_RPF_ROOT4]),
      .op_read        (op_read[TGT_RPF_SET:TGT_RPF_ROOT4]),
      .rdata          (ram_rdata[TGT_RPF_SET:TGT_RPF_ROOT4]),
      .report_sbe     (rpf_sbe),
      .report_dbe     (rpf_dbe),
      .report_addr    (rpf_addr)
  );

  assign {source_sbe[SRC_RPF_SET:SRC_RPF_MAP], source_sbe[SRC_RPF_ROOT6:SRC_RPF_ROOT4]} = rpf_sbe;
  assign {source_dbe[SRC_RPF_SET:SRC_RPF_MAP], source_dbe[SRC_RPF_ROOT6:SRC_RPF_ROOT4]} = rpf_dbe;
  assign {source_addr[SRC_RPF_SET:SRC_RPF_MAP], source_addr[SRC_RPF_ROOT6:SRC_RPF_ROOT4]} =
      rpf_addr;
  assign source_table[SRC_RPF_ROOT4] = TBL_RPF_ROOT4;
  assign source_table[SRC_RPF_ROOT6] = TBL_RPF_ROOT6;
  assign source_table[SRC_RPF_MAP] = TBL_RPF_MAP;
  assign source_table[SRC_RPF_SET] = TBL_RPF_SET;

  assign ram_rdata[TGT_VRF_BIND] = CODE_MAX_W'(vrf_bind_rdata);
  assign ram_rdata[TGT_ROOT4] = CODE_MAX_W'(root4_rdata);
  assign ram_rdata[TGT_ROOT6] = CODE_MAX_W'(root6_rdata);

  // Configuration registers, stash valid bits and rule-set roots

  logic [NODE_W-1:0] cfg_read_data;

  ar_tmem_cfg u_cfg (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_kind    (slot.slot.kind),
      .wave_en      (wave_deliver[NUM_RAMS+:NUM_CFG]),
      .wave_hold    (wave_hold[NUM_RAMS+:NUM_CFG]),
      .wave_addr    (wave_addr[PORT_W-1:0]),
      .wave_data    (wave_code[NODE_W-1:0]),
      .load         (load[NUM_RAMS+:NUM_CFG]),
      .load_read    (load_read),
      .load_addr    (load_addr[PORT_W-1:0]),
      .load_count_m1(load_count_m1),
      .load_data    (load_code[NODE_W-1:0]),
      .pending      (pending[NUM_RAMS+:NUM_CFG]),
      .key_busy     (key_busy[NUM_RAMS+:NUM_CFG]),
      .op_write     (op_write[NUM_RAMS+:NUM_CFG]),
      .op_read      (op_read[NUM_RAMS+:NUM_CFG]),
      .read_data    (cfg_read_data),
      .stash_en     (stash_op.en),
      .stash_index  (stash_op.index),
      .stash_valid  (stash_op.valid),
      .cfg          (cfg)
  );

  // Indirect reads and hit-counter reads
  ar_tmem_read u_read (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (read_start),
      .count_start (read_count),
      .start_rtag  (read_rtag),
      .start_table (read_table),
      .start_addr  (load_addr),
      .start_clear (read_clear),
      .op_read     (op_read & ~quad_reads),
      .ram_rdata   (ram_rdata),
      .cfg_rdata   (cfg_read_data),
      .outstanding (read_outstanding),
      .rdret       (rdret),
      .count       (count),
      .report_sbe  (source_sbe[SRC_OP_READ]),
      .report_dbe  (source_dbe[SRC_OP_READ]),
      .report_table(source_table[SRC_OP_READ]),
      .report_addr (source_addr[SRC_OP_READ])
  );

  // Scrubber
  ar_tmem_scrub #(
      .TABLE_SHIFT(TABLE_SHIFT)
  ) u_scrub (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done_q),
      .interval       (scrub_interval),
      .go             (scrub_go),
      .ram_rdata      (ram_rdata),
      .pending        (pending[NUM_RAMS-1:0]),
      .wave_idle      (wave_idle),
      .read           (scrub_read),
      .read_addr      (scrub_addr),
      .reserve        (scrub_reserve),
      .write_back     (scrub_load),
      .write_back_addr(scrub_load_addr),
      .write_back_code(scrub_load_code),
      .pass           (scrub_pass),
      .report_sbe     (source_sbe[SRC_SCRUB]),
      .report_dbe     (source_dbe[SRC_SCRUB]),
      .report_table   (source_table[SRC_SCRUB]),
      .report_addr    (source_addr[SRC_SCRUB])
  );

  // Error report
  ar_tmem_report #(
      .NUM_SOURCES(NUM_SOURCES)
  ) u_report (
      .clk         (clk),
      .rst_n       (rst_n),
      .source_sbe  (source_sbe),
      .source_dbe  (source_dbe),
      .source_table(source_table),
      .source_addr (source_addr),
      .ecc_sbe     (ecc_sbe),
      .ecc_dbe     (ecc_dbe),
      .ecc_table   (ecc_table),
      .ecc_addr    (ecc_addr)
  );

endmodule
