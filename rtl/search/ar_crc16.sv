// CRC-16 of a fixed-width message as one flat XOR network
module ar_crc16
  import ar_pkg::*;
#(
    parameter int unsigned              MESSAGE_W = 8,
    parameter logic        [HASH_W-1:0] POLY      = 16'h8005
) (
    input logic [MESSAGE_W-1:0] message,
    output logic [HASH_W-1:0] crc
);

  // With a zero start value the CRC is linear in the message, and a message
  // whose only set bit is m[i] leaves POLY stepped i more times through the
  // bit-serial loop. We run that loop once at elaboration to get every tap, so
  // each CRC bit is one XOR tree over its message bits.
  function automatic logic [HASH_W-1:0][MESSAGE_W-1:0] tap_matrix();
    logic [HASH_W-1:0] column;
    tap_matrix = '0;
    column = POLY;
    for (int unsigned i = 0; i < MESSAGE_W; i++) begin
      for (int unsigned o = 0; o < HASH_W; o++) tap_matrix[o][i] = column[o];
      column = {column[HASH_W-2:0], 1'b0} ^ (column[HASH_W-1] ? POLY : '0);
    end
  endfunction

  localparam logic [HASH_W-1:0][MESSAGE_W-1:0] TAPS = tap_matrix();

  for (genvar o = 0; o < HASH_W; o++) begin : g_bit
    assign crc[o] = ^(message & TAPS[o]);
  end

endmodule
