// Entries of a slot list that match one slot index per table
module ar_cuckoo_slot_query
  import ar_pkg::*;
#(
    parameter int unsigned DEPTH = 16
) (
    input logic [DEPTH-1:0]                 valid,
    input logic [DEPTH-1:0][EM_TABLE_W-1:0] table_sel,
    input logic [DEPTH-1:0][   EM_LOG2-1:0] index,

    input  logic [NUM_EM_TABLES-1:0][EM_LOG2-1:0] query_index,
    output logic [NUM_EM_TABLES-1:0][  DEPTH-1:0] match
);

  always_comb begin
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        match[t][entry] = valid[entry] && table_sel[entry] == EM_TABLE_W'(t) &&
            index[entry] == query_index[t];
      end
    end
  end

endmodule
