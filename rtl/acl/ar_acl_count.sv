// ACL hit counters of one lane
//
// One counter per rule sits in a 1R1W RAM with SECDED check bits. Hits and
// counter reads share one read-modify-write pipeline that takes one operation
// per cycle: read the RAM, register the word, correct it, add, and write. An
// operation whose rule is still being updated by one of the four operations
// ahead takes the youngest of their values instead of the RAM word. A counter
// read takes the first cycle without a hit, so a hit is never held back.
module ar_acl_count
  import ar_pkg::*;
#(
    parameter int unsigned TABLE_SHIFT = 0,
    // Width of the low half, narrower only in the unit test to make carries frequent
    parameter int unsigned LOW_W       = HIT_COUNT_W / 2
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
  localparam int unsigned IN_FLIGHT = 4;
  localparam int unsigned HIGH_W = HIT_COUNT_W - LOW_W;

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

  // The count is {high, low} plus carry at bit LOW_W. The carry out of the
  // low half is kept beside the word and added to the high half by the next
  // hit on the counter, so neither half waits for the other.
  typedef struct packed {
    logic              restarted;
    logic              carry;
    logic [HIGH_W-1:0] high;
    logic [LOW_W-1:0]  low;
  } counter_t;

  localparam int unsigned WORD_W = $bits(counter_t);
  localparam int unsigned CODE_W = ar_tmem_pkg::ecc_code_w(WORD_W);
  localparam counter_t RESTART = '{restarted: 1'b1, default: '0};

  typedef struct packed {
    logic                  valid;
    logic [COUNT_LOG2-1:0] rule;
    counter_t              value;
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
  op_t check_q;
  op_t add_q;
  logic [IN_FLIGHT-1:0] forward_next;
  logic [IN_FLIGHT-1:0] forward_q;
  logic [CODE_W-1:0] ram_code;
  logic [CODE_W-1:0] ram_code_q;
  counter_t ram_word;
  logic ram_sbe;
  logic ram_dbe;
  counter_t ram_word_q;
  logic ram_sbe_q;
  counter_t current;
  counter_t incremented;
  counter_t next_value;
  logic [HIT_COUNT_W-1:0] current_count;
  update_t [IN_FLIGHT-1:0] update_q;
  logic ret_q;
  logic [HIT_COUNT_W-1:0] ret_count_q;
  logic ret_sbe_q;
  logic ret_dbe_q;

  logic ram_we;
  logic [COUNT_LOG2-1:0] ram_waddr;
  counter_t ram_wword;
  logic [CODE_W-1:0] ram_wdata;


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

  // Forwarding sources, matched one cycle ahead: the operations now in the add
  // register and updates 0 to 2 hold updates 0 to 3 when this one adds
  always_comb begin
    forward_next[0] = add_q.valid && add_q.rule == check_q.rule;
    for (int unsigned u = 1; u < IN_FLIGHT; u++) begin
      forward_next[u] = update_q[u-1].valid && update_q[u-1].rule == check_q.rule;
    end
  end

  always_ff @(posedge clk) begin
    read_q     <= enter;
    check_q    <= read_q;
    add_q      <= check_q;
    ram_code_q <= ram_code;
    forward_q  <= forward_next;
    if (!rst_n) begin
      read_q.valid  <= 1'b0;
      check_q.valid <= 1'b0;
      add_q.valid   <= 1'b0;
    end
  end

  // Check stage
  // An uncorrectable word becomes a zero count that remembers the restart.
  ar_secded_dec #(
      .DATA_W(WORD_W)
  ) u_decode (
      .code(ram_code_q),
      .data(ram_word),
      .sbe (ram_sbe),
      .dbe (ram_dbe)
  );

  always_ff @(posedge clk) begin
    ram_word_q <= ram_dbe ? RESTART : ram_word;
    ram_sbe_q  <= ram_sbe;
  end

  // Add stage, youngest update first
  // Each source has its own incrementers and the forward select follows them,
  // to keep the select's fan-out out of the loop through update 0.
  counter_t [IN_FLIGHT:0] source_value;
  counter_t [IN_FLIGHT:0] source_incremented;

  for (genvar source = 0; source <= IN_FLIGHT; source++) begin : g_increment
    logic [ LOW_W-1:0] low_plus_one;
    logic [HIGH_W-1:0] high_plus_one;

    if (source < IN_FLIGHT) begin : g_update
      assign source_value[source] = update_q[source].value;
    end else begin : g_ram
      assign source_value[source] = ram_word_q;
    end

    ar_acl_increment #(
        .WIDTH(LOW_W)
    ) u_low (
        .value      (source_value[source].low),
        .incremented(low_plus_one)
    );

    ar_acl_increment #(
        .WIDTH(HIGH_W)
    ) u_high (
        .value      (source_value[source].high),
        .incremented(high_plus_one)
    );

    assign source_incremented[source] = '{
            restarted: source_value[source].restarted,
            carry: &source_value[source].low,
            high: source_value[source].carry ? high_plus_one : source_value[source].high,
            low: low_plus_one
        };
  end

  always_comb begin
    current     = source_value[IN_FLIGHT];
    incremented = source_incremented[IN_FLIGHT];
    for (int source = IN_FLIGHT - 1; source >= 0; source--) begin
      if (forward_q[source]) begin
        current     = source_value[source];
        incremented = source_incremented[source];
      end
    end

    case (add_q.op)
      COUNT_HIT: next_value = incremented;
      COUNT_READ:
      next_value = '{
          restarted: 1'b0,
          carry: current.carry,
          high: current.high,
          low: current.low
      };
      default: next_value = '0;
    endcase
  end

  // Read answer, with the kept carry added to the high half
  logic [HIGH_W-1:0] current_high_plus_one;

  ar_acl_increment #(
      .WIDTH(HIGH_W)
  ) u_answer (
      .value      (current.high),
      .incremented(current_high_plus_one)
  );

  assign current_count = {current.carry ? current_high_plus_one : current.high, current.low};

  always_ff @(posedge clk) begin
    update_q[0] <= '{valid: add_q.valid, rule: add_q.rule, value: next_value};
    for (int unsigned u = 1; u < IN_FLIGHT; u++) update_q[u] <= update_q[u-1];
    ret_q       <= add_q.valid && add_q.op != COUNT_HIT;
    ret_count_q <= current_count;
    ret_sbe_q   <= forward_q == '0 && ram_sbe_q && !current.restarted;
    ret_dbe_q   <= current.restarted;
    if (!rst_n) begin
      for (int unsigned u = 0; u < IN_FLIGHT; u++) update_q[u].valid <= 1'b0;
      ret_q <= 1'b0;
    end
  end

  assign count.ret   = ret_q;
  assign count.count = ret_count_q;
  assign count.sbe   = ret_sbe_q;
  assign count.dbe   = ret_dbe_q;

  // Counter RAM, written from update 0
  assign ram_we    = clearing_q || update_q[0].valid;
  assign ram_waddr = clearing_q ? clear_addr_q : update_q[0].rule;
  assign ram_wword = clearing_q ? '0 : update_q[0].value;

  ar_secded_enc #(
      .DATA_W(WORD_W)
  ) u_encode (
      .data(ram_wword),
      .code(ram_wdata)
  );

  ar_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_W)
  ) u_ram (
      .clk  (clk),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re   (enter.valid),
      .raddr(enter.rule),
      .rdata(ram_code)
  );

endmodule
