// Field window of the ACL key: sixteen bytes from a one-hot first byte
module ar_acl_window
  import ar_pkg::*;
(
    input  logic [    KEY_W-1:0] key,
    input  logic [KEY_BYTES-1:0] first,
    output logic [        127:0] window
);

  localparam int unsigned WINDOW_BYTES = 16;

  // Byte k of the window is key byte first + k, and bytes past the key read as zero. The one-hot
  // select makes each output byte a flat AND-OR, because the offset is decoded a cycle early.
  always_comb begin
    window = '0;
    for (int unsigned k = 0; k < WINDOW_BYTES; k++) begin
      for (int unsigned offset = 0; offset + k < KEY_BYTES; offset++) begin
        window[127-8*k-:8] |= first[offset] ? key[KEY_W-1-8*(offset+k)-:8] : 8'h00;
      end
    end
  end

endmodule
