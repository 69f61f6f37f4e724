// Entries the walk has chosen to move, in walk order. Slot 0 is the occupant
// of the new key's own slot, and entry j moves into the slot of entry j + 1.
module ar_cuckoo_path
  import ar_pkg::*;
#(
    localparam int unsigned PTR_W = $clog2(MAX_KICK)
) (
    input logic clk,
    input logic rst_n,

    input logic clear,
    input logic push,
    input em_entry_t push_entry,
    input logic [EM_TABLE_W-1:0] push_table,
    input logic [EM_LOG2-1:0] push_index,

    input  logic      [     PTR_W-1:0] read_ptr,
    output em_entry_t                  read_entry,
    output logic      [EM_TABLE_W-1:0] read_table,
    output logic      [   EM_LOG2-1:0] read_index,

    // slots already on the path, one index per table
    input  logic [NUM_EM_TABLES-1:0][EM_LOG2-1:0] query_index,
    output logic [NUM_EM_TABLES-1:0]              query_hit
);

  logic      [     MAX_KICK-1:0]                 valid_q;
  em_entry_t [     MAX_KICK-1:0]                 entry_q;
  logic      [     MAX_KICK-1:0][EM_TABLE_W-1:0] table_q;
  logic      [     MAX_KICK-1:0][   EM_LOG2-1:0] index_q;
  logic      [          PTR_W:0]                 length_q;
  logic      [NUM_EM_TABLES-1:0][  MAX_KICK-1:0] query_match;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q  <= '0;
      length_q <= '0;
    end else if (clear) begin
      valid_q  <= '0;
      length_q <= '0;
    end else if (push && length_q != (PTR_W + 1)'(MAX_KICK)) begin
      valid_q[length_q[PTR_W-1:0]] <= 1'b1;
      length_q <= length_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push && length_q != (PTR_W + 1)'(MAX_KICK)) begin
      entry_q[length_q[PTR_W-1:0]] <= push_entry;
      table_q[length_q[PTR_W-1:0]] <= push_table;
      index_q[length_q[PTR_W-1:0]] <= push_index;
    end
  end

  assign read_entry = entry_q[read_ptr];
  assign read_table = table_q[read_ptr];
  assign read_index = index_q[read_ptr];

  ar_cuckoo_slot_query #(
      .DEPTH(MAX_KICK)
  ) u_query (
      .valid      (valid_q),
      .table_sel  (table_q),
      .index      (index_q),
      .query_index(query_index),
      .match      (query_match)
  );

  for (genvar t = 0; t < NUM_EM_TABLES; t++) begin : g_hit
    assign query_hit[t] = |query_match[t];
  end

endmodule
