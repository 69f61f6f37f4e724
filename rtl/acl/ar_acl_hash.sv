// ACL field hash: the low bits of CRC-16 over the 32-bit or the 128-bit field
module ar_acl_hash
  import ar_pkg::*;
(
    input  logic [          127:0] window,
    input  logic                   wide,
    output logic [ACL_INDEX_W-1:0] hash
);

  // A child block holds at most 2^7 children, so the upper CRC bits are never used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HASH_W-1:0] narrow_crc;
  logic [HASH_W-1:0] wide_crc;
  /* verilator lint_on UNUSEDSIGNAL */

  ar_crc16 #(
      .MESSAGE_W(32),
      .POLY     (POLY_ACL)
  ) u_narrow_crc (
      .message(window[127:96]),
      .crc    (narrow_crc)
  );

  ar_crc16 #(
      .MESSAGE_W(128),
      .POLY     (POLY_ACL)
  ) u_wide_crc (
      .message(window),
      .crc    (wide_crc)
  );

  assign hash = wide ? wide_crc[ACL_INDEX_W-1:0] : narrow_crc[ACL_INDEX_W-1:0];

endmodule
