// Table memory of one lane: every lookup RAM and configuration register, stored with SECDED.
// Ordinary operations wait in one pending register per RAM or register group and are performed
// in cycles that no key reads that target. A commit wave is loaded behind a barrier and each
// write is performed exactly at its slot's stage, so keys before the wave see none of it.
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
    input  logic                            clk,
    input  logic                            rst_n,
    output logic                            init_done,
           ar_slot_if.use_slot              slot,
           ar_op_if.dst                     op,
           ar_rdret_if.src                  rdret,
           ar_wave_if.mem                   wave,
           ar_cfg_if.mem                    cfg,
           ar_rd_if.mem                     vrf_bind_rd,
           ar_rd_if.mem                     root4_rd,
           ar_rd_if.mem                     root6_rd,
           ar_rd_if.mem                     lpm_col_rd    [   NUM_COLS],
           ar_rd_if.mem                     acl_col_rd    [   NUM_COLS],
           ar_rd_if.mem                     path_rd,
           ar_rd_if.mem                     group_rd,
           ar_rd_if.mem                     member_rd     [MEMBER_COPIES],
           ar_rd_if.mem                     pair_rd       [PAIR_COPIES],
           ar_rd_if.mem                     adj_rd,
           ar_rd_if.mem                     em_rd         [NUM_EM_TABLES],
           ar_emq_if.src                    emq,
           ar_stash_op_if.src               stash_op,
           ar_rd_if.mem                     acl_rule_rd   [ACL_RULE_COPIES],
           ar_count_if.mem                  count,
    output logic                            scrub_pass,
    output logic                            ecc_sbe,
    output logic                            ecc_dbe,
    output table_e                          ecc_table,
    output logic               [ADDR_W-1:0] ecc_addr,
    // verilator lint_off UNUSEDSIGNAL
    // The scrubber is not in this release, so the interval has no reader yet
    input  logic               [      15:0] scrub_interval
    // verilator lint_on UNUSEDSIGNAL
);

  // Depths, log2 of words per RAM
  localparam int unsigned PATH_DEPTH = scaled_log2(PATH_LOG2, TABLE_SHIFT);
  localparam int unsigned GROUP_DEPTH = scaled_log2(GROUP_LOG2, TABLE_SHIFT);
  localparam int unsigned MEMBER_DEPTH = scaled_log2(MEMBER_LOG2, TABLE_SHIFT);
  localparam int unsigned PAIR_DEPTH = scaled_log2(PAIR_LOG2, TABLE_SHIFT);
  localparam int unsigned ADJ_DEPTH = scaled_log2(ADJ_LOG2, TABLE_SHIFT);
  localparam int unsigned INIT_W = deepest_ram_log2(TABLE_SHIFT);

  // Initialisation

  logic [INIT_W-1:0] init_addr_q;
  logic              init_active_q;
  logic              init_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_addr_q   <= '0;
      init_active_q <= 1'b1;
      init_done_q   <= 1'b0;
    end else if (init_active_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (&init_addr_q) begin
        init_active_q <= 1'b0;
        init_done_q   <= 1'b1;
      end
    end
  end

  assign init_done = init_done_q;

  // An all-zero word has all-zero check bits, so clearing a RAM writes plain zeros
  function automatic logic init_in_range(int unsigned depth_log2, logic [INIT_W-1:0] addr);
    return (depth_log2 >= INIT_W) || ((addr >> depth_log2) == '0);
  endfunction

  // Operation input, two entries so that ready never waits on a pop

  op_t  head_q;
  op_t  spare_q;
  logic head_valid_q;
  logic spare_valid_q;
  logic pop;
  logic accept;

  assign op.ready = init_done_q && !spare_valid_q;
  assign accept   = op.valid && op.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (pop || !head_valid_q) begin
      head_valid_q  <= spare_valid_q || accept;
      spare_valid_q <= spare_valid_q && accept;
    end else if (accept) begin
      spare_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pop || !head_valid_q) begin
      head_q <= spare_valid_q ? spare_q : op.op;
      if (accept) spare_q <= op.op;
    end else if (accept) begin
      spare_q <= op.op;
    end
  end

  // Head decode

  // A column fill that runs past its bank is split, the rest stays at the head
  logic                                 split_q;
  logic     [  ADDR_W-1:0]              split_addr_q;
  logic     [ COUNT_W-1:0]              split_count_q;

  logic     [  ADDR_W-1:0]              head_addr;
  logic     [ COUNT_W-1:0]              head_count;
  targets_t                             head_targets;
  logic                                 head_is_col;
  logic     [   COUNT_W:0]              head_bank_left;
  logic     [ STAGE_W-1:0]              head_stage;
  logic                                 head_past;
  logic     [ COUNT_W-1:0]              head_last_m1;
  logic     [NUM_COLS-1:0][ BANK_W-1:0] col_bank;
  logic     [NUM_COLS-1:0][  COUNT_W:0] col_left;
  logic     [NUM_COLS-1:0]              col_past;
  logic     [NUM_COLS-1:0][COUNT_W-1:0] col_last_m1;

  assign head_addr  = split_q ? split_addr_q : head_q.addr;
  assign head_count = split_q ? split_count_q : head_q.count_m1;
  assign head_stage = table_stage(head_q.table_id, head_q.addr[2:0]);

  // A split rest starts on a bank boundary and has its whole bank left. Otherwise a run goes past
  // its bank when count_m1 + row reaches the bank size. Both are worked out from registers, to keep
  // the split mux and a compare off the way to the pending registers.
  for (genvar col = 0; col < NUM_COLS; col++) begin : g_col_decode
    localparam int unsigned ROWS = scaled_log2(COL_ROWS_LOG2[col], TABLE_SHIFT);

    logic [COUNT_W-ROWS:0] reach_banks;

    assign reach_banks = (COUNT_W - ROWS + 1)'(((COUNT_W + 1)'(head_q.count_m1)
        + (COUNT_W + 1)'(head_q.addr[ROWS-1:0])) >> ROWS);
    assign col_bank[col] = head_addr[ROWS+:BANK_W];
    assign col_left[col] = split_q ? (COUNT_W + 1)'(1 << ROWS) :
        (COUNT_W + 1)'(1 << ROWS) - (COUNT_W + 1)'(head_q.addr[ROWS-1:0]);
    assign col_past[col] = split_q ? split_count_q[COUNT_W-1:ROWS] != '0 : reach_banks != '0;
    assign col_last_m1[col] = split_q ? COUNT_W'({ROWS{1'b1}}) :
        COUNT_W'(ROWS'(~head_q.addr[ROWS-1:0]));
  end

  always_comb begin
    head_targets   = '0;
    head_is_col    = 1'b0;
    head_bank_left = '0;
    unique case (head_q.table_id)
      TBL_VRF_BIND:   head_targets[TGT_VRF_BIND] = 1'b1;
      TBL_ROOT4:      head_targets[TGT_ROOT4] = 1'b1;
      TBL_ROOT6:      head_targets[TGT_ROOT6] = 1'b1;
      TBL_PATH:       head_targets[TGT_PATH] = 1'b1;
      TBL_GROUP:      head_targets[TGT_GROUP] = 1'b1;
      TBL_MEMBER:     head_targets[TGT_MEMBER] = 1'b1;
      TBL_PAIR: begin
        // Writes go to every copy, a read to the first one only
        if (head_q.kind == OP_READ) head_targets[TGT_PAIR_FIRST] = 1'b1;
        else head_targets[TGT_PAIR_FIRST+:PAIR_COPIES] = '1;
      end
      TBL_ADJ:        head_targets[TGT_ADJ] = 1'b1;
      TBL_PORT_BIND:  head_targets[NUM_RAMS+CFG_PORT_BIND] = 1'b1;
      TBL_PROFILE:    head_targets[NUM_RAMS+CFG_PROFILE] = 1'b1;
      TBL_CARVE:      head_targets[NUM_RAMS+CFG_CARVE] = 1'b1;
      TBL_RESULT_CFG: head_targets[NUM_RAMS+CFG_RESULT] = 1'b1;
      TBL_FRR_CFG:    head_targets[NUM_RAMS+CFG_FRR] = 1'b1;
      TBL_COL1, TBL_COL2, TBL_COL3, TBL_COL4, TBL_COL5, TBL_COL6, TBL_COL7, TBL_COL8: begin
        for (int col = 0; col < NUM_COLS; col++) begin
          if (head_q.table_id == table_e'(int'(TBL_COL1) + col)) begin
            head_targets[col_target(col, int'(col_bank[col]))] = 1'b1;
            head_bank_left = col_left[col];
          end
        end
        head_is_col = 1'b1;
      end
      default:        head_targets = '0;
    endcase
  end

  always_comb begin
    head_past    = 1'b0;
    head_last_m1 = '0;
    for (int col = 0; col < NUM_COLS; col++) begin
      if (head_q.table_id == table_e'(int'(TBL_COL1) + col)) begin
        head_past    = col_past[col];
        head_last_m1 = col_last_m1[col];
      end
    end
  end

  // Check bits for every word width, from the head data
  logic [  BIND_CODE_W-1:0] bind_code;
  logic [  NODE_CODE_W-1:0] node_code;
  logic [  PATH_CODE_W-1:0] path_code;
  logic [ GROUP_CODE_W-1:0] group_code;
  logic [MEMBER_CODE_W-1:0] member_code;
  logic [  PAIR_CODE_W-1:0] pair_code;
  logic [   ADJ_CODE_W-1:0] adj_code;
  logic [   CODE_MAX_W-1:0] head_code;

  ar_secded_enc #(
      .DATA_W(BIND_W)
  ) u_bind_enc (
      .data(head_q.data[BIND_W-1:0]),
      .code(bind_code)
  );

  ar_secded_enc #(
      .DATA_W(NODE_W)
  ) u_node_enc (
      .data(head_q.data),
      .code(node_code)
  );

  ar_secded_enc #(
      .DATA_W(PATH_W)
  ) u_path_enc (
      .data(head_q.data[PATH_W-1:0]),
      .code(path_code)
  );

  ar_secded_enc #(
      .DATA_W(GROUP_W)
  ) u_group_enc (
      .data(head_q.data[GROUP_W-1:0]),
      .code(group_code)
  );

  ar_secded_enc #(
      .DATA_W(MEMBER_W)
  ) u_member_enc (
      .data(head_q.data[MEMBER_W-1:0]),
      .code(member_code)
  );

  ar_secded_enc #(
      .DATA_W(PAIR_W)
  ) u_pair_enc (
      .data(head_q.data[PAIR_W-1:0]),
      .code(pair_code)
  );

  ar_secded_enc #(
      .DATA_W(ADJ_DATA_W)
  ) u_adj_enc (
      .data(head_q.data[ADJ_DATA_W-1:0]),
      .code(adj_code)
  );

  // Configuration words carry no check bits
  always_comb begin
    unique case (head_q.table_id)
      TBL_VRF_BIND: head_code = CODE_MAX_W'(bind_code);
      TBL_PATH: head_code = CODE_MAX_W'(path_code);
      TBL_GROUP: head_code = CODE_MAX_W'(group_code);
      TBL_MEMBER: head_code = CODE_MAX_W'(member_code);
      TBL_PAIR: head_code = CODE_MAX_W'(pair_code);
      TBL_ADJ: head_code = CODE_MAX_W'(adj_code);
      TBL_ROOT4, TBL_ROOT6, TBL_COL1, TBL_COL2, TBL_COL3, TBL_COL4, TBL_COL5, TBL_COL6, TBL_COL7,
          TBL_COL8:
      head_code = node_code;
      default: head_code = CODE_MAX_W'(head_q.data);
    endcase
  end

  // Dispatch

  targets_t               pending;
  // verilator lint_off UNUSEDSIGNAL
  // Performed writes are watched by the bound checker only
  targets_t               op_write;
  // verilator lint_on UNUSEDSIGNAL
  targets_t               op_read;
  targets_t               key_busy;
  targets_t               wave_deliver;
  targets_t               wave_hold;
  logic                   wave_loading;
  logic                   wave_idle;
  logic                   read_outstanding;

  logic                   head_known;
  logic                   head_ordinary;
  logic                   head_split;
  logic                   dispatch;
  logic                   drop;
  logic                   wave_load;
  logic     [COUNT_W-1:0] load_count_m1;
  logic                   load_read;
  targets_t               load;

  assign head_known = (head_q.kind == OP_WRITE || head_q.kind == OP_FILL
      || head_q.kind == OP_READ) && head_targets != '0;
  assign head_ordinary = head_valid_q && !head_q.wave;

  // Unknown tables and kinds, including the reserved quad operation, are dropped
  assign drop = head_ordinary && !head_known;
  assign dispatch = head_ordinary && head_known && (head_targets & pending) == '0
      && !(head_q.kind == OP_READ && read_outstanding);

  assign head_split = head_is_col && head_q.kind == OP_FILL && head_past;

  // The first slot of a wave waits until every earlier operation and wave is performed
  assign wave_load = head_valid_q && head_q.wave && (wave_loading || (pending == '0 && wave_idle));

  assign pop = drop || (dispatch && !head_split) || wave_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      split_q <= 1'b0;
    end else if (pop) begin
      split_q <= 1'b0;
    end else if (dispatch && head_split) begin
      split_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch && head_split) begin
      split_addr_q  <= head_addr + ADDR_W'(head_bank_left);
      split_count_q <= head_count - COUNT_W'(head_bank_left);
    end
  end

  assign load = dispatch ? head_targets : '0;
  assign load_read = head_q.kind == OP_READ;
  assign load_count_m1 = (head_q.kind != OP_FILL) ? '0 : (head_split ? head_last_m1 : head_count);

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
      .load_last   (head_q.wave_last),
      .load_targets(head_q.kind == OP_WRITE ? head_targets : '0),
      .load_addr   (head_q.addr),
      .load_stage  (head_stage),
      .load_code   (head_code),
      .loading     (wave_loading),
      .idle        (wave_idle),
      .wave        (wave),
      .deliver     (wave_deliver),
      .deliver_addr(wave_addr),
      .deliver_code(wave_code),
      .hold        (wave_hold)
  );

  // Lookup RAMs

  logic [     NUM_RAMS-1:0][ CODE_MAX_W-1:0]                  ram_rdata;
  logic [     NUM_RAMS-1:0]                                   ram_init;

  logic [  BIND_CODE_W-1:0]                                   vrf_bind_rdata;
  logic [  NODE_CODE_W-1:0]                                   root4_rdata;
  logic [  NODE_CODE_W-1:0]                                   root6_rdata;
  logic [  PATH_CODE_W-1:0]                                   path_rdata;
  logic [ GROUP_CODE_W-1:0]                                   group_rdata;
  logic [MEMBER_CODE_W-1:0]                                   member_rdata;
  logic [   ADJ_CODE_W-1:0]                                   adj_rdata;
  logic [  PAIR_COPIES-1:0][PAIR_CODE_W-1:0]                  pair_rdata;
  logic [     NUM_COLS-1:0][  NUM_BANKS-1:0][NODE_CODE_W-1:0] bank_rdata;

  assign key_busy[TGT_VRF_BIND] = vrf_bind_rd.en;
  assign key_busy[TGT_ROOT4]    = root4_rd.en;
  assign key_busy[TGT_ROOT6]    = root6_rd.en;
  assign key_busy[TGT_PATH]     = path_rd.en;
  assign key_busy[TGT_GROUP]    = group_rd.en;
  assign key_busy[TGT_MEMBER]   = member_rd[0].en;
  assign key_busy[TGT_ADJ]      = adj_rd.en;

  assign ram_init[TGT_VRF_BIND] = init_active_q && init_in_range(VRF_W, init_addr_q);
  assign ram_init[TGT_ROOT4]    = init_active_q && init_in_range(ROOT_LOG2, init_addr_q);
  assign ram_init[TGT_ROOT6]    = init_active_q && init_in_range(ROOT_LOG2, init_addr_q);
  assign ram_init[TGT_PATH]     = init_active_q && init_in_range(PATH_DEPTH, init_addr_q);
  assign ram_init[TGT_GROUP]    = init_active_q && init_in_range(GROUP_DEPTH, init_addr_q);
  assign ram_init[TGT_MEMBER]   = init_active_q && init_in_range(MEMBER_DEPTH, init_addr_q);
  assign ram_init[TGT_ADJ]      = init_active_q && init_in_range(ADJ_DEPTH, init_addr_q);

  ar_tmem_ram #(
      .DEPTH_LOG2(VRF_W),
      .CODE_W    (BIND_CODE_W)
  ) u_vrf_bind (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_en      (ram_init[TGT_VRF_BIND]),
      .init_addr    (VRF_W'(init_addr_q)),
      .key_busy     (key_busy[TGT_VRF_BIND]),
      .key_en       (vrf_bind_rd.en),
      .key_addr     (vrf_bind_rd.addr[VRF_W-1:0]),
      .wave_en      (wave_deliver[TGT_VRF_BIND]),
      .wave_hold    (wave_hold[TGT_VRF_BIND]),
      .wave_addr    (wave_addr[VRF_W-1:0]),
      .wave_code    (wave_code[BIND_CODE_W-1:0]),
      .load         (load[TGT_VRF_BIND]),
      .load_read    (load_read),
      .load_addr    (head_addr[VRF_W-1:0]),
      .load_count_m1(load_count_m1),
      .load_code    (bind_code),
      .pending      (pending[TGT_VRF_BIND]),
      .op_write     (op_write[TGT_VRF_BIND]),
      .op_read      (op_read[TGT_VRF_BIND]),
      .rdata        (vrf_bind_rdata)
  );

  ar_tmem_ram #(
      .DEPTH_LOG2(ROOT_LOG2),
      .CODE_W    (NODE_CODE_W)
  ) u_root4 (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_en      (ram_init[TGT_ROOT4]),
      .init_addr    (ROOT_LOG2'(init_addr_q)),
      .key_busy     (key_busy[TGT_ROOT4]),
      .key_en       (root4_rd.en),
      .key_addr     (root4_rd.addr[ROOT_LOG2-1:0]),
      .wave_en      (wave_deliver[TGT_ROOT4]),
      .wave_hold    (wave_hold[TGT_ROOT4]),
      .wave_addr    (wave_addr[ROOT_LOG2-1:0]),
      .wave_code    (wave_code[NODE_CODE_W-1:0]),
      .load         (load[TGT_ROOT4]),
      .load_read    (load_read),
      .load_addr    (head_addr[ROOT_LOG2-1:0]),
      .load_count_m1(load_count_m1),
      .load_code    (node_code),
      .pending      (pending[TGT_ROOT4]),
      .op_write     (op_write[TGT_ROOT4]),
      .op_read      (op_read[TGT_ROOT4]),
      .rdata        (root4_rdata)
  );

  ar_tmem_ram #(
      .DEPTH_LOG2(ROOT_LOG2),
      .CODE_W    (NODE_CODE_W)
  ) u_root6 (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_en      (ram_init[TGT_ROOT6]),
      .init_addr    (ROOT_LOG2'(init_addr_q)),
      .key_busy     (key_busy[TGT_ROOT6]),
      .key_en       (root6_rd.en),
      .key_addr     (root6_rd.addr[ROOT_LOG2-1:0]),
      .wave_en      (wave_deliver[TGT_ROOT6]),
      .wave_hold    (wave_hold[TGT_ROOT6]),
      .wave_addr    (wave_addr[ROOT_LOG2-1:0]),
      .wave_code    (wave_code[NODE_CODE_W-1:0]),
      .load         (load[TGT_ROOT6]),
      .load_read    (load_read),
      .load_addr    (head_addr[ROOT_LOG2-1:0]),
      .load_count_m1(load_count_m1),
      .load_code    (node_code),
      .pending      (pending[TGT_ROOT6]),
      .op_write     (op_write[TGT_ROOT6]),
      .op_read      (op_read[TGT_ROOT6]),
      .rdata        (root6_rdata)
  );

  ar_tmem_ram #(
      .DEPTH_LOG2(PATH_DEPTH),
      .CODE_W    (PATH_CODE_W)
  ) u_path (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_en      (ram_init[TGT_PATH]),
      .init_addr    (PATH_DEPTH'(init_addr_q)),
      .key_busy     (key_busy[TGT_PATH]),
      .key_en       (path_rd.en),
      .key_addr     (path_rd.addr[PATH_DEPTH-1:0]),
      .wave_en      (wave_deliver[TGT_PATH]),
      .wave_hold    (wave_hold[TGT_PATH]),
      .wave_addr    (wave_addr[PATH_DEPTH-1:0]),
      .wave_code    (wave_code[PATH_CODE_W-1:0]),
      .load         (load[TGT_PATH]),
      .load_read    (load_read),
      .load_addr    (head_addr[PATH_DEPTH-1:0]),
      .load_count_m1(load_count_m1),
      .load_code    (path_code),
      .pending      (pending[TGT_PATH]),
      .op_write     (op_write[TGT_PATH]),
      .op_read      (op_read[TGT_PATH]),
      .rdata        (path_rdata)
  );

  ar_tmem_ram #(
      .DEPTH_LOG2(GROUP_DEPTH),
      .CODE_W    (GROUP_CODE_W)
  ) u_group (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_en      (ram_init[TGT_GROUP]),
      .init_addr    (GROUP_DEPTH'(init_addr_q)),
      .key_busy     (key_busy[TGT_GROUP]),
      .key_en       (group_rd.en),
      .key_addr     (group_rd.addr[GROUP_DEPTH-1:0]),
      .wave_en      (wave_deliver[TGT_GROUP]),
      .wave_hold    (wave_hold[TGT_GROUP]),
      .wave_addr    (wave_addr[GROUP_DEPTH-1:0]),
      .wave_code    (wave_code[GROUP_CODE_W-1:0]),
      .load         (load[TGT_GROUP]),
      .load_read    (load_read),
      .load_addr    (head_addr[GROUP_DEPTH-1:0]),
      .load_count_m1(load_count_m1),
      .load_code    (group_code),
      .pending      (pending[TGT_GROUP]),
      .op_write     (op_write[TGT_GROUP]),
      .op_read      (op_read[TGT_GROUP]),
      .rdata        (group_rdata)
  );

  ar_tmem_ram #(
      .DEPTH_LOG2(MEMBER_DEPTH),
      .CODE_W    (MEMBER_CODE_W)
  ) u_member (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_en      (ram_init[TGT_MEMBER]),
      .init_addr    (MEMBER_DEPTH'(init_addr_q)),
      .key_busy     (key_busy[TGT_MEMBER]),
      .key_en       (member_rd[0].en),
      .key_addr     (member_rd[0].addr[MEMBER_DEPTH-1:0]),
      .wave_en      (wave_deliver[TGT_MEMBER]),
      .wave_hold    (wave_hold[TGT_MEMBER]),
      .wave_addr    (wave_addr[MEMBER_DEPTH-1:0]),
      .wave_code    (wave_code[MEMBER_CODE_W-1:0]),
      .load         (load[TGT_MEMBER]),
      .load_read    (load_read),
      .load_addr    (head_addr[MEMBER_DEPTH-1:0]),
      .load_count_m1(load_count_m1),
      .load_code    (member_code),
      .pending      (pending[TGT_MEMBER]),
      .op_write     (op_write[TGT_MEMBER]),
      .op_read      (op_read[TGT_MEMBER]),
      .rdata        (member_rdata)
  );

  ar_tmem_ram #(
      .DEPTH_LOG2(ADJ_DEPTH),
      .CODE_W    (ADJ_CODE_W)
  ) u_adj (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_en      (ram_init[TGT_ADJ]),
      .init_addr    (ADJ_DEPTH'(init_addr_q)),
      .key_busy     (key_busy[TGT_ADJ]),
      .key_en       (adj_rd.en),
      .key_addr     (adj_rd.addr[ADJ_DEPTH-1:0]),
      .wave_en      (wave_deliver[TGT_ADJ]),
      .wave_hold    (wave_hold[TGT_ADJ]),
      .wave_addr    (wave_addr[ADJ_DEPTH-1:0]),
      .wave_code    (wave_code[ADJ_CODE_W-1:0]),
      .load         (load[TGT_ADJ]),
      .load_read    (load_read),
      .load_addr    (head_addr[ADJ_DEPTH-1:0]),
      .load_count_m1(load_count_m1),
      .load_code    (adj_code),
      .pending      (pending[TGT_ADJ]),
      .op_write     (op_write[TGT_ADJ]),
      .op_read      (op_read[TGT_ADJ]),
      .rdata        (adj_rdata)
  );

  // Protected pairs: four read copies, every write goes to all of them
  for (genvar copy = 0; copy < PAIR_COPIES; copy++) begin : g_pair
    localparam int unsigned TARGET = TGT_PAIR_FIRST + copy;

    assign key_busy[TARGET] = pair_rd[copy].en;
    assign ram_init[TARGET] = init_active_q && init_in_range(PAIR_DEPTH, init_addr_q);

    ar_tmem_ram #(
        .DEPTH_LOG2(PAIR_DEPTH),
        .CODE_W    (PAIR_CODE_W)
    ) u_pair (
        .clk          (clk),
        .rst_n        (rst_n),
        .init_en      (ram_init[TARGET]),
        .init_addr    (PAIR_DEPTH'(init_addr_q)),
        .key_busy     (key_busy[TARGET]),
        .key_en       (pair_rd[copy].en),
        .key_addr     (pair_rd[copy].addr[PAIR_DEPTH-1:0]),
        .wave_en      (wave_deliver[TARGET]),
        .wave_hold    (wave_hold[TARGET]),
        .wave_addr    (wave_addr[PAIR_DEPTH-1:0]),
        .wave_code    (wave_code[PAIR_CODE_W-1:0]),
        .load         (load[TARGET]),
        .load_read    (load_read),
        .load_addr    (head_addr[PAIR_DEPTH-1:0]),
        .load_count_m1(load_count_m1),
        .load_code    (pair_code),
        .pending      (pending[TARGET]),
        .op_write     (op_write[TARGET]),
        .op_read      (op_read[TARGET]),
        .rdata        (pair_rdata[copy])
    );

    assign ram_rdata[TARGET] = CODE_MAX_W'(pair_rdata[copy]);
  end

  assign ram_rdata[TGT_VRF_BIND] = CODE_MAX_W'(vrf_bind_rdata);
  assign ram_rdata[TGT_ROOT4]    = root4_rdata;
  assign ram_rdata[TGT_ROOT6]    = root6_rdata;
  assign ram_rdata[TGT_PATH]     = CODE_MAX_W'(path_rdata);
  assign ram_rdata[TGT_GROUP]    = CODE_MAX_W'(group_rdata);
  assign ram_rdata[TGT_MEMBER]   = CODE_MAX_W'(member_rdata);
  assign ram_rdata[TGT_ADJ]      = CODE_MAX_W'(adj_rdata);

  // Search columns: four banks each, owned by the LPM or the ACL port through the carve map
  logic [NUM_COLS-1:0] lpm_owned;
  logic [NUM_COLS-1:0] acl_owned;

  for (genvar col = 0; col < NUM_COLS; col++) begin : g_col
    localparam int unsigned ROWS = scaled_log2(COL_ROWS_LOG2[col], TABLE_SHIFT);

    logic [BANK_W-1:0] lpm_bank;
    logic [BANK_W-1:0] acl_bank;

    assign lpm_bank = lpm_col_rd[col].addr[ROWS+:BANK_W];
    assign acl_bank = acl_col_rd[col].addr[ROWS+:BANK_W];
    assign lpm_owned[col] = !cfg.carve[col][lpm_bank];
    assign acl_owned[col] = cfg.carve[col][acl_bank];

    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      localparam int unsigned TARGET = col_target(col, bank);

      logic lpm_hit;
      logic acl_hit;

      assign lpm_hit = lpm_col_rd[col].en && lpm_bank == BANK_W'(bank);
      assign acl_hit = acl_col_rd[col].en && acl_bank == BANK_W'(bank);
      assign key_busy[TARGET] = lpm_hit || acl_hit;
      assign ram_init[TARGET] = init_active_q && init_in_range(ROWS, init_addr_q);

      // Only the owner's read reaches the RAM, the other port gets zeros
      ar_tmem_ram #(
          .DEPTH_LOG2(ROWS),
          .CODE_W    (NODE_CODE_W)
      ) u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .init_en(ram_init[TARGET]),
          .init_addr(ROWS'(init_addr_q)),
          .key_busy(key_busy[TARGET]),
          .key_en((lpm_hit && lpm_owned[col]) || (acl_hit && acl_owned[col])),
          .key_addr     ((lpm_hit && lpm_owned[col]) ? lpm_col_rd[col].addr[ROWS-1:0] :
                                                       acl_col_rd[col].addr[ROWS-1:0]),
          .wave_en(wave_deliver[TARGET]),
          .wave_hold(wave_hold[TARGET]),
          .wave_addr(wave_addr[ROWS-1:0]),
          .wave_code(wave_code),
          .load(load[TARGET]),
          .load_read(load_read),
          .load_addr(head_addr[ROWS-1:0]),
          .load_count_m1(load_count_m1),
          .load_code(node_code),
          .pending(pending[TARGET]),
          .op_write(op_write[TARGET]),
          .op_read(op_read[TARGET]),
          .rdata(bank_rdata[col][bank])
      );

      assign ram_rdata[TARGET] = bank_rdata[col][bank];
    end
  end

  // Key read ports

  localparam int unsigned SRC_VRF_BIND = 0;
  localparam int unsigned SRC_ROOT4 = 1;
  localparam int unsigned SRC_ROOT6 = 2;
  localparam int unsigned SRC_COL_FIRST = 3;
  localparam int unsigned SRC_PATH = SRC_COL_FIRST + 2 * NUM_COLS;
  localparam int unsigned SRC_GROUP = SRC_PATH + 1;
  localparam int unsigned SRC_MEMBER = SRC_GROUP + 1;
  localparam int unsigned SRC_PAIR_FIRST = SRC_MEMBER + 1;
  localparam int unsigned SRC_ADJ = SRC_PAIR_FIRST + PAIR_COPIES;
  localparam int unsigned SRC_OP_READ = SRC_ADJ + 1;
  localparam int unsigned NUM_SOURCES = SRC_OP_READ + 1;

  logic   [NUM_SOURCES-1:0]             source_sbe;
  logic   [NUM_SOURCES-1:0]             source_dbe;
  logic   [NUM_SOURCES-1:0][ADDR_W-1:0] source_addr;
  table_e [NUM_SOURCES-1:0]             source_table;

  ar_tmem_port #(
      .DATA_W  (BIND_W),
      .ROW_BITS(VRF_W)
  ) u_vrf_bind_port (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd         (vrf_bind_rd),
      .owned      (1'b1),
      .bank_rdata (vrf_bind_rdata),
      .report_sbe (source_sbe[SRC_VRF_BIND]),
      .report_dbe (source_dbe[SRC_VRF_BIND]),
      .report_addr(source_addr[SRC_VRF_BIND])
  );

  ar_tmem_port #(
      .DATA_W  (NODE_W),
      .ROW_BITS(ROOT_LOG2)
  ) u_root4_port (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd         (root4_rd),
      .owned      (1'b1),
      .bank_rdata (root4_rdata),
      .report_sbe (source_sbe[SRC_ROOT4]),
      .report_dbe (source_dbe[SRC_ROOT4]),
      .report_addr(source_addr[SRC_ROOT4])
  );

  ar_tmem_port #(
      .DATA_W  (NODE_W),
      .ROW_BITS(ROOT_LOG2)
  ) u_root6_port (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd         (root6_rd),
      .owned      (1'b1),
      .bank_rdata (root6_rdata),
      .report_sbe (source_sbe[SRC_ROOT6]),
      .report_dbe (source_dbe[SRC_ROOT6]),
      .report_addr(source_addr[SRC_ROOT6])
  );

  for (genvar col = 0; col < NUM_COLS; col++) begin : g_col_port
    localparam int unsigned ROWS = scaled_log2(COL_ROWS_LOG2[col], TABLE_SHIFT);

    ar_tmem_port #(
        .DATA_W  (NODE_W),
        .ROW_BITS(ROWS),
        .BANKS   (NUM_BANKS)
    ) u_lpm_port (
        .clk        (clk),
        .rst_n      (rst_n),
        .rd         (lpm_col_rd[col]),
        .owned      (lpm_owned[col]),
        .bank_rdata (bank_rdata[col]),
        .report_sbe (source_sbe[SRC_COL_FIRST+2*col]),
        .report_dbe (source_dbe[SRC_COL_FIRST+2*col]),
        .report_addr(source_addr[SRC_COL_FIRST+2*col])
    );

    ar_tmem_port #(
        .DATA_W  (NODE_W),
        .ROW_BITS(ROWS),
        .BANKS   (NUM_BANKS)
    ) u_acl_port (
        .clk        (clk),
        .rst_n      (rst_n),
        .rd         (acl_col_rd[col]),
        .owned      (acl_owned[col]),
        .bank_rdata (bank_rdata[col]),
        .report_sbe (source_sbe[SRC_COL_FIRST+2*col+1]),
        .report_dbe (source_dbe[SRC_COL_FIRST+2*col+1]),
        .report_addr(source_addr[SRC_COL_FIRST+2*col+1])
    );

    assign source_table[SRC_COL_FIRST+2*col]   = table_e'(int'(TBL_COL1) + col);
    assign source_table[SRC_COL_FIRST+2*col+1] = table_e'(int'(TBL_COL1) + col);
  end

  ar_tmem_port #(
      .DATA_W  (PATH_W),
      .ROW_BITS(PATH_DEPTH)
  ) u_path_port (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd         (path_rd),
      .owned      (1'b1),
      .bank_rdata (path_rdata),
      .report_sbe (source_sbe[SRC_PATH]),
      .report_dbe (source_dbe[SRC_PATH]),
      .report_addr(source_addr[SRC_PATH])
  );

  ar_tmem_port #(
      .DATA_W  (GROUP_W),
      .ROW_BITS(GROUP_DEPTH)
  ) u_group_port (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd         (group_rd),
      .owned      (1'b1),
      .bank_rdata (group_rdata),
      .report_sbe (source_sbe[SRC_GROUP]),
      .report_dbe (source_dbe[SRC_GROUP]),
      .report_addr(source_addr[SRC_GROUP])
  );

  ar_tmem_port #(
      .DATA_W  (MEMBER_W),
      .ROW_BITS(MEMBER_DEPTH)
  ) u_member_port (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd         (member_rd[0]),
      .owned      (1'b1),
      .bank_rdata (member_rdata),
      .report_sbe (source_sbe[SRC_MEMBER]),
      .report_dbe (source_dbe[SRC_MEMBER]),
      .report_addr(source_addr[SRC_MEMBER])
  );

  for (genvar copy = 0; copy < PAIR_COPIES; copy++) begin : g_pair_port
    ar_tmem_port #(
        .DATA_W  (PAIR_W),
        .ROW_BITS(PAIR_DEPTH)
    ) u_pair_port (
        .clk        (clk),
        .rst_n      (rst_n),
        .rd         (pair_rd[copy]),
        .owned      (1'b1),
        .bank_rdata (pair_rdata[copy]),
        .report_sbe (source_sbe[SRC_PAIR_FIRST+copy]),
        .report_dbe (source_dbe[SRC_PAIR_FIRST+copy]),
        .report_addr(source_addr[SRC_PAIR_FIRST+copy])
    );

    assign source_table[SRC_PAIR_FIRST+copy] = TBL_PAIR;
  end

  ar_tmem_port #(
      .DATA_W  (ADJ_DATA_W),
      .ROW_BITS(ADJ_DEPTH)
  ) u_adj_port (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd         (adj_rd),
      .owned      (1'b1),
      .bank_rdata (adj_rdata),
      .report_sbe (source_sbe[SRC_ADJ]),
      .report_dbe (source_dbe[SRC_ADJ]),
      .report_addr(source_addr[SRC_ADJ])
  );

  assign source_table[SRC_VRF_BIND] = TBL_VRF_BIND;
  assign source_table[SRC_ROOT4]    = TBL_ROOT4;
  assign source_table[SRC_ROOT6]    = TBL_ROOT6;
  assign source_table[SRC_PATH]     = TBL_PATH;
  assign source_table[SRC_GROUP]    = TBL_GROUP;
  assign source_table[SRC_MEMBER]   = TBL_MEMBER;
  assign source_table[SRC_ADJ]      = TBL_ADJ;

  // Configuration registers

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
      .load_addr    (head_addr[PORT_W-1:0]),
      .load_count_m1(load_count_m1),
      .load_data    (head_q.data),
      .pending      (pending[NUM_RAMS+:NUM_CFG]),
      .key_busy     (key_busy[NUM_RAMS+:NUM_CFG]),
      .op_write     (op_write[NUM_RAMS+:NUM_CFG]),
      .op_read      (op_read[NUM_RAMS+:NUM_CFG]),
      .read_data    (cfg_read_data),
      .cfg          (cfg)
  );

  // Read operations
  ar_tmem_read u_read (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (dispatch && load_read),
      .start_rtag  (head_q.rtag),
      .start_table (head_q.table_id),
      .start_addr  (head_addr),
      .op_read     (op_read),
      .ram_rdata   (ram_rdata),
      .cfg_rdata   (cfg_read_data),
      .outstanding (read_outstanding),
      .rdret       (rdret),
      .report_sbe  (source_sbe[SRC_OP_READ]),
      .report_dbe  (source_dbe[SRC_OP_READ]),
      .report_table(source_table[SRC_OP_READ]),
      .report_addr (source_addr[SRC_OP_READ])
  );

  // ECC report, uncorrectable first, then by source order. Only one read is reported per
  // cycle, so the error counters undercount when several reads find errors together.

  logic                found_sbe;
  logic                found_dbe;
  table_e              found_table;
  logic   [ADDR_W-1:0] found_addr;

  always_comb begin
    found_dbe   = source_dbe != '0;
    found_sbe   = !found_dbe && source_sbe != '0;
    found_table = source_table[0];
    found_addr  = source_addr[0];
    for (int source = NUM_SOURCES - 1; source >= 0; source--) begin
      if (found_dbe ? source_dbe[source] : source_sbe[source]) begin
        found_table = source_table[source];
        found_addr  = source_addr[source];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_sbe <= 1'b0;
      ecc_dbe <= 1'b0;
    end else begin
      ecc_sbe <= found_sbe;
      ecc_dbe <= found_dbe;
    end
  end

  always_ff @(posedge clk) begin
    ecc_table <= found_table;
    ecc_addr  <= found_addr;
  end

  // Exact-match tables, stash operations, rule copies, hit counters, second member copy and
  // scrubber are not in this build yet
  for (genvar table_index = 0; table_index < NUM_EM_TABLES; table_index++) begin : g_em_idle
    assign em_rd[table_index].data = '0;
    assign em_rd[table_index].sbe  = 1'b0;
    assign em_rd[table_index].dbe  = 1'b0;
  end
  for (genvar copy = 0; copy < ACL_RULE_COPIES; copy++) begin : g_rule_idle
    assign acl_rule_rd[copy].data = '0;
    assign acl_rule_rd[copy].sbe  = 1'b0;
    assign acl_rule_rd[copy].dbe  = 1'b0;
  end
  for (genvar copy = 1; copy < MEMBER_COPIES; copy++) begin : g_member_idle
    assign member_rd[copy].data = '0;
    assign member_rd[copy].sbe  = 1'b0;
    assign member_rd[copy].dbe  = 1'b0;
  end
  assign emq.valid      = 1'b0;
  assign emq.entry      = '0;
  assign emq.dbe        = '0;
  assign stash_op.en    = 1'b0;
  assign stash_op.index = '0;
  assign stash_op.valid = 1'b0;
  assign count.req      = 1'b0;
  assign count.rule     = '0;
  assign count.clear    = 1'b0;
  assign scrub_pass     = 1'b0;

endmodule
