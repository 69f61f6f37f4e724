// Batch bookkeeping of the insert engine: the pending list of the batch being
// parsed, the locks of commits still landing, the commit sequence numbers and
// the commit parts read out of the list at a flush.
module ar_cuckoo_batch
  import ar_pkg::*;
  import ar_upd_pkg::*;
#(
    parameter int unsigned SEQ_W = 5,
    localparam int unsigned LOCK_DEPTH = 2 * MAX_WAVE,
    localparam int unsigned LOCK_COUNT_W = $clog2(LOCK_DEPTH) + 1,
    localparam int unsigned PEND_PTR_W = $clog2(MAX_WAVE),
    localparam int unsigned PEND_COUNT_W = PEND_PTR_W + 1
) (
    input logic clk,
    input logic rst_n,

    // list writes of a message
    input logic                       write,
    input logic                       write_stash,
    input logic      [EM_TABLE_W-1:0] write_table,
    input logic      [   EM_LOG2-1:0] write_index,
    input em_entry_t                  write_entry,
    input logic                       write_abort_clear,
    input logic                       clear,

    // slot queries of the walk, one index per table
    input  logic [NUM_EM_TABLES-1:0][EM_LOG2-1:0] query_index,
    output logic [NUM_EM_TABLES-1:0]              listed_hit,
    output logic [NUM_EM_TABLES-1:0]              lock_hit,

    // queries of the message's own slots, answered a cycle later
    input  logic      [NUM_EM_TABLES-1:0][EM_LOG2-1:0] home_index,
    output logic      [NUM_EM_TABLES-1:0]              home_listed_q,
    output em_entry_t [NUM_EM_TABLES-1:0]              home_entry_q,
    output logic      [NUM_EM_TABLES-1:0]              home_locked_q,

    // one list entry by position
    input  logic [PEND_PTR_W-1:0] read_ptr,
    output logic                  read_stash,
    output logic [EM_TABLE_W-1:0] read_table,
    output logic [   EM_LOG2-1:0] read_index,
    output logic                  read_abort_clear,

    // batch handshake
    input  logic idle,
    input  logic batch_end,
    input  logic aborted,
    input  logic landed,
    input  logic flush,
    output logic publish,
    output logic clear_late,

    output logic [SEQ_W-1:0] commit_seq,
    output logic [SEQ_W-1:0] landed_seq,

    // list as the parser and the stash view see it
    output logic [PEND_COUNT_W-1:0] pend_count,
    output logic [PEND_COUNT_W-1:0] list_count,
    output logic [ STASH_DEPTH-1:0] list_stash,
    output logic [ STASH_DEPTH-1:0] stash_bit,
    output logic [LOCK_COUNT_W-1:0] lock_count,

    // exact-match writes of the commit
    output logic                 part_valid,
    output logic   [ PART_W-1:0] part_index,
    output table_e               part_table,
    output logic   [ ADDR_W-1:0] part_addr,
    output logic   [ NODE_W-1:0] part_data,
    output logic   [STAGE_W-1:0] part_stage
);

  logic [STASH_DEPTH-1:0] stash_listed;
  em_entry_t read_entry;

  ar_cuckoo_pending #(
      .DEPTH(MAX_WAVE)
  ) u_pending (
      .clk              (clk),
      .rst_n            (rst_n),
      .write            (write),
      .write_stash      (write_stash),
      .write_table      (write_table),
      .write_index      (write_index),
      .write_entry      (write_entry),
      .write_abort_clear(write_abort_clear),
      .clear            (clear),
      .query_index      (query_index),
      .query_hit        (listed_hit),
      .home_index       (home_index),
      .home_hit_q       (home_listed_q),
      .home_entry_q     (home_entry_q),
      .stash_listed     (stash_listed),
      .stash_bit        (stash_bit),
      .read_ptr         (read_ptr),
      .read_stash       (read_stash),
      .read_table       (read_table),
      .read_index       (read_index),
      .read_entry       (read_entry),
      .read_abort_clear (read_abort_clear),
      .count            (pend_count)
  );

  ar_cuckoo_locks #(
      .DEPTH(LOCK_DEPTH),
      .SEQ_W(SEQ_W)
  ) u_locks (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (flush && !read_stash),
      .push_table (read_table),
      .push_index (read_index),
      .push_seq   (commit_seq),
      .landed     (landed),
      .landed_seq (landed_seq),
      .query_index(query_index),
      .query_hit  (lock_hit),
      .home_index (home_index),
      .home_hit_q (home_locked_q),
      .count      (lock_count)
  );

  // Commit sequence numbers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_seq <= '0;
      landed_seq <= '0;
    end else begin
      if (batch_end) commit_seq <= commit_seq + 1'b1;
      if (landed) landed_seq <= landed_seq + 1'b1;
    end
  end

  assign publish = idle && batch_end && !aborted;

  // The list is cleared in the cycle after a publish, to keep the parser's
  // consume decision off the list registers. Until then its count and stash
  // bits read as empty. Nothing queries the list in that cycle,
  // because the engine stays idle after a batch end.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_late <= 1'b0;
    end else begin
      clear_late <= publish;
    end
  end

  assign list_count = clear_late ? '0 : pend_count;
  assign list_stash = clear_late ? '0 : stash_listed;

  // Commit parts
  assign part_valid = flush;
  assign part_index = read_ptr;
  assign part_table = read_stash ? TBL_STASH : TBL_EM;
  assign part_addr = read_stash ? ADDR_W'(read_index[STASH_INDEX_W-1:0]) :
      ADDR_W'({read_table, read_index});
  assign part_data = read_stash ? NODE_W'(read_entry.key[0]) : NODE_W'(read_entry);
  assign part_stage = read_stash ? STAGE_W'(ST_STASH) : STAGE_W'(ST_EM);

endmodule
