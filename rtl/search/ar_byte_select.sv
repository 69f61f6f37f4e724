// Key bytes picked from the header vector by per-byte selectors
module ar_byte_select
  import ar_pkg::*;
(
    input  logic [    HDR_W-1:0]                 hdr,
    input  logic [KEY_BYTES-1:0][BYTE_SEL_W-1:0] sel,
    output logic [    KEY_W-1:0]                 key
);

  localparam int unsigned SEL_RANGE = 1 << BYTE_SEL_W;

  // Selector values from HDR_BYTES up read a zero byte
  logic [7:0] hdr_byte[SEL_RANGE];

  for (genvar i = 0; i < SEL_RANGE; i++) begin : g_hdr_byte
    if (i < HDR_BYTES) begin : g_used
      assign hdr_byte[i] = hdr[HDR_W-1-8*i-:8];
    end else begin : g_zero
      assign hdr_byte[i] = '0;
    end
  end

  for (genvar j = 0; j < KEY_BYTES; j++) begin : g_key_byte
    assign key[KEY_W-1-8*j-:8] = hdr_byte[sel[j]];
  end

endmodule
