// Slot index of a key in each exact-match table
module ar_cuckoo_hash
  import ar_pkg::*;
#(
    parameter int unsigned INDEX_W = EM_LOG2
) (
    input  logic [        KEY_W-1:0]              key,
    output logic [NUM_EM_TABLES-1:0][INDEX_W-1:0] index
);

  for (genvar t = 0; t < NUM_EM_TABLES; t++) begin : g_table
    // Tables below full depth use only the low bits
    /* verilator lint_off UNUSEDSIGNAL */
    logic [HASH_W-1:0] crc;
    /* verilator lint_on UNUSEDSIGNAL */

    ar_crc16 #(
        .MESSAGE_W(KEY_W),
        .POLY     (POLY_EM[t])
    ) u_crc (
        .message(key),
        .crc    (crc)
    );

    assign index[t] = crc[INDEX_W-1:0];
  end

endmodule
