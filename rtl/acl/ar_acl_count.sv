// ACL hit counters of one lane
//
// One 48-bit counter per rule sits in a 1R1W RAM. Hits and counter reads share
// one read-modify-write pipeline that takes one operation per cycle: read the
// RAM, add, and write three cycles later. An operation whose rule is still being
// updated by one of the three operations ahead takes the youngest of their
// values instead of the RAM word. A counter read takes the first cycle without a
// hit, so a hit is never held back.
module ar_acl_count
  import ar_pkg::*;
#(
    parameter int unsigned TABLE_SHIFT = 0
) (
    input logic clk,
    input logic rst_n,

    // Only the hit and the rule number are counted
    /* verilator lint_off UNUSEDSIGNAL */
    input  acl_res_t           result,
    /* verilator lint_on UNUSEDSIGNAL */
           ar_count_if.counter count,
    output logic               acl_hit,
    output logic               init_done
);

  localparam int unsigned COUNT_LOG2 = scaled_log2(ACL_RULE_LOG2, TABLE_SHIFT);
  localparam int unsigned DEPTH = 1 << COUNT_LOG2;
  localparam int unsigned REQUEST_DEPTH = 4;
  localparam int unsigned REQUEST_PTR_W = $clog2(REQUEST_DEPTH);
  localparam int unsigned IN_FLIGHT = 3;

  typedef enum logic [1:0] {
    COUNT_HIT   = 2'd0,
    COUNT_READ  = 2'd1,
    COUNT_CLEAR = 2'd2
  } count_op_e;

  typedef struct packed {
    logic                  valid;
    count_op_e             op;
    logic [COUNT_LOG2-1:0] rule;
  } op_t;

  typedef struct packed {
    logic [COUNT_LOG2-1:0] rule;
    logic                  clear;
  } request_t;

  typedef struct packed {
    logic                   valid;
    logic [COUNT_LOG2-1:0]  rule;
    logic [HIT_COUNT_W-1:0] value;
  } update_t;

  // Rule numbers use only the low bits that the scaled table needs
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RULE_W-1:0] hit_rule;
  logic [RULE_W-1:0] request_rule;
  /* verilator lint_on UNUSEDSIGNAL */

  logic clearing_q;
  logic [COUNT_LOG2-1:0] clear_addr_q;

  request_t request_q[REQUEST_DEPTH];
  logic [REQUEST_PTR_W-1:0] request_head_q;
  logic [REQUEST_PTR_W-1:0] request_tail_q;
  logic [REQUEST_PTR_W:0] request_used_q;
  logic request_take;
  request_t request_head;

  logic hit_in;
  op_t enter;
  op_t read_q;
  op_t add_q;
  logic [IN_FLIGHT-1:0] forward_next;
  logic [IN_FLIGHT-1:0] forward_q;
  logic [HIT_COUNT_W-1:0] ram_data;
  logic [HIT_COUNT_W-1:0] ram_data_q;
  logic [HIT_COUNT_W-1:0] current;
  logic [HIT_COUNT_W-1:0] incremented;
  logic [HIT_COUNT_W-1:0] next_value;
  update_t [IN_FLIGHT-1:0] update_q;
  logic ret_q;
  logic [HIT_COUNT_W-1:0] ret_count_q;

  logic ram_we;
  logic [COUNT_LOG2-1:0] ram_waddr;
  logic [HIT_COUNT_W-1:0] ram_wdata;


  // Clearing after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing_q   <= 1'b1;
      clear_addr_q <= '0;
    end else if (clearing_q) begin
      clear_addr_q <= clear_addr_q + COUNT_LOG2'(1);
      if (clear_addr_q == COUNT_LOG2'(DEPTH - 1)) clearing_q <= 1'b0;
    end
  end

  assign init_done = !clearing_q;

  // Request queue from the table memory
  assign request_rule = count.rule;
  assign request_head = request_q[request_head_q];

  always_ff @(posedge clk) begin
    if (count.req)
      request_q[request_tail_q] <= '{rule: request_rule[COUNT_LOG2-1:0], clear: count.clear};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_head_q <= '0;
      request_tail_q <= '0;
      request_used_q <= '0;
    end else begin
      if (count.req) request_tail_q <= request_tail_q + REQUEST_PTR_W'(1);
      if (request_take) request_head_q <= request_head_q + REQUEST_PTR_W'(1);
      request_used_q <= request_used_q + (REQUEST_PTR_W + 1)'(count.req)
          - (REQUEST_PTR_W + 1)'(request_take);
    end
  end

  // Operation entry: a hit, else the oldest request
  assign hit_rule = result.rule;
  assign hit_in = result.valid && result.hit;
  assign acl_hit = hit_in;
  assign request_take = !hit_in && !clearing_q && request_used_q != '0;

  always_comb begin
    enter = '0;
    if (hit_in) begin
      enter.valid = 1'b1;
      enter.op    = COUNT_HIT;
      enter.rule  = hit_rule[COUNT_LOG2-1:0];
    end else if (request_take) begin
      enter.valid = 1'b1;
      enter.op    = request_head.clear ? COUNT_CLEAR : COUNT_READ;
      enter.rule  = request_head.rule;
    end
  end

  // Forwarding sources, matched one cycle ahead: the operations now in the add, update 0
  // and update 1 registers hold update 0, 1 and 2 when this one adds
  always_comb begin
    forward_next[0] = add_q.valid && add_q.rule == read_q.rule;
    forward_next[1] = update_q[0].valid && update_q[0].rule == read_q.rule;
    forward_next[2] = update_q[1].valid && update_q[1].rule == read_q.rule;
  end

  always_ff @(posedge clk) begin
    read_q     <= enter;
    add_q      <= read_q;
    ram_data_q <= ram_data;
    forward_q  <= forward_next;
    if (!rst_n) begin
      read_q.valid <= 1'b0;
      add_q.valid  <= 1'b0;
    end
  end

  // Add stage, youngest update first
  // Each source has its own incrementer and the forward select follows them. With the select in
  // front, its fan-out to 48 bits sat in the one-cycle loop through update 0.
  logic [IN_FLIGHT:0][HIT_COUNT_W-1:0] source_value;
  logic [IN_FLIGHT:0][HIT_COUNT_W-1:0] source_incremented;

  for (genvar source = 0; source <= IN_FLIGHT; source++) begin : g_increment
    if (source < IN_FLIGHT) begin : g_update
      assign source_value[source] = update_q[source].value;
    end else begin : g_ram
      assign source_value[source] = ram_data_q;
    end

    ar_acl_increment u_increment (
        .value      (source_value[source]),
        .incremented(source_incremented[source])
    );
  end

  always_comb begin
    if (forward_q[0]) begin
      current     = update_q[0].value;
      incremented = source_incremented[0];
    end else if (forward_q[1]) begin
      current     = update_q[1].value;
      incremented = source_incremented[1];
    end else if (forward_q[2]) begin
      current     = update_q[2].value;
      incremented = source_incremented[2];
    end else begin
      current     = ram_data_q;
      incremented = source_incremented[IN_FLIGHT];
    end

    case (add_q.op)
      COUNT_HIT: next_value = incremented;
      COUNT_CLEAR: next_value = '0;
      default: next_value = current;
    endcase
  end

  always_ff @(posedge clk) begin
    update_q[0] <= '{valid: add_q.valid, rule: add_q.rule, value: next_value};
    for (int unsigned u = 1; u < IN_FLIGHT; u++) update_q[u] <= update_q[u-1];
    ret_q       <= add_q.valid && add_q.op != COUNT_HIT;
    ret_count_q <= current;
    if (!rst_n) begin
      for (int unsigned u = 0; u < IN_FLIGHT; u++) update_q[u].valid <= 1'b0;
      ret_q <= 1'b0;
    end
  end

  assign count.ret   = ret_q;
  assign count.count = ret_count_q;
  assign count.sbe   = 1'b0;
  assign count.dbe   = 1'b0;

  // Counter RAM, written from update 0
  assign ram_we    = clearing_q || update_q[0].valid;
  assign ram_waddr = clearing_q ? clear_addr_q : update_q[0].rule;
  assign ram_wdata = clearing_q ? '0 : update_q[0].value;

  ar_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(HIT_COUNT_W)
  ) u_ram (
      .clk  (clk),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re   (enter.valid),
      .raddr(enter.rule),
      .rdata(ram_data)
  );

endmodule
