// Exact-match table stand-in: corrected entry two cycles after the address, noise when not read
module ar_em_tb_rd
  import ar_pkg::*;
  import ar_em_tb_pkg::*;
#(
    parameter int unsigned TABLE_INDEX = 0
) (
    input logic        clk,
          ar_rd_if.mem rd
);

  em_entry_t entry_q;
  logic      bad_q;
  em_entry_t data_q;
  logic      dbe_q;
  logic      sbe_q;

  always @(posedge clk) begin
    em_entry_t entry;
    bit bad;
    if (rd.en) begin
      table_read(TABLE_INDEX, int'(rd.addr), entry, bad);
      table_reads[TABLE_INDEX]++;
    end else begin
      entry = random_entry();
      bad   = 1'($urandom);
    end
    entry_q <= entry;
    bad_q   <= bad;
    data_q  <= entry_q;
    dbe_q   <= bad_q;
    sbe_q   <= 1'($urandom);
  end

  assign rd.data = data_q;
  assign rd.dbe  = dbe_q;
  assign rd.sbe  = sbe_q;

endmodule
