// Slots whose commit has been parsed but has not completed in both lanes yet.
// Commits complete in order, so the entries form a ring that we fill at the
// flush of each commit and empty by sequence number when its record lands.
module ar_cuckoo_locks
  import ar_pkg::*;
#(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned SEQ_W = 5,
    localparam int unsigned RING_COUNT_W = $clog2(DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                  push,
    input logic [EM_TABLE_W-1:0] push_table,
    input logic [   EM_LOG2-1:0] push_index,
    input logic [     SEQ_W-1:0] push_seq,

    input logic             landed,
    input logic [SEQ_W-1:0] landed_seq,

    input  logic [NUM_EM_TABLES-1:0][EM_LOG2-1:0] query_index,
    output logic [NUM_EM_TABLES-1:0]              query_hit,

    // the message's own slots, as the ring stands after this cycle's release
    input  logic [NUM_EM_TABLES-1:0][EM_LOG2-1:0] home_index,
    output logic [NUM_EM_TABLES-1:0]              home_hit_q,

    output logic [RING_COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic [        DEPTH-1:0]                 valid_q;
  logic [        DEPTH-1:0][EM_TABLE_W-1:0] table_q;
  logic [        DEPTH-1:0][   EM_LOG2-1:0] index_q;
  logic [        DEPTH-1:0][     SEQ_W-1:0] seq_q;
  logic [        PTR_W-1:0]                 write_ptr;
  logic [        DEPTH-1:0]                 release_now;
  logic [ RING_COUNT_W-1:0]                 released;
  logic [NUM_EM_TABLES-1:0][     DEPTH-1:0] query_match;
  logic [NUM_EM_TABLES-1:0][     DEPTH-1:0] home_match;

  // Entries of the commit that landed
  always_comb begin
    released = '0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      release_now[entry] = landed && valid_q[entry] && seq_q[entry] == landed_seq;
      released += RING_COUNT_W'(release_now[entry]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q   <= '0;
      write_ptr <= '0;
      count     <= '0;
    end else begin
      valid_q <= valid_q & ~release_now;
      if (push) begin
        valid_q[write_ptr] <= 1'b1;
        write_ptr <= write_ptr + 1'b1;
      end
      count <= count + RING_COUNT_W'(push) - released;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      table_q[write_ptr] <= push_table;
      index_q[write_ptr] <= push_index;
      seq_q[write_ptr]   <= push_seq;
    end
  end

  // Slot queries
  ar_cuckoo_slot_query #(
      .DEPTH(DEPTH)
  ) u_query (
      .valid      (valid_q),
      .table_sel  (table_q),
      .index      (index_q),
      .query_index(query_index),
      .match      (query_match)
  );

  ar_cuckoo_slot_query #(
      .DEPTH(DEPTH)
  ) u_home_query (
      .valid      (valid_q & ~release_now),
      .table_sel  (table_q),
      .index      (index_q),
      .query_index(home_index),
      .match      (home_match)
  );

  // The home step pushes nothing, so this equals a query of the next cycle
  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      home_hit_q[t] <= |home_match[t];
    end
  end

  for (genvar t = 0; t < NUM_EM_TABLES; t++) begin : g_hit
    assign query_hit[t] = |query_match[t];
  end

endmodule
