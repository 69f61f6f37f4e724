// The in-place writes that the exact-match messages of the batch being parsed
// will publish through its commit: table slots (publish or clear) and stash
// valid bits. A write to a slot that is already listed replaces the listed
// data, so each slot appears once and the list also serves as the lock table
// of the batch. Entries are appended and only leave together, so the valid
// entries are always 0 to count - 1. The engine lists a message only when all
// of its writes fit, so a write never finds the list full.
module ar_cuckoo_pending
  import ar_pkg::*;
#(
    parameter int unsigned DEPTH = MAX_WAVE,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned LIST_COUNT_W = PTR_W + 1
) (
    input logic clk,
    input logic rst_n,

    // merge or append
    input logic                       write,
    input logic                       write_stash,
    input logic      [EM_TABLE_W-1:0] write_table,
    input logic      [   EM_LOG2-1:0] write_index,
    input em_entry_t                  write_entry,
    input logic                       write_abort_clear,

    input logic clear,

    // table slot queries of the walk, one index per table
    input  logic [NUM_EM_TABLES-1:0][EM_LOG2-1:0] query_index,
    output logic [NUM_EM_TABLES-1:0]              query_hit,

    // the message's own slots, answered a cycle later
    input  logic      [NUM_EM_TABLES-1:0][EM_LOG2-1:0] home_index,
    output logic      [NUM_EM_TABLES-1:0]              home_hit_q,
    output em_entry_t [NUM_EM_TABLES-1:0]              home_entry_q,

    // stash entries with a listed valid bit
    output logic [STASH_DEPTH-1:0] stash_listed,
    output logic [STASH_DEPTH-1:0] stash_bit,

    // one entry by position, for the flush and the abort clean-up
    input  logic      [     PTR_W-1:0] read_ptr,
    output logic                       read_stash,
    output logic      [EM_TABLE_W-1:0] read_table,
    output logic      [   EM_LOG2-1:0] read_index,
    output em_entry_t                  read_entry,
    output logic                       read_abort_clear,

    output logic [LIST_COUNT_W-1:0] count
);

  logic      [        DEPTH-1:0]                 valid_q;
  logic      [        DEPTH-1:0]                 stash_q;
  logic      [        DEPTH-1:0][EM_TABLE_W-1:0] table_q;
  logic      [        DEPTH-1:0][   EM_LOG2-1:0] index_q;
  em_entry_t [        DEPTH-1:0]                 entry_q;
  logic      [        DEPTH-1:0]                 abort_clear_q;
  logic      [        DEPTH-1:0]                 same_slot;
  logic      [NUM_EM_TABLES-1:0][     DEPTH-1:0] query_match;
  logic      [NUM_EM_TABLES-1:0][     DEPTH-1:0] home_match;
  em_entry_t [NUM_EM_TABLES-1:0]                 home_entry;
  logic                                          merge;
  logic                                          full;

  // Slot already listed
  always_comb begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      same_slot[entry] = valid_q[entry] && stash_q[entry] == write_stash &&
          index_q[entry] == write_index && (write_stash || table_q[entry] == write_table);
    end
  end

  assign merge = |same_slot;
  assign full  = count == LIST_COUNT_W'(DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      count   <= '0;
    end else if (clear) begin
      valid_q <= '0;
      count   <= '0;
    end else if (write && !merge && !full) begin
      valid_q[count[PTR_W-1:0]] <= 1'b1;
      count <= count + 1'b1;
    end
  end

  // A merge keeps the abort clean-up flag of the first write to the slot
  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (write && same_slot[entry]) begin
        entry_q[entry] <= write_entry;
        abort_clear_q[entry] <= abort_clear_q[entry] || write_abort_clear;
      end
    end
    if (write && !merge && !full) begin
      stash_q[count[PTR_W-1:0]] <= write_stash;
      table_q[count[PTR_W-1:0]] <= write_table;
      index_q[count[PTR_W-1:0]] <= write_index;
      entry_q[count[PTR_W-1:0]] <= write_entry;
      abort_clear_q[count[PTR_W-1:0]] <= write_abort_clear;
    end
  end

  // Slot queries, stash entries left out
  ar_cuckoo_slot_query #(
      .DEPTH(DEPTH)
  ) u_query (
      .valid      (valid_q & ~stash_q),
      .table_sel  (table_q),
      .index      (index_q),
      .query_index(query_index),
      .match      (query_match)
  );

  ar_cuckoo_slot_query #(
      .DEPTH(DEPTH)
  ) u_home_query (
      .valid      (valid_q & ~stash_q),
      .table_sel  (table_q),
      .index      (index_q),
      .query_index(home_index),
      .match      (home_match)
  );

  for (genvar t = 0; t < NUM_EM_TABLES; t++) begin : g_hit
    assign query_hit[t] = |query_match[t];
  end

  // A slot is listed at most once, so the home entry is an OR over the
  // one-hot match instead of a priority chain through the list
  always_comb begin
    home_entry = '0;
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        home_entry[t] = home_entry[t] | (entry_q[entry] & {EM_ENTRY_W{home_match[t][entry]}});
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      home_hit_q[t] <= |home_match[t];
    end
    home_entry_q <= home_entry;
  end

  // Stash bits are kept decoded beside the list, so that the stash lookup
  // starts at a register instead of behind a decoder per list entry
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      stash_listed <= '0;
      stash_bit    <= '0;
    end else if (write && write_stash && (merge || !full)) begin
      stash_listed[write_index[STASH_INDEX_W-1:0]] <= 1'b1;
      stash_bit[write_index[STASH_INDEX_W-1:0]]    <= write_entry.key[0];
    end
  end

  assign read_stash       = stash_q[read_ptr];
  assign read_table       = table_q[read_ptr];
  assign read_index       = index_q[read_ptr];
  assign read_entry       = entry_q[read_ptr];
  assign read_abort_clear = abort_clear_q[read_ptr];

endmodule
