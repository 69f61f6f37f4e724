// Column and rule read port stand-ins: data two cycles after the address, noise when not read
module ar_acl_tb_rd
  import ar_pkg::*;
  import ar_acl_tb_pkg::*;
#(
    parameter bit          RULES     = 1'b0,
    parameter int unsigned COL       = 0,
    parameter int unsigned DATA_BITS = NODE_W
) (
    input logic        clk,
          ar_rd_if.mem rd
);

  word_t word_q;
  logic  bad_q;
  word_t data_q;
  logic  dbe_q;
  logic  sbe_q;

  always @(posedge clk) begin
    word_t word;
    bit bad;
    if (rd.en && RULES) begin
      word = word_t'(rules[int'(rd.addr)]);
      bad  = rule_bad.exists(int'(rd.addr));
    end else if (rd.en) begin
      word = column_read(COL, int'(rd.addr));
      bad  = column_read_bad(COL, int'(rd.addr));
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
