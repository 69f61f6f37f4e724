// Table error report of a lane: the number of corrected and of uncorrectable errors found in the
// cycle, and the table and address of the first, uncorrectable ones before corrected ones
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
    output logic   [ECC_COUNT_W-1:0]             ecc_sbe,
    output logic   [ECC_COUNT_W-1:0]             ecc_dbe,
    output table_e                               ecc_table,
    output logic   [     ADDR_W-1:0]             ecc_addr
);

  if (NUM_SOURCES >= (1 << ECC_COUNT_W)) begin : g_width_check
    $error("ECC_COUNT_W is too narrow for %0d error sources", NUM_SOURCES);
  end

  logic                     found_dbe;
  logic   [NUM_SOURCES-1:0] flagged;
  logic   [NUM_SOURCES-1:0] first;
  table_e                   found_table;
  logic   [     ADDR_W-1:0] found_addr;

  // Lowest flagged source as a one-hot word, so the table and address are OR trees over it
  assign found_dbe = source_dbe != '0;

  assign flagged = found_dbe ? source_dbe : source_sbe;
  assign first = flagged & (~flagged + 1'b1);

  always_comb begin
    found_table = table_e'('0);
    found_addr  = '0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (first[source]) begin
        found_table = table_e'(found_table | source_table[source]);
        found_addr  = found_addr | source_addr[source];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_sbe <= '0;
      ecc_dbe <= '0;
    end else begin
      ecc_sbe <= ECC_COUNT_W'($countones(source_sbe & ~source_dbe));
      ecc_dbe <= ECC_COUNT_W'($countones(source_dbe));
    end
  end

  always_ff @(posedge clk) begin
    ecc_table <= found_table;
    ecc_addr  <= found_addr;
  end

endmodule
