// SECDED check bit generator, Hsiao code per segment of at most 64 data bits
module ar_secded_enc #(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CODE_W = ar_tmem_pkg::ecc_code_w(DATA_W)
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] code
);

  localparam int unsigned SEG_W = ar_tmem_pkg::ecc_seg_w(DATA_W);
  localparam int unsigned SEGMENTS = ar_tmem_pkg::ecc_segments(DATA_W);
  localparam int unsigned CHECK_W = ar_tmem_pkg::ecc_check_w(DATA_W);
  localparam int unsigned PADDED_W = SEGMENTS * SEG_W;

  typedef logic [CHECK_W-1:0][SEG_W-1:0] rows_t;

  function automatic rows_t build_rows();
    rows_t rows;
    logic [CHECK_W-1:0] column;
    for (int unsigned bit_index = 0; bit_index < SEG_W; bit_index++) begin
      column = CHECK_W'(ar_tmem_pkg::hsiao_column(CHECK_W, bit_index));
      for (int unsigned row = 0; row < CHECK_W; row++) rows[row][bit_index] = column[row];
    end
    return rows;
  endfunction

  localparam rows_t ROWS = build_rows();

  logic [PADDED_W-1:0] padded;
  logic [SEGMENTS-1:0][CHECK_W-1:0] check;

  assign padded = PADDED_W'(data);

  always_comb begin
    for (int unsigned seg = 0; seg < SEGMENTS; seg++) begin
      for (int unsigned row = 0; row < CHECK_W; row++) begin
        check[seg][row] = ^(padded[seg*SEG_W+:SEG_W] & ROWS[row]);
      end
    end
  end

  assign code = {check, data};

endmodule
