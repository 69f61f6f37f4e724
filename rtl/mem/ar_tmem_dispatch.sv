// Operation dispatcher of a lane. The head of the operation stream is decoded to the RAMs and
// registers it targets and moved into their pending registers once all of them are empty, or
// handed to the wave buffer when it belongs to a commit wave. A column fill that crosses a bank
// boundary is cut at the boundary and the rest stays at the head.
module ar_tmem_dispatch
  import ar_pkg::*;
  import ar_tmem_pkg::*;
#(
    parameter int unsigned TABLE_SHIFT = 0
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        init_done,
           ar_op_if.dst                                 op,
    input  targets_t                                    pending,
    input  logic                                        read_outstanding,
    input  logic                                        wave_loading,
    input  logic                                        wave_idle,
    output targets_t                                    load,
    output logic                                        load_read,
    output logic                                        load_quad,
    output logic                                        quad_select,
    output logic        [       ADDR_W-1:0]             load_addr,
    output logic        [      COUNT_W-1:0]             load_count_m1,
    output logic        [   CODE_MAX_W-1:0]             load_code,
    output logic        [NUM_EM_TABLES-1:0][HASH_W-1:0] quad_index,
    output logic                                        read_start,
    output logic                                        read_count,
    output logic        [       RTAG_W-1:0]             read_rtag,
    output table_e                                      read_table,
    output logic                                        read_clear,
    output logic                                        wave_load,
    output logic                                        wave_last,
    output targets_t                                    wave_targets,
    output logic        [       ADDR_W-1:0]             wave_addr,
    output logic        [      STAGE_W-1:0]             wave_stage
);

  // Operation input, two entries so that ready never waits on a pop

  op_t  head_q;
  op_t  spare_q;
  logic head_valid_q;
  logic spare_valid_q;
  logic pop;
  logic accept;

  assign op.ready = init_done && !spare_valid_q;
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

  op_t next_head;

  assign next_head = spare_valid_q ? spare_q : op.op;

  always_ff @(posedge clk) begin
    if (pop || !head_valid_q) begin
      head_q <= next_head;
      if (accept) spare_q <= op.op;
    end else if (accept) begin
      spare_q <= op.op;
    end
  end

  // Words of the first run of an operation, less one. A column fill that runs past its bank
  // stops at the bank's last row, and other kinds than fills write one word.
  function automatic logic [COUNT_W-1:0] first_run_m1(
      op_e kind, table_e table_id, logic [ADDR_W-1:0] addr, logic [COUNT_W-1:0] count_m1);
    logic [COUNT_W-1:0] run_m1;
    run_m1 = (kind == OP_FILL) ? count_m1 : '0;
    for (int col = 0; col < NUM_COLS; col++) begin
      int unsigned rows;
      logic [COUNT_W:0] reach;
      rows  = scaled_log2(COL_ROWS_LOG2[col], TABLE_SHIFT);
      reach = (COUNT_W + 1)'(count_m1) + (COUNT_W + 1)'(addr & ADDR_W'((1 << rows) - 1));
      if (kind == OP_FILL && table_id == table_e'(int'(TBL_COL1) + col) && (reach >> rows) != '0)
        run_m1 = COUNT_W'(~addr & ADDR_W'((1 << rows) - 1));
    end
    return run_m1;
  endfunction

  // Head decode

  // A column fill that runs past its bank is split, the rest stays at the head
  logic                                split_q;
  logic     [  ADDR_W-1:0]             split_addr_q;
  logic     [ COUNT_W-1:0]             split_count_q;
  logic     [ COUNT_W-1:0]             run_m1_q;
  logic     [ COUNT_W-1:0]             rest_count;
  logic     [ COUNT_W-1:0]             rest_run_m1;
  logic                                settle_q;

  logic     [  ADDR_W-1:0]             head_addr;
  logic     [ COUNT_W-1:0]             head_count;
  targets_t                            head_targets;
  logic                                head_is_col;
  logic     [   COUNT_W:0]             head_bank_left;
  logic     [ STAGE_W-1:0]             head_stage;
  logic                                head_past;
  logic     [NUM_COLS-1:0][BANK_W-1:0] col_bank_q;
  logic     [NUM_COLS-1:0][ COUNT_W:0] col_left;
  logic     [NUM_COLS-1:0]             col_past;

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
    assign col_left[col] = split_q ? (COUNT_W + 1)'(1 << ROWS) :
        (COUNT_W + 1)'(1 << ROWS) - (COUNT_W + 1)'(head_q.addr[ROWS-1:0]);
    assign col_past[col] = split_q ? split_count_q[COUNT_W-1:ROWS] != '0 : reach_banks != '0;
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
      // Writes go to every copy, a read to the first one only
      TBL_MEMBER: begin
        if (head_q.kind == OP_READ) head_targets[TGT_MEMBER_FIRST] = 1'b1;
        else head_targets[TGT_MEMBER_FIRST+:MEMBER_COPIES] = '1;
      end
      TBL_PAIR: begin
        if (head_q.kind == OP_READ) head_targets[TGT_PAIR_FIRST] = 1'b1;
        else head_targets[TGT_PAIR_FIRST+:PAIR_COPIES] = '1;
      end
      TBL_ACL_RULE: begin
        if (head_q.kind == OP_READ) head_targets[TGT_RULE_FIRST] = 1'b1;
        else head_targets[TGT_RULE_FIRST+:ACL_RULE_COPIES] = '1;
      end
      TBL_EM: begin
        if (head_q.kind == OP_EMQUAD) head_targets[TGT_EM_FIRST+:NUM_EM_TABLES] = '1;
        else head_targets[TGT_EM_FIRST+int'(head_q.addr[EM_LOG2+:EM_TABLE_W])] = 1'b1;
      end
      TBL_STASH:      head_targets[NUM_RAMS+CFG_STASH] = 1'b1;
      TBL_ACL_ROOT:   head_targets[NUM_RAMS+CFG_ACL_ROOT] = 1'b1;
      TBL_ADJ:        head_targets[TGT_ADJ] = 1'b1;
      TBL_RPF_ROOT4:  head_targets[TGT_RPF_ROOT4] = 1'b1;
      TBL_RPF_ROOT6:  head_targets[TGT_RPF_ROOT6] = 1'b1;
      TBL_RPF_MAP:    head_targets[TGT_RPF_MAP] = 1'b1;
      TBL_RPF_SET:    head_targets[TGT_RPF_SET] = 1'b1;
      TBL_PORT_BIND:  head_targets[NUM_RAMS+CFG_PORT_BIND] = 1'b1;
      TBL_PROFILE:    head_targets[NUM_RAMS+CFG_PROFILE] = 1'b1;
      TBL_CARVE:      head_targets[NUM_RAMS+CFG_CARVE] = 1'b1;
      TBL_RESULT_CFG: head_targets[NUM_RAMS+CFG_RESULT] = 1'b1;
      TBL_FRR_CFG:    head_targets[NUM_RAMS+CFG_FRR] = 1'b1;
      TBL_COL1, TBL_COL2, TBL_COL3, TBL_COL4, TBL_COL5, TBL_COL6, TBL_COL7, TBL_COL8: begin
        for (int col = 0; col < NUM_COLS; col++) begin
          if (head_q.table_id == table_e'(int'(TBL_COL1) + col)) begin
            head_targets[col_target(col, int'(col_bank_q[col]))] = 1'b1;
            head_bank_left = col_left[col];
          end
        end
        head_is_col = 1'b1;
      end
      default:        head_targets = '0;
    endcase
  end

  always_comb begin
    head_past = 1'b0;
    for (int col = 0; col < NUM_COLS; col++) begin
      if (head_q.table_id == table_e'(int'(TBL_COL1) + col)) begin
        head_past = col_past[col];
      end
    end
  end

  // Check bits of the head word, for the pending registers and the wave buffer alike
  ar_tmem_encode u_encode (
      .table_id(head_q.table_id),
      .data    (head_q.data),
      .code    (load_code)
  );

  // Dispatch

  logic head_quad;
  logic head_count_read;
  logic head_known;
  logic head_ordinary;
  logic head_split;
  logic dispatch;
  logic drop;

  assign head_quad = head_q.kind == OP_EMQUAD && head_q.table_id == TBL_EM;
  assign head_count_read = head_q.kind == OP_READ && head_q.table_id == TBL_ACL_COUNT;
  assign head_known = ((head_q.kind == OP_WRITE || head_q.kind == OP_FILL
      || head_q.kind == OP_READ || head_quad) && head_targets != '0) || head_count_read;
  assign head_ordinary = head_valid_q && !head_q.wave;

  // Unknown tables and kinds are dropped
  assign drop = head_ordinary && !head_known;
  assign dispatch = head_ordinary && head_known && (head_targets & pending) == '0
      && !(head_q.kind == OP_READ && read_outstanding) && !settle_q;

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

  // The bank of the head is kept in a register, because the split mux in front of the target
  // decode made every dispatch decision late. A split rest starts at the next bank.
  for (genvar col = 0; col < NUM_COLS; col++) begin : g_col_bank
    localparam int unsigned ROWS = scaled_log2(COL_ROWS_LOG2[col], TABLE_SHIFT);

    always_ff @(posedge clk) begin
      if (pop || !head_valid_q) begin
        col_bank_q[col] <= next_head.addr[ROWS+:BANK_W];
      end else if (dispatch && head_split) begin
        col_bank_q[col] <= col_bank_q[col] + 1'b1;
      end
    end
  end

  assign rest_count = head_count - COUNT_W'(head_bank_left);

  // The rest of a split starts on a bank boundary, so it runs past its bank when its count
  // reaches beyond the bank's rows. Its run is worked out in the cycle after the split, from
  // registers, and the rest is not dispatched in that cycle.
  always_comb begin
    rest_run_m1 = split_count_q;
    for (int col = 0; col < NUM_COLS; col++) begin
      int unsigned rows;
      rows = scaled_log2(COL_ROWS_LOG2[col], TABLE_SHIFT);
      if (head_q.table_id == table_e'(int'(TBL_COL1) + col) && (split_count_q >> rows) != '0) begin
        rest_run_m1 = COUNT_W'((1 << rows) - 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_q <= 1'b0;
    end else begin
      settle_q <= dispatch && head_split;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch && head_split) begin
      split_addr_q  <= head_addr + ADDR_W'(head_bank_left);
      split_count_q <= rest_count;
    end
  end

  // The run length is worked out as the head is taken, so that the pending registers load it
  // from a register
  always_ff @(posedge clk) begin
    if (pop || !head_valid_q) begin
      run_m1_q <=
          first_run_m1(next_head.kind, next_head.table_id, next_head.addr, next_head.count_m1);
    end else if (settle_q) begin
      run_m1_q <= rest_run_m1;
    end
  end

  assign load = dispatch ? head_targets : '0;
  assign load_read = head_q.kind == OP_READ;
  assign load_count_m1 = run_m1_q;
  assign load_quad = dispatch && head_quad;
  assign quad_select = head_quad;
  assign load_addr = head_addr;

  for (genvar table_index = 0; table_index < NUM_EM_TABLES; table_index++) begin : g_quad_index
    assign quad_index[table_index] = head_q.data[HASH_W*table_index+:HASH_W];
  end

  // Indirect reads
  assign read_start = dispatch && load_read;
  assign read_rtag  = head_q.rtag;
  assign read_table = head_q.table_id;
  assign read_clear = head_q.data[0];

  // A counter read targets no RAM, so its start is formed without the target decode
  assign read_count = head_ordinary && head_count_read && !read_outstanding && !settle_q;

  // Waves
  assign wave_last    = head_q.wave_last;
  assign wave_targets = head_q.kind == OP_WRITE ? head_targets : '0;
  assign wave_addr    = head_q.addr;

  assign wave_stage = head_stage;

endmodule
