// The in-place writes that the exact-match messages of the batch being parsed
// will publish through its commit: table slots (publish or clear) and stash
// valid bits. A write to a slot that is already listed replaces the listed
// data, so each slot appears once and the list also serves as the lock table
// of the batch. Entries are appended and only leave together, so the valid
// entries are always 0 to count - 1.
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

    // table slot queries, one index per table
    input  logic      [NUM_EM_TABLES-1:0][EM_LOG2-1:0] query_index,
    output logic      [NUM_EM_TABLES-1:0]              query_hit,
    output em_entry_t [NUM_EM_TABLES-1:0]              query_entry,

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

    output logic [LIST_COUNT_W-1:0] count,
    output logic                    overflow
);

  logic      [DEPTH-1:0]                 valid_q;
  logic      [DEPTH-1:0]                 stash_q;
  logic      [DEPTH-1:0][EM_TABLE_W-1:0] table_q;
  logic      [DEPTH-1:0][   EM_LOG2-1:0] index_q;
  em_entry_t [DEPTH-1:0]                 entry_q;
  logic      [DEPTH-1:0]                 abort_clear_q;
  logic      [DEPTH-1:0]                 same_slot;
  logic                                  merge;
  logic                                  full;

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
      valid_q  <= '0;
      count    <= '0;
      overflow <= 1'b0;
    end else if (clear) begin
      valid_q  <= '0;
      count    <= '0;
      overflow <= 1'b0;
    end else if (write && !merge) begin
      if (full) begin
        overflow <= 1'b1;
      end else begin
        valid_q[count[PTR_W-1:0]] <= 1'b1;
        count <= count + 1'b1;
      end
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

  // Queries
  always_comb begin
    query_hit   = '0;
    query_entry = '0;
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        if (valid_q[entry] && !stash_q[entry] && table_q[entry] == EM_TABLE_W'(t) &&
            index_q[entry] == query_index[t]) begin
          query_hit[t]   = 1'b1;
          query_entry[t] = entry_q[entry];
        end
      end
    end
  end

  always_comb begin
    stash_listed = '0;
    stash_bit    = '0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (valid_q[entry] && stash_q[entry]) begin
        stash_listed[index_q[entry][STASH_INDEX_W-1:0]] = 1'b1;
        stash_bit[index_q[entry][STASH_INDEX_W-1:0]]    = entry_q[entry].key[0];
      end
    end
  end

  assign read_stash       = stash_q[read_ptr];
  assign read_table       = table_q[read_ptr];
  assign read_index       = index_q[read_ptr];
  assign read_entry       = entry_q[read_ptr];
  assign read_abort_clear = abort_clear_q[read_ptr];

endmodule
