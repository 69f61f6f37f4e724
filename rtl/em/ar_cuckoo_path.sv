// Entries the walk has chosen to move, in walk order. A walk's first entry is
// the occupant of one of the new key's own slots, and entry j moves into the
// slot of entry j + 1. A double-width key that needs two slots runs two walks,
// and the second walk's entries follow the first's. A half keeps its partner's
// slot and word, because the move rewrites the partner's link.
//
// The path query answers for every slot that the planned moves write: the
// entries' slots, the partners of the halves and the free end of a finished
// first walk. A later step may neither end in nor move any of them.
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
    // the partner word of a half, read by the walk
    input em_entry_t push_partner,

    // the free end of the first of two walks
    input logic                  block,
    input logic [EM_TABLE_W-1:0] block_table,
    input logic [   EM_LOG2-1:0] block_index,

    input  logic      [     PTR_W-1:0] read_ptr,
    output em_entry_t                  read_entry,
    output logic      [EM_TABLE_W-1:0] read_table,
    output logic      [   EM_LOG2-1:0] read_index,
    output logic                       read_half,
    output em_entry_t                  read_partner,

    // slots already written by the planned moves, one index per table
    input  logic [NUM_EM_TABLES-1:0][EM_LOG2-1:0] query_index,
    output logic [NUM_EM_TABLES-1:0]              query_hit
);

  localparam int unsigned SLOTS = 2 * MAX_KICK + 1;

  logic      [     MAX_KICK-1:0]                 valid_q;
  em_entry_t [     MAX_KICK-1:0]                 entry_q;
  logic      [     MAX_KICK-1:0][EM_TABLE_W-1:0] table_q;
  logic      [     MAX_KICK-1:0][   EM_LOG2-1:0] index_q;
  em_entry_t [     MAX_KICK-1:0]                 partner_q;
  logic                                          block_valid_q;
  logic      [   EM_TABLE_W-1:0]                 block_table_q;
  logic      [      EM_LOG2-1:0]                 block_index_q;
  logic      [          PTR_W:0]                 length_q;

  logic      [        SLOTS-1:0]                 slot_valid;
  logic      [        SLOTS-1:0][EM_TABLE_W-1:0] slot_table;
  logic      [        SLOTS-1:0][   EM_LOG2-1:0] slot_index;
  logic      [NUM_EM_TABLES-1:0][     SLOTS-1:0] query_match;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      length_q <= '0;
      block_valid_q <= 1'b0;
    end else if (clear) begin
      valid_q <= '0;
      length_q <= '0;
      block_valid_q <= 1'b0;
    end else begin
      if (push && length_q != (PTR_W + 1)'(MAX_KICK)) begin
        valid_q[length_q[PTR_W-1:0]] <= 1'b1;
        length_q <= length_q + 1'b1;
      end
      if (block) block_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push && length_q != (PTR_W + 1)'(MAX_KICK)) begin
      entry_q[length_q[PTR_W-1:0]]   <= push_entry;
      table_q[length_q[PTR_W-1:0]]   <= push_table;
      index_q[length_q[PTR_W-1:0]]   <= push_index;
      partner_q[length_q[PTR_W-1:0]] <= push_partner;
    end
    if (block) begin
      block_table_q <= block_table;
      block_index_q <= block_index;
    end
  end

  assign read_entry   = entry_q[read_ptr];
  assign read_table   = table_q[read_ptr];
  assign read_index   = index_q[read_ptr];
  assign read_half    = entry_q[read_ptr].side.wide;
  assign read_partner = partner_q[read_ptr];

  // Entry slots, partner slots of halves, and the blocked free end
  always_comb begin
    for (int unsigned entry = 0; entry < MAX_KICK; entry++) begin
      slot_valid[entry] = valid_q[entry];
      slot_table[entry] = table_q[entry];
      slot_index[entry] = index_q[entry];
      slot_valid[MAX_KICK+entry] = valid_q[entry] && entry_q[entry].side.wide;
      slot_table[MAX_KICK+entry] = entry_q[entry].side.partner_table;
      slot_index[MAX_KICK+entry] = entry_q[entry].side.partner_index;
    end
    slot_valid[SLOTS-1] = block_valid_q;
    slot_table[SLOTS-1] = block_table_q;
    slot_index[SLOTS-1] = block_index_q;
  end

  ar_cuckoo_slot_query #(
      .DEPTH(SLOTS)
  ) u_query (
      .valid      (slot_valid),
      .table_sel  (slot_table),
      .index      (slot_index),
      .query_index(query_index),
      .match      (query_match)
  );

  for (genvar t = 0; t < NUM_EM_TABLES; t++) begin : g_hit
    assign query_hit[t] = |query_match[t];
  end

endmodule
