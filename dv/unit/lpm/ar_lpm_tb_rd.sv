// Read port stand-in: data two cycles after the address, noise when not read
module ar_lpm_tb_rd
  import ar_lpm_tb_pkg::*;
#(
    parameter int unsigned TABLE_INDEX = 0,
    parameter int unsigned DATA_BITS   = 512
) (
    input logic        clk,
          ar_rd_if.mem rd
);

  node_word_t word_q;
  logic       bad_q;
  node_word_t data_q;
  logic       dbe_q;
  logic       sbe_q;

  always @(posedge clk) begin
    node_word_t word;
    bit bad;
    if (rd.en) begin
      table_read(TABLE_INDEX, int'(rd.addr), word, bad);
    end else begin
      word = random_word();
      bad  = 1'($urandom);
    end
    word_q <= word;
    bad_q  <= bad;
    data_q <= word_q;
    dbe_q  <= bad_q;
    sbe_q  <= 1'($urandom);
  end

  assign rd.data = data_q[DATA_BITS-1:0];
  assign rd.dbe  = dbe_q;
  assign rd.sbe  = sbe_q;

endmodule
