// The parser takes update beats through a two-entry skid buffer behind a
// registered tready and checks each header in a decode register. Its message
// state machine turns shadow words into stream operations and hands the words
// of a commit, with their stages, to the commit buffer. It reports malformed
// messages and ends every commit with the counts of its batch.
module ar_upd_parser
  import ar_pkg::*;
  import ar_upd_pkg::*;
#(
    parameter int unsigned TABLE_SHIFT = 0,
    parameter bit          EM_ENABLE   = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // update stream
    input  logic             upd_tvalid,
    output logic             upd_tready,
    input  logic [UPD_W-1:0] upd_tdata,
    input  logic             upd_tlast,

    // flow control
    input  logic stream_room,
    input  logic record_free,
    input  logic wave_busy,
    input  logic hold_stream,
    output logic drained,

    // shadow operations
    output logic stream_valid,
    output op_t  stream_op,

    // exact-match messages and class limit words
    ar_em_req_if.parser em,

    // commit parts
    output logic                 part_write,
    output logic   [ PART_W-1:0] part_index,
    output table_e               part_table,
    output logic   [ ADDR_W-1:0] part_addr,
    output logic   [ NODE_W-1:0] part_data,
    output logic                 sort_clear,
    output logic                 sort_insert,
    output logic   [STAGE_W-1:0] sort_stage,

    // end of a commit
    output logic                    commit_done,
    output logic                    commit_aborted,
    output logic [PART_COUNT_W-1:0] commit_writes,
    output logic [             3:0] commit_errors,
    output logic [             7:0] commit_unsupported,

    // malformed messages
    output logic           upd_error,
    output logic     [3:0] upd_error_code,
    output msg_hdr_t       upd_error_hdr
);

  typedef enum logic [1:0] {
    MODE_HEADER,
    MODE_DATA,
    MODE_DISCARD
  } mode_e;

  localparam int unsigned SKID_DEPTH = 2;

  // Skid buffer
  logic       [  SKID_DEPTH-1:0][UPD_W-1:0] skid_data;
  logic       [  SKID_DEPTH-1:0]            skid_last;
  logic                                     skid_wr_ptr;
  logic                                     skid_rd_ptr;
  logic       [             1:0]            skid_count;
  logic       [             1:0]            skid_count_next;
  logic                                     ready_q;
  logic                                     beat_in;
  logic                                     skid_pop;

  // Decode register
  logic                                     d_valid;
  logic       [       UPD_W-1:0]            d_beat;
  logic                                     d_last;
  upd_error_e                               d_error;
  logic                                     d_part_ok;
  logic       [     STAGE_W-1:0]            d_stage;
  upd_error_e                               head_error;
  logic                                     head_part_ok;
  logic       [     STAGE_W-1:0]            head_stage;
  /* verilator lint_off UNUSEDSIGNAL */
  msg_hdr_t                                 d_hdr;  // aux is checked by no rule
  /* verilator lint_on UNUSEDSIGNAL */

  // Message state
  mode_e                                    mode_q;
  logic                                     in_commit_q;
  msg_e                                     kind_q;
  table_e                                   table_q;
  logic       [      ADDR_W-1:0]            addr_q;
  logic       [      BEAT_W-1:0]            beats_m1_q;
  logic       [      BEAT_W-1:0]            beat_q;
  logic       [     COUNT_W-1:0]            count_q;
  logic       [     COUNT_W-1:0]            words_left_q;
  logic       [      PART_W-1:0]            parts_left_q;
  logic       [      PART_W-1:0]            part_index_q;
  logic       [PART_COUNT_W-1:0]            commit_size_q;
  logic       [       UPD_W-1:0]            message_hdr_q;
  logic       [   BEATS_MAX-1:0][UPD_W-1:0] assembly_q;

  // Batch counts
  logic       [             3:0]            batch_errors_q;
  logic                                     batch_aborted_q;
  logic       [             7:0]            batch_unsupported_q;

  // Beat decisions
  logic                                     consume;
  logic                                     stall;
  logic                                     word_end;
  logic                                     expected_last;
  logic                                     commit_start;
  logic                                     commit_may_end;
  logic                                     shadow_kind;
  logic                                     stream_push;
  logic                                     limit_word;
  logic                                     em_kind;
  logic                                     em_push;
  logic                                     em_stall;
  logic                                     em_over;
  logic                                     flush_needed;
  logic                                     flushed_q;
  logic                                     part_ok;
  logic                                     begin_parts;
  upd_error_e                               header_error;
  logic       [   BEATS_MAX-1:0][UPD_W-1:0] word;

  logic                                     error_now;
  upd_error_e                               error_code_now;
  logic       [       UPD_W-1:0]            error_hdr_now;
  logic                                     commit_end_now;
  logic                                     unsupported_now;
  logic                                     load_message;
  logic                                     load_part;
  logic                                     next_word;
  logic                                     next_part;
  mode_e                                    mode_next;
  logic                                     in_commit_next;

  // Stream input
  assign beat_in = upd_tvalid && upd_tready;
  assign upd_tready = init_done && ready_q;
  assign skid_pop = skid_count != 2'd0 && (!d_valid || consume);
  assign skid_count_next = skid_count + 2'(beat_in) - 2'(skid_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_wr_ptr <= 1'b0;
      skid_rd_ptr <= 1'b0;
      skid_count <= 2'd0;
      ready_q <= 1'b1;
    end else begin
      if (beat_in) skid_wr_ptr <= !skid_wr_ptr;
      if (skid_pop) skid_rd_ptr <= !skid_rd_ptr;
      skid_count <= skid_count_next;
      ready_q <= skid_count_next < 2'(SKID_DEPTH) && !hold_stream;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_in) begin
      skid_data[skid_wr_ptr] <= upd_tdata;
      skid_last[skid_wr_ptr] <= upd_tlast;
    end
  end

  // Header decode
  // Each skid entry gets its own check, and the read pointer picks among the results. Checking
  // the entry picked by the pointer put the wide data mux in front of the whole check.
  upd_error_e entry_error[SKID_DEPTH];
  logic [SKID_DEPTH-1:0] entry_part_ok;
  logic [SKID_DEPTH-1:0][STAGE_W-1:0] entry_stage;

  for (genvar entry = 0; entry < SKID_DEPTH; entry++) begin : g_header_check
    ar_upd_header_check #(
        .TABLE_SHIFT(TABLE_SHIFT)
    ) u_header_check (
        .hdr    (msg_hdr_t'(skid_data[entry])),
        .error  (entry_error[entry]),
        .part_ok(entry_part_ok[entry]),
        .stage  (entry_stage[entry])
    );
  end

  assign head_error   = entry_error[skid_rd_ptr];
  assign head_part_ok = entry_part_ok[skid_rd_ptr];
  assign head_stage   = entry_stage[skid_rd_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
    end else if (skid_pop) begin
      d_valid <= 1'b1;
    end else if (consume) begin
      d_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_pop) begin
      d_beat <= skid_data[skid_rd_ptr];
      d_last <= skid_last[skid_rd_ptr];
      d_error <= head_error;
      d_part_ok <= head_part_ok;
      d_stage <= head_stage;
    end
  end

  assign d_hdr = msg_hdr_t'(d_beat);
  assign drained = skid_count == 2'd0 && !d_valid;

  // Flow control
  assign word_end = beat_q == beats_m1_q;
  assign expected_last = word_end && words_left_q == '0 && (!in_commit_q || parts_left_q == '0);
  assign shadow_kind = kind_q inside {MSG_WRITE, MSG_BURST, MSG_FILL};
  assign commit_start = mode_q == MODE_HEADER && !in_commit_q && d_hdr.kind == MSG_COMMIT;
  assign limit_word = table_q == TBL_EM_LIMIT;
  assign stream_push = mode_q == MODE_DATA && !in_commit_q && shadow_kind && !limit_word &&
      word_end && d_last == expected_last;

  // Exact-match messages and limit words go to the insert engine instead
  assign em_kind = kind_q inside {MSG_EM_INSERT, MSG_EM_DELETE, MSG_EM_REPAIR};
  assign em_push = mode_q == MODE_DATA && !in_commit_q && word_end && d_last == expected_last &&
      ((EM_ENABLE && em_kind) || (shadow_kind && limit_word));
  assign em_stall = em_push && !em.ready;

  // A commit waits for the engine, and its writes count against the wave
  assign em_over = em.overflow ||
      (COUNT_W + 1)'(d_hdr.count) + (COUNT_W + 1)'(em.parts) > (COUNT_W + 1)'(MAX_WAVE);
  assign header_error = (commit_start && d_error == UPD_OK && em_over) ? UPD_ERR_COMMIT : d_error;
  assign flush_needed = commit_start && header_error == UPD_OK && em.parts != '0 && !flushed_q;
  assign em.flush = d_valid && flush_needed && em.idle;
  assign part_ok = d_part_ok && d_hdr.table_id != TBL_EM_LIMIT;

  // A beat that may end a commit waits for the wave before it to be pushed
  always_comb begin
    commit_may_end = 1'b0;
    if (mode_q == MODE_HEADER && in_commit_q) commit_may_end = !part_ok || d_last;
    else if (mode_q == MODE_DATA && in_commit_q) commit_may_end = d_last || expected_last;
    else if (commit_start) commit_may_end = header_error != UPD_OK || d_hdr.count == '0 || d_last;
  end

  assign stall = (commit_start && !record_free) || (commit_may_end && wave_busy) ||
      (stream_push && !stream_room) || em_stall || (commit_start && (!em.idle || flush_needed));
  assign consume = d_valid && !stall;

  // Word assembly, zero above the current beat
  always_comb begin
    for (int unsigned lane = 0; lane < BEATS_MAX; lane++) begin
      if (lane == 32'(beat_q)) word[lane] = d_beat;
      else if (lane < 32'(beat_q)) word[lane] = assembly_q[lane];
      else word[lane] = '0;
    end
  end

  // The word also loads in a stalled cycle, which repeats the same load later,
  // to keep the stall off this wide enable
  always_ff @(posedge clk) begin
    if (d_valid && mode_q == MODE_DATA) assembly_q <= word;
  end

  // Message state machine
  always_comb begin
    mode_next       = mode_q;
    in_commit_next  = in_commit_q;
    error_now       = 1'b0;
    error_code_now  = UPD_OK;
    error_hdr_now   = message_hdr_q;
    commit_end_now  = 1'b0;
    unsupported_now = 1'b0;
    load_message    = 1'b0;
    load_part       = 1'b0;
    next_word       = 1'b0;
    next_part       = 1'b0;
    begin_parts     = 1'b0;

    case (mode_q)
      MODE_HEADER: begin
        if (in_commit_q) begin
          if (!part_ok || d_last) begin
            error_now      = 1'b1;
            error_code_now = part_ok ? UPD_ERR_EARLY : UPD_ERR_PART;
            commit_end_now = 1'b1;
            in_commit_next = 1'b0;
            mode_next      = d_last ? MODE_HEADER : MODE_DISCARD;
          end else begin
            load_part = 1'b1;
            mode_next = MODE_DATA;
          end
        end else begin
          error_hdr_now = d_beat;
          if (header_error != UPD_OK) begin
            error_now      = 1'b1;
            error_code_now = header_error;
            commit_end_now = d_hdr.kind == MSG_COMMIT;
            mode_next      = d_last ? MODE_HEADER : MODE_DISCARD;
          end else if (d_hdr.kind == MSG_COMMIT) begin
            if (d_hdr.count == '0) begin
              commit_end_now = 1'b1;
              error_now      = !d_last;
              error_code_now = UPD_ERR_NO_LAST;
              mode_next      = d_last ? MODE_HEADER : MODE_DISCARD;
            end else if (d_last) begin
              commit_end_now = 1'b1;
              error_now      = 1'b1;
              error_code_now = UPD_ERR_EARLY;
            end else begin
              begin_parts    = 1'b1;
              in_commit_next = 1'b1;
            end
          end else if (d_last) begin
            error_now      = 1'b1;
            error_code_now = UPD_ERR_EARLY;
          end else begin
            load_message = 1'b1;
            mode_next    = MODE_DATA;
          end
        end
      end

      MODE_DATA: begin
        if (d_last != expected_last) begin
          error_now      = 1'b1;
          error_code_now = d_last ? UPD_ERR_EARLY : UPD_ERR_NO_LAST;
          commit_end_now = in_commit_q;
          in_commit_next = 1'b0;
          mode_next      = d_last ? MODE_HEADER : MODE_DISCARD;
        end else if (word_end) begin
          next_word = 1'b1;
          if (in_commit_q) begin
            next_part      = 1'b1;
            commit_end_now = expected_last;
            in_commit_next = !expected_last;
            mode_next      = MODE_HEADER;
          end else begin
            unsupported_now = !shadow_kind && !EM_ENABLE;
            if (expected_last) mode_next = MODE_HEADER;
          end
        end
      end

      default: begin
        if (d_last) mode_next = MODE_HEADER;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_q <= MODE_HEADER;
      in_commit_q <= 1'b0;
      beat_q <= '0;
      parts_left_q <= '0;
      part_index_q <= '0;
      batch_errors_q <= '0;
      batch_aborted_q <= 1'b0;
      batch_unsupported_q <= '0;
    end else if (consume) begin
      mode_q <= mode_next;
      in_commit_q <= in_commit_next;

      if (mode_q != MODE_DATA || word_end || error_now) beat_q <= '0;
      else beat_q <= beat_q + 1'b1;

      if (begin_parts) begin
        parts_left_q <= PART_W'(d_hdr.count - 1'b1);
        part_index_q <= PART_W'(em.parts);
      end else if (next_part) begin
        parts_left_q <= parts_left_q - 1'b1;
        part_index_q <= part_index_q + 1'b1;
      end

      if (commit_end_now) begin
        batch_errors_q <= '0;
        batch_aborted_q <= 1'b0;
        batch_unsupported_q <= '0;
      end else begin
        if (error_now) begin
          batch_aborted_q <= 1'b1;
          if (batch_errors_q != 4'(ERROR_COUNT_MAX)) batch_errors_q <= batch_errors_q + 1'b1;
        end
        if (unsupported_now && batch_unsupported_q != 8'(UNSUPPORTED_MAX)) begin
          batch_unsupported_q <= batch_unsupported_q + 1'b1;
        end
      end
    end
  end

  // Message fields
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kind_q <= MSG_WRITE;
      beats_m1_q <= '0;
      words_left_q <= '0;
      commit_size_q <= '0;
    end else if (consume) begin
      if (load_message || load_part) begin
        kind_q <= load_part ? MSG_WRITE : d_hdr.kind;
        beats_m1_q <= d_hdr.beats_m1;
        words_left_q <= (load_message && d_hdr.kind == MSG_BURST) ? d_hdr.count : '0;
      end else if (next_word && !in_commit_q) begin
        words_left_q <= words_left_q - 1'b1;
      end
      if (begin_parts) commit_size_q <= PART_COUNT_W'(d_hdr.count) + PART_COUNT_W'(em.parts);
    end
  end

  always_ff @(posedge clk) begin
    if (consume) begin
      if (load_message || load_part) begin
        table_q <= d_hdr.table_id;
        addr_q  <= d_hdr.addr;
        count_q <= d_hdr.count;
      end else if (next_word && !in_commit_q) begin
        addr_q <= addr_q + 1'b1;
      end
      if (mode_q == MODE_HEADER && !in_commit_q) message_hdr_q <= d_beat;
    end
  end

  // Shadow operations
  assign stream_valid = consume && stream_push;

  always_comb begin
    stream_op = '0;
    stream_op.kind = kind_q == MSG_FILL ? OP_FILL : OP_WRITE;
    stream_op.table_id = table_q;
    stream_op.addr = addr_q;
    stream_op.count_m1 = kind_q == MSG_FILL ? count_q : '0;
    stream_op.data = word;
  end

  // Commit parts
  // Like the assembly, a part is also written in a stalled cycle, to the same
  // entry with the same word
  assign part_write  = d_valid && next_part;
  assign part_index  = part_index_q;
  assign part_table  = table_q;
  assign part_addr   = addr_q;
  assign part_data   = word;
  assign sort_insert = consume && load_part;
  assign sort_stage  = d_stage;

  // The engine's writes were put in the buffer at the flush, so the sort is
  // cleared here only when there are none
  assign sort_clear  = em.flush || (consume && begin_parts && em.parts == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushed_q <= 1'b0;
    end else if (consume) begin
      flushed_q <= 1'b0;
    end else if (em.flush) begin
      flushed_q <= 1'b1;
    end
  end

  // Exact-match message fields
  assign em.valid = d_valid && em_push;
  assign em.kind = limit_word ? EMR_LIMIT : kind_q == MSG_EM_DELETE ? EMR_DELETE :
      kind_q == MSG_EM_REPAIR ? EMR_REPAIR : EMR_INSERT;
  assign em.key = KEY_W'(word);
  assign em.result = leaf_res_t'(word[EM_INSERT_BEATS-1][LEAF_RES_W-1:0]);
  assign em.table_sel = message_hdr_q[EM_TABLE_W-1:0];
  assign em.addr = addr_q[EM_LOG2-1:0];
  assign em.limit = em_limit_t'(word[0][$bits(em_limit_t)-1:0]);
  assign em.limit_last = addr_q[EM_CLASS_W-1:0] +
      ((kind_q == MSG_FILL) ? count_q[EM_CLASS_W-1:0] : '0);

  // An insert carries its class and width in its last beat, a delete in aux
  always_comb begin
    if (kind_q == MSG_EM_INSERT) begin
      em.key_class = word[EM_INSERT_BEATS-1][LEAF_RES_W+:EM_CLASS_W];
      em.wide = word[EM_INSERT_BEATS-1][LEAF_RES_W+EM_CLASS_W];
    end else begin
      em.key_class = message_hdr_q[EM_CLASS_W-1:0];
      em.wide = message_hdr_q[EM_CLASS_W];
    end
  end

  assign em.batch_end = commit_done;
  assign em.aborted = commit_aborted;

  // End of a commit
  assign commit_done = consume && commit_end_now;
  assign commit_aborted = batch_aborted_q || error_now;
  assign commit_writes = commit_aborted ? '0 : in_commit_q ? commit_size_q : PART_COUNT_W'(em.parts);
  assign commit_unsupported = batch_unsupported_q;

  always_comb begin
    commit_errors = batch_errors_q;
    if (error_now && batch_errors_q != 4'(ERROR_COUNT_MAX)) commit_errors = batch_errors_q + 1'b1;
  end

  // Error report
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upd_error <= 1'b0;
    end else begin
      upd_error <= consume && error_now;
    end
  end

  always_ff @(posedge clk) begin
    if (consume && error_now) begin
      upd_error_code <= error_code_now;
      upd_error_hdr  <= msg_hdr_t'(error_hdr_now);
    end
  end

endmodule
