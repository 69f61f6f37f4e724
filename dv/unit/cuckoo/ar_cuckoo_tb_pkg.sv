// Helpers of the insert engine testbench: random numbers and the slot hash
package ar_cuckoo_tb_pkg;
  import ar_pkg::*;

  localparam int unsigned TB_TABLE_SHIFT = 6;
  localparam int unsigned TB_INDEX_W = EM_LOG2 - TB_TABLE_SHIFT;
  localparam int unsigned TB_DEPTH = 1 << TB_INDEX_W;
  localparam int unsigned TB_SLOTS = NUM_EM_TABLES * TB_DEPTH;

  // Random numbers with this bench's salt
  class prng extends ar_tb_prng_pkg::prng;
    function new(int unsigned seed);
      super.new(seed, 32'h51ed270b);
    endfunction
  endclass

  // CRC-16 bit by bit, most significant message bit first, as the
  // specification states it
  function automatic logic [HASH_W-1:0] crc16(logic [KEY_W-1:0] message, logic [HASH_W-1:0] poly);
    logic [HASH_W-1:0] crc = '0;
    for (int index = KEY_W - 1; index >= 0; index--) begin
      logic feedback = crc[HASH_W-1] ^ message[index];
      crc = {crc[HASH_W-2:0], 1'b0};
      if (feedback) crc ^= poly;
    end
    return crc;
  endfunction

  function automatic int unsigned slot_of(logic [KEY_W-1:0] key, int unsigned table_id);
    return int'(crc16(key, POLY_EM[table_id]) & 16'(TB_DEPTH - 1));
  endfunction

endpackage
