// Table error report of a lane: one error per cycle, uncorrectable first, then by source order.
// The other errors of that cycle are lost, so the error counters undercount then.
module ar_tmem_report
  import ar_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 8
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic   [NUM_SOURCES-1:0]             source_sbe,
    input  logic   [NUM_SOURCES-1:0]             source_dbe,
    input  table_e [NUM_SOURCES-1:0]             source_table,
    input  logic   [NUM_SOURCES-1:0][ADDR_W-1:0] source_addr,
    output logic                                 ecc_sbe,
    output logic                                 ecc_dbe,
    output table_e                               ecc_table,
    output logic   [     ADDR_W-1:0]             ecc_addr
);

  logic                found_sbe;
  logic                found_dbe;
  table_e              found_table;
  logic   [ADDR_W-1:0] found_addr;

  always_comb begin
    found_dbe   = source_dbe != '0;
    found_sbe   = !found_dbe && source_sbe != '0;
    found_table = source_table[0];
    found_addr  = source_addr[0];
    for (int source = NUM_SOURCES - 1; source >= 0; source--) begin
      if (found_dbe ? source_dbe[source] : source_sbe[source]) begin
        found_table = source_table[source];
        found_addr  = source_addr[source];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_sbe <= 1'b0;
      ecc_dbe <= 1'b0;
    end else begin
      ecc_sbe <= found_sbe;
      ecc_dbe <= found_dbe;
    end
  end

  always_ff @(posedge clk) begin
    ecc_table <= found_table;
    ecc_addr  <= found_addr;
  end

endmodule
