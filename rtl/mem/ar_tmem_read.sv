// Read operations of a lane, one at a time. The word is taken two cycles after the RAM read and
// corrected in the cycle after that. A hit-counter read has no RAM behind it: it sends one
// request to the lane's counters and returns their answer whenever it comes.
module ar_tmem_read
  import ar_pkg::*;
  import ar_tmem_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          start,
    input  logic                                          count_start,
    input  logic           [  RTAG_W-1:0]                 start_rtag,
    input  table_e                                        start_table,
    input  logic           [  ADDR_W-1:0]                 start_addr,
    input  logic                                          start_clear,
    input  targets_t                                      op_read,
    input  logic           [NUM_RAMS-1:0][CODE_MAX_W-1:0] ram_rdata,
    input  logic           [  NODE_W-1:0]                 cfg_rdata,
    output logic                                          outstanding,
           ar_rdret_if.src                                rdret,
           ar_count_if.mem                                count,
    output logic                                          report_sbe,
    output logic                                          report_dbe,
    output table_e                                        report_table,
    output logic           [  ADDR_W-1:0]                 report_addr
);

  logic   [    RTAG_W-1:0] rtag_q;
  table_e                  table_q;
  logic   [    ADDR_W-1:0] addr_q;
  logic   [           2:0] step_q;
  logic                    cfg_q;
  logic   [  NUM_RAMS-1:0] sel_q;
  logic   [CODE_MAX_W-1:0] raw_q;
  logic                    any_read;
  logic                    cfg_read;
  logic                    ret_valid_q;
  rdret_t                  ret_q;

  assign any_read = op_read != '0;
  assign cfg_read = op_read[NUM_RAMS+:NUM_CFG] != '0;

  // Hit counters
  logic              count_req_q;
  logic              count_wait_q;
  logic              count_done;
  logic [RULE_W-1:0] count_rule_q;
  logic              count_clear_q;
  logic              count_sbe_q;
  logic              count_dbe_q;

  assign count_done = count_wait_q && count.ret;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_req_q  <= 1'b0;
      count_wait_q <= 1'b0;
    end else begin
      count_req_q <= count_start;
      if (count_start) count_wait_q <= 1'b1;
      else if (count.ret) count_wait_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (count_start) begin
      count_rule_q  <= start_addr[RULE_W-1:0];
      count_clear_q <= start_clear;
    end
  end

  assign count.req   = count_req_q;
  assign count.rule  = count_rule_q;
  assign count.clear = count_clear_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
      step_q      <= '0;
      ret_valid_q <= 1'b0;
    end else begin
      if (start) outstanding <= 1'b1;
      else if (ret_valid_q) outstanding <= 1'b0;
      step_q      <= {step_q[1:0], any_read || count_done};
      ret_valid_q <= step_q[2];
    end
  end

  // A register read or a counter answer is taken at once, a RAM word when it leaves the wrapper
  always_ff @(posedge clk) begin
    if (start) begin
      rtag_q  <= start_rtag;
      table_q <= start_table;
      addr_q  <= start_addr;
    end
    if (any_read) begin
      cfg_q <= cfg_read;
      sel_q <= op_read[NUM_RAMS-1:0];
      if (cfg_read) raw_q <= CODE_MAX_W'(cfg_rdata);
    end
    if (any_read) begin
      count_sbe_q <= 1'b0;
      count_dbe_q <= 1'b0;
    end
    if (count_done) begin
      cfg_q       <= 1'b1;
      raw_q       <= CODE_MAX_W'(count.count);
      count_sbe_q <= count.sbe;
      count_dbe_q <= count.dbe;
    end
    if (step_q[1] && !cfg_q) begin
      raw_q <= '0;
      for (int ram = 0; ram < NUM_RAMS; ram++) begin
        if (sel_q[ram]) raw_q <= ram_rdata[ram];
      end
    end
  end

  logic [NODE_W-1:0] data;
  logic              sbe;
  logic              dbe;

  ar_tmem_decode u_decode (
      .table_id(table_q),
      .code    (raw_q),
      .data    (data),
      .sbe     (sbe),
      .dbe     (dbe)
  );

  // Configuration words carry no check bits, and the counters check their own
  always_ff @(posedge clk) begin
    if (step_q[2]) begin
      ret_q.rtag <= rtag_q;
      ret_q.sbe  <= cfg_q ? count_sbe_q : sbe;
      ret_q.dbe  <= cfg_q ? count_dbe_q : dbe;
      ret_q.data <= cfg_q ? raw_q[NODE_W-1:0] : data;
    end
  end

  assign rdret.valid  = ret_valid_q;
  assign rdret.ret    = ret_q;
  assign report_sbe   = ret_valid_q && ret_q.sbe;
  assign report_dbe   = ret_valid_q && ret_q.dbe;
  assign report_table = table_q;
  assign report_addr  = addr_q;

endmodule
