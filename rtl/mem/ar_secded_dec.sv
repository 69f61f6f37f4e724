// SECDED checker and corrector for words built by ar_secded_enc
module ar_secded_dec #(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CODE_W = ar_tmem_pkg::ecc_code_w(DATA_W)
) (
    input  logic [CODE_W-1:0] code,
    output logic [DATA_W-1:0] data,
    output logic              sbe,
    output logic              dbe
);

  localparam int unsigned SEG_W = ar_tmem_pkg::ecc_seg_w(DATA_W);
  localparam int unsigned SEGMENTS = ar_tmem_pkg::ecc_segments(DATA_W);
  localparam int unsigned CHECK_W = ar_tmem_pkg::ecc_check_w(DATA_W);
  localparam int unsigned PADDED_W = SEGMENTS * SEG_W;

  typedef logic [SEG_W-1:0][CHECK_W-1:0] columns_t;
  typedef logic [CHECK_W-1:0][SEG_W-1:0] rows_t;

  function automatic columns_t build_columns();
    columns_t columns;
    for (int unsigned bit_index = 0; bit_index < SEG_W; bit_index++)
    columns[bit_index] = CHECK_W'(ar_tmem_pkg::hsiao_column(CHECK_W, bit_index));
    return columns;
  endfunction

  function automatic rows_t build_rows(columns_t columns);
    rows_t rows;
    for (int unsigned bit_index = 0; bit_index < SEG_W; bit_index++)
    for (int unsigned row = 0; row < CHECK_W; row++) rows[row][bit_index] = columns[bit_index][row];
    return rows;
  endfunction

  localparam columns_t COLUMNS = build_columns();
  localparam rows_t ROWS = build_rows(COLUMNS);

  // Data bits that exist, the last segment may be short
  localparam logic [PADDED_W-1:0] PRESENT = {{(PADDED_W - DATA_W) {1'b0}}, {DATA_W{1'b1}}};

  logic [PADDED_W-1:0] padded;
  logic [PADDED_W-1:0] flip;
  logic [SEGMENTS-1:0][CHECK_W-1:0] stored;
  logic [SEGMENTS-1:0][CHECK_W-1:0] syndrome;
  logic [SEGMENTS-1:0] seg_sbe;
  logic [SEGMENTS-1:0] seg_dbe;

  assign padded = PADDED_W'(code[DATA_W-1:0]);
  assign stored = code[CODE_W-1:DATA_W];

  always_comb begin
    flip = '0;
    for (int unsigned seg = 0; seg < SEGMENTS; seg++) begin
      for (int unsigned row = 0; row < CHECK_W; row++) begin
        syndrome[seg][row] = stored[seg][row] ^ (^(padded[seg*SEG_W+:SEG_W] & ROWS[row]));
      end
      for (int unsigned bit_index = 0; bit_index < SEG_W; bit_index++) begin
        flip[seg*SEG_W+bit_index] = PRESENT[seg*SEG_W+bit_index]
            && (syndrome[seg] == COLUMNS[bit_index]);
      end

      // A lone syndrome bit is a flipped check bit, the data is already right
      seg_sbe[seg] = (|flip[seg*SEG_W+:SEG_W]) || $onehot(syndrome[seg]);
      seg_dbe[seg] = (|syndrome[seg]) && !seg_sbe[seg];
    end
  end

  assign data = code[DATA_W-1:0] ^ flip[DATA_W-1:0];
  assign dbe  = |seg_dbe;
  assign sbe  = (|seg_sbe) && !dbe;

endmodule
