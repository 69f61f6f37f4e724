// Exact-match quad read. The four pending registers of the exact-match tables are loaded
// together and go in the same cycle, because those tables share their free cycles. The four
// words come out of the RAMs two cycles later and are corrected into the result register.
module ar_tmem_quad
  import ar_pkg::*;
  import ar_tmem_pkg::*;
#(
    parameter int unsigned DEPTH_LOG2 = 14
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            load,
    input  logic         [NUM_EM_TABLES-1:0][   HASH_W-1:0] load_index,
    input  logic         [NUM_EM_TABLES-1:0]                op_read,
    input  logic         [NUM_EM_TABLES-1:0][EM_CODE_W-1:0] rdata,
    output logic                                            reading,
           ar_emq_if.src                                    emq,
    output logic         [NUM_EM_TABLES-1:0]                report_sbe,
    output logic         [NUM_EM_TABLES-1:0]                report_dbe,
    output logic         [NUM_EM_TABLES-1:0][   ADDR_W-1:0] report_addr
);

  logic                                                        active_q;
  logic [NUM_EM_TABLES-1:0][   DEPTH_LOG2-1:0]                 index_q;
  logic [              1:0]                                    step_q;
  logic [              1:0][NUM_EM_TABLES-1:0][DEPTH_LOG2-1:0] step_index_q;
  logic                                                        valid_q;

  // The quad owns the four pending registers from its load to its read
  assign reading = active_q && op_read[0];

  logic unused_reads;
  assign unused_reads = ^op_read[NUM_EM_TABLES-1:1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      step_q   <= '0;
      valid_q  <= 1'b0;
    end else begin
      if (load) active_q <= 1'b1;
      else if (reading) active_q <= 1'b0;
      step_q  <= {step_q[0], reading};
      valid_q <= step_q[1];
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      for (int table_index = 0; table_index < NUM_EM_TABLES; table_index++)
      index_q[table_index] <= load_index[table_index][DEPTH_LOG2-1:0];
    end
    step_index_q <= {step_index_q[0], index_q};
  end

  // Correction
  em_entry_t [NUM_EM_TABLES-1:0]                 entry;
  logic      [NUM_EM_TABLES-1:0]                 sbe;
  logic      [NUM_EM_TABLES-1:0]                 dbe;
  em_entry_t [NUM_EM_TABLES-1:0]                 entry_q;
  logic      [NUM_EM_TABLES-1:0]                 sbe_q;
  logic      [NUM_EM_TABLES-1:0]                 dbe_q;
  logic      [NUM_EM_TABLES-1:0][DEPTH_LOG2-1:0] report_index_q;

  for (genvar table_index = 0; table_index < NUM_EM_TABLES; table_index++) begin : g_table
    ar_secded_dec #(
        .DATA_W(EM_ENTRY_W)
    ) u_dec (
        .code(rdata[table_index]),
        .data(entry[table_index]),
        .sbe (sbe[table_index]),
        .dbe (dbe[table_index])
    );

    assign report_addr[table_index] = ADDR_W'({
      EM_TABLE_W'(table_index), EM_LOG2'(report_index_q[table_index])
    });
  end

  always_ff @(posedge clk) begin
    if (step_q[1]) begin
      entry_q <= entry;
      sbe_q <= sbe;
      dbe_q <= dbe;
      report_index_q <= step_index_q[1];
    end
  end

  assign emq.valid  = valid_q;
  assign emq.entry  = entry_q;
  assign emq.dbe    = valid_q ? dbe_q : '0;
  assign report_sbe = valid_q ? sbe_q : '0;
  assign report_dbe = valid_q ? dbe_q : '0;

endmodule
