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
  logic   [NUM_SOURCES-1:0] first_sbe;
  logic   [NUM_SOURCES-1:0] first_dbe;
  table_e                   sbe_table;
  table_e                   dbe_table;
  logic   [     ADDR_W-1:0] sbe_addr;
  logic   [     ADDR_W-1:0] dbe_addr;
  table_e                   found_table;
  logic   [     ADDR_W-1:0] found_addr;

  // Lowest set bit as a one-hot word. The OR of the bits below each one is a prefix tree,
  // because synthesis built the usual bits & (~bits + 1) as a ripple over every source.
  function automatic logic [NUM_SOURCES-1:0] lowest(logic [NUM_SOURCES-1:0] bits);
    logic [NUM_SOURCES-1:0] below;
    below = bits << 1;
    for (int distance = 1; distance < NUM_SOURCES; distance <<= 1) begin
      below = below | (below << distance);
    end
    return bits & ~below;
  endfunction

  // The first source of each kind, so the table and address are OR trees over a one-hot word.
  // The kind is chosen last, so the OR of the uncorrectable flags stays off the one-hot words.
  assign found_dbe = source_dbe != '0;
  assign first_sbe = lowest(source_sbe);
  assign first_dbe = lowest(source_dbe);

  always_comb begin
    sbe_table = table_e'('0);
    dbe_table = table_e'('0);
    sbe_addr  = '0;
    dbe_addr  = '0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (first_sbe[source]) begin
        sbe_table = table_e'(sbe_table | source_table[source]);
        sbe_addr  = sbe_addr | source_addr[source];
      end
      if (first_dbe[source]) begin
        dbe_table = table_e'(dbe_table | source_table[source]);
        dbe_addr  = dbe_addr | source_addr[source];
      end
    end
  end

  assign found_table = found_dbe ? dbe_table : sbe_table;
  assign found_addr  = found_dbe ? dbe_addr : sbe_addr;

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
