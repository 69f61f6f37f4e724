// The update engine turns the update stream into table operations for both
// lanes. Shadow words go straight into both lane queues, while the in-place
// writes of a commit are buffered and then sent as one contiguous wave group
// sorted by stage. Exact-match messages go to the insert engine, whose moves
// and quad reads join the queues and whose publishes join the commit buffer.
// An indirect read goes to one lane, and a completion record waits until both
// lanes have retired the wave of its commit.
module ar_update_engine
  import ar_pkg::*;
  import ar_upd_pkg::*;
#(
    parameter int unsigned TABLE_SHIFT = 0,
    parameter bit          EM_ENABLE   = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input  logic             upd_tvalid,
    output logic             upd_tready,
    input  logic [UPD_W-1:0] upd_tdata,
    input  logic             upd_tlast,

    ar_op_if.src       op  [NUM_LANES],
    ar_wave_if.monitor wave[NUM_LANES],
    ar_emq_if.dst      emq,
    ar_stash_if.insert stash,
    ar_stat_if.update  stat
);

  // Parser outputs
  logic                                  drained;
  logic                                  stream_valid;
  op_t                                   stream_op;
  logic                                  part_write;
  logic   [      PART_W-1:0]             part_index;
  table_e                                part_table;
  logic   [      ADDR_W-1:0]             part_addr;
  logic   [      NODE_W-1:0]             part_data;
  logic                                  sort_clear;
  logic                                  sort_insert;
  logic   [     STAGE_W-1:0]             sort_stage;
  logic                                  commit_done;
  logic                                  commit_aborted;
  logic   [PART_COUNT_W-1:0]             commit_writes;
  logic   [             3:0]             commit_errors;
  logic   [             7:0]             commit_unsupported;

  // Commit buffer and sort
  logic   [    MAX_WAVE-1:0][PART_W-1:0] sorted_index;
  part_t                                 part_read;

  // Wave pusher
  logic                                  wave_active_q;
  logic                                  wave_nop_q;
  logic   [PART_COUNT_W-1:0]             wave_total_q;
  logic   [PART_COUNT_W-1:0]             wave_next;
  logic   [PART_COUNT_W-1:0]             wave_pushed_q;
  logic                                  wave_data_valid_q;
  logic                                  wave_read;
  logic                                  wave_push;
  logic                                  wave_last;
  op_t                                   wave_op;

  // Stream operation register
  logic                                  stream_held_q;
  op_t                                   stream_held_op_q;
  logic                                  stream_drain;
  logic                                  stream_room;
  logic                                  write_bank_q;
  logic                                  wave_bank_q;
  logic   [    MAX_WAVE-1:0][PART_W-1:0] wave_order_q;

  // Queues
  logic   [   NUM_LANES-1:0]             queue_room;
  logic   [   NUM_LANES-1:0]             queue_push;
  op_t    [   NUM_LANES-1:0]             queue_push_op;
  logic   [   NUM_LANES-1:0]             lane_valid;
  logic   [   NUM_LANES-1:0]             lane_ready;
  op_t    [   NUM_LANES-1:0]             lane_op;
  logic                                  all_room;
  logic                                  shared_push;
  op_t                                   shared_op;
  logic                                  read_push;
  op_t                                   read_op;

  // Completion
  logic   [   NUM_LANES-1:0]             retire;
  logic                                  record_free;
  logic                                  landed;

  // Insert engine
  ar_em_req_if em_req ();
  logic                                  em_op_valid;
  logic                                  em_op_ready;
  logic   [   NUM_LANES-1:0]             em_op_lanes;
  op_t                                   em_op;
  logic                                  em_push;
  logic                                  em_part_valid;
  logic   [      PART_W-1:0]             em_part_index;
  table_e                                em_part_table;
  logic   [      ADDR_W-1:0]             em_part_addr;
  logic   [      NODE_W-1:0]             em_part_data;
  logic   [     STAGE_W-1:0]             em_part_stage;
  logic   [             7:0]             em_insert_ok_count;
  logic   [             7:0]             em_insert_fail_count;
  logic   [             7:0]             em_delete_count;
  logic                                  em_dbe;
  logic                                  em_repair_alone;
  logic                                  buffer_write;
  logic   [      PART_W-1:0]             buffer_index;
  part_t                                 buffer_part;

  ar_upd_parser #(
      .TABLE_SHIFT(TABLE_SHIFT),
      .EM_ENABLE  (EM_ENABLE)
  ) u_parser (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (init_done),
      .upd_tvalid        (upd_tvalid),
      .upd_tready        (upd_tready),
      .upd_tdata         (upd_tdata),
      .upd_tlast         (upd_tlast),
      .stream_room       (stream_room),
      .record_free       (record_free),
      .wave_busy         (wave_active_q),
      .hold_stream       (stat.ind_valid),
      .drained           (drained),
      .stream_valid      (stream_valid),
      .stream_op         (stream_op),
      .em                (em_req),
      .part_write        (part_write),
      .part_index        (part_index),
      .part_table        (part_table),
      .part_addr         (part_addr),
      .part_data         (part_data),
      .sort_clear        (sort_clear),
      .sort_insert       (sort_insert),
      .sort_stage        (sort_stage),
      .commit_done       (commit_done),
      .commit_aborted    (commit_aborted),
      .commit_writes     (commit_writes),
      .commit_errors     (commit_errors),
      .commit_unsupported(commit_unsupported),
      .upd_error         (stat.upd_error),
      .upd_error_code    (stat.upd_error_code),
      .upd_error_hdr     (stat.upd_error_hdr)
  );

  ar_cuckoo_insert #(
      .TABLE_SHIFT(TABLE_SHIFT)
  ) u_insert (
      .clk              (clk),
      .rst_n            (rst_n),
      .req              (em_req),
      .kick_bound       (stat.kick_bound),
      .op_valid         (em_op_valid),
      .op_ready         (em_op_ready),
      .op_lanes         (em_op_lanes),
      .op               (em_op),
      .emq              (emq),
      .stash            (stash),
      .part_valid       (em_part_valid),
      .part_index       (em_part_index),
      .part_table       (em_part_table),
      .part_addr        (em_part_addr),
      .part_data        (em_part_data),
      .part_stage       (em_part_stage),
      .landed           (landed),
      .insert_ok_count  (em_insert_ok_count),
      .insert_fail_count(em_insert_fail_count),
      .delete_count     (em_delete_count),
      .dbe_count        (em_dbe),
      .repair_alone     (em_repair_alone),
      .em_insert_ok     (stat.em_insert_ok),
      .em_insert_fail   (stat.em_insert_fail),
      .em_delete        (stat.em_delete),
      .stash_used       (stat.stash_used)
  );

  // The insert engine fills the buffer while the parser holds the commit header
  assign buffer_write = part_write || em_part_valid;
  assign buffer_index = em_part_valid ? em_part_index : part_index;
  assign buffer_part  = em_part_valid ? '{em_part_table, em_part_addr, em_part_data} :
      '{part_table, part_addr, part_data};

  // Commit buffer, one bank filling while the other is pushed
  ar_upd_commit_sort u_sort (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (sort_clear),
      .insert      (sort_insert || em_part_valid),
      .insert_stage(em_part_valid ? em_part_stage : sort_stage),
      .insert_index(buffer_index),
      .sorted_index(sorted_index)
  );

  ar_ram_1r1w #(
      .DEPTH(2 * MAX_WAVE),
      .WIDTH($bits(part_t))
  ) u_commit_buffer (
      .clk  (clk),
      .we   (buffer_write),
      .waddr({write_bank_q, buffer_index}),
      .wdata(buffer_part),
      .re   (wave_read),
      .raddr({wave_bank_q, wave_order_q[wave_next[PART_W-1:0]]}),
      .rdata(part_read)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_bank_q <= 1'b0;
    end else if (commit_done) begin
      write_bank_q <= !write_bank_q;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_done) begin
      wave_bank_q  <= write_bank_q;
      wave_order_q <= sorted_index;
    end
  end

  // Wave pusher, behind any stream operation still held
  assign all_room = &queue_room;
  assign wave_push = wave_active_q && (wave_nop_q || wave_data_valid_q) && !stream_held_q &&
      all_room;

  // The buffer is read again in every cycle of the wave, so its read data need
  // not hold while the queues are full
  assign wave_next = wave_pushed_q + PART_COUNT_W'(wave_push);
  assign wave_read = wave_active_q && !wave_nop_q && wave_next < wave_total_q;
  assign wave_last = wave_nop_q || wave_pushed_q == wave_total_q - 1'b1;

  always_comb begin
    wave_op = '0;
    wave_op.kind = wave_nop_q ? OP_NOP : OP_WRITE;
    wave_op.wave = 1'b1;
    wave_op.wave_last = wave_last;
    if (!wave_nop_q) begin
      wave_op.table_id = part_read.table_id;
      wave_op.addr = part_read.addr;
      wave_op.data = part_read.data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wave_active_q <= 1'b0;
      wave_nop_q <= 1'b0;
      wave_total_q <= '0;
      wave_pushed_q <= '0;
      wave_data_valid_q <= 1'b0;
    end else if (commit_done) begin
      wave_active_q <= 1'b1;
      wave_nop_q <= commit_writes == '0;
      wave_total_q <= commit_writes;
      wave_pushed_q <= '0;
      wave_data_valid_q <= 1'b0;
    end else begin
      wave_data_valid_q <= wave_read;
      wave_pushed_q <= wave_next;
      if (wave_push && wave_last) wave_active_q <= 1'b0;
    end
  end

  // Stream operation register. The parser stops filling it while a wave is
  // pending, so an operation held here is older than the wave and goes first.
  assign stream_drain = stream_held_q && all_room;
  assign stream_room  = !wave_active_q && (!stream_held_q || all_room);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_held_q <= 1'b0;
    end else begin
      stream_held_q <= stream_valid || (stream_held_q && !all_room);
    end
  end

  always_ff @(posedge clk) begin
    if (stream_valid) stream_held_op_q <= stream_op;
  end

  // Insert engine operations, behind the stream and never past a wave, so a
  // move of the next batch cannot land before the publish of this one
  assign em_op_ready = !stream_held_q && !wave_active_q &&
      &(queue_room | ~em_op_lanes);
  assign em_push = em_op_valid && em_op_ready;

  // An indirect read waits until every accepted beat has been parsed. The
  // parser holds tready low meanwhile, so a stream without gaps cannot starve it.
  assign read_push = stat.ind_valid && drained && !stream_held_q && !wave_active_q &&
      !em_op_valid && queue_room[stat.ind_lane];
  assign stat.ind_ready = read_push;

  always_comb begin
    read_op = '0;
    read_op.kind = OP_READ;
    read_op.table_id = stat.ind_table;
    read_op.addr = stat.ind_addr;
    read_op.data[0] = stat.ind_clear;
  end

  // Queue pushes
  assign shared_push = stream_drain || wave_push;
  assign shared_op   = stream_held_q ? stream_held_op_q : wave_op;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assign queue_push[lane] = shared_push || (em_push && em_op_lanes[lane]) ||
        (read_push && stat.ind_lane == lane);
    assign queue_push_op[lane] = shared_push ? shared_op : em_push ? em_op : read_op;

    ar_op_queue #(
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (queue_push[lane]),
        .push_op  (queue_push_op[lane]),
        .room     (queue_room[lane]),
        .out_valid(lane_valid[lane]),
        .out_op   (lane_op[lane]),
        .out_ready(lane_ready[lane])
    );

    assign op[lane].valid = lane_valid[lane];
    assign op[lane].op = lane_op[lane];
    assign lane_ready[lane] = op[lane].ready;
    assign retire[lane] = wave[lane].retire;
  end

  // Only the retire pulse of the wave handshake matters here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_LANES-1:0][EPOCH_W+1:0] wave_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_wave_unused
    assign wave_unused[lane] = {wave[lane].epoch, wave[lane].slot, wave[lane].last};
  end

  // Completion records
  ar_completion u_completion (
      .clk               (clk),
      .rst_n             (rst_n),
      .commit_done       (commit_done),
      .commit_aborted    (commit_aborted),
      .commit_writes     (commit_writes),
      .commit_errors     (commit_errors),
      .commit_unsupported(commit_unsupported),
      .commit_inserts    (em_insert_ok_count),
      .commit_insert_fail(em_insert_fail_count),
      .commit_deletes    (em_delete_count),
      .commit_em_dbe     (em_dbe),
      .commit_em_alone   (em_repair_alone),
      .retire            (retire),
      .record_free       (record_free),
      .landed            (landed),
      .comp_valid        (stat.comp_valid),
      .comp              (stat.comp),
      .comp_count        (stat.comp_count),
      .comp_pop          (stat.comp_pop)
  );

endmodule
