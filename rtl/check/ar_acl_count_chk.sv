// Bound checker of the ACL hit counters
module ar_acl_count_chk
  import ar_pkg::*;
#(
    parameter int unsigned COUNT_LOG2    = 13,
    parameter int unsigned REQUEST_DEPTH = 4,
    parameter int unsigned IN_FLIGHT     = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   hit_in,
    input logic [     RULE_W-1:0] hit_rule,
    input logic                   enter_valid,
    input logic [            1:0] enter_op,
    input logic [ COUNT_LOG2-1:0] enter_rule,
    input logic                   clearing,
    input logic                   request,
    input logic                   request_take,
    input logic [            2:0] request_used,
    input logic                   ret,
    input logic                   add_valid,
    input logic                   add_hit,
    input logic [ COUNT_LOG2-1:0] add_rule,
    input logic [  IN_FLIGHT-1:0] forward,
    input logic [  IN_FLIGHT-1:0] update_valid,
    input logic [ COUNT_LOG2-1:0] update_rule      [IN_FLIGHT],
    input logic [HIT_COUNT_W-1:0] current_count,
    input logic [HIT_COUNT_W-1:0] update_count,
    input logic                   current_restarted,
    input logic                   update_restarted
);

  localparam logic [1:0] OP_HIT = 2'd0;
  localparam int unsigned OUTSTANDING_W = 4;

  logic [OUTSTANDING_W-1:0] outstanding_q;

  always_ff @(posedge clk) begin
    if (!rst_n) outstanding_q <= '0;
    else outstanding_q <= outstanding_q + OUTSTANDING_W'(request) - OUTSTANDING_W'(ret);
  end

  // Every hit enters the pipeline in its own cycle
  a_hit_enters :
  assert property (@(posedge clk) disable iff (!rst_n)
      hit_in |-> enter_valid && enter_op == OP_HIT && enter_rule == hit_rule[COUNT_LOG2-1:0]);

  a_no_hit_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) clearing |-> !hit_in && !enter_valid);

  // Requests: room in the queue, answered once each
  a_request_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      request |-> request_used < 3'(REQUEST_DEPTH) || request_take);

  a_request_only_free :
  assert property (@(posedge clk) disable iff (!rst_n) request_take |-> !hit_in);

  a_ret_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) ret |-> outstanding_q != '0);

  // Forwarding: the add stage sees every update still in flight to its rule
  for (genvar u = 0; u < IN_FLIGHT; u++) begin : g_forward
    a_forward_match :
    assert property (@(posedge clk) disable iff (!rst_n)
        add_valid |-> forward[u] == (update_valid[u] && update_rule[u] == add_rule));
  end

  // The split count with its kept carry is a plain 48-bit count
  logic                   hit_q;
  logic [HIT_COUNT_W-1:0] expected_count_q;
  logic                   expected_restarted_q;

  always_ff @(posedge clk) begin
    hit_q                <= rst_n && add_valid && add_hit;
    expected_count_q     <= current_count + HIT_COUNT_W'(1);
    expected_restarted_q <= current_restarted;
  end

  a_hit_adds_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      hit_q |-> update_count == expected_count_q && update_restarted == expected_restarted_q);

  a_no_update_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) clearing |-> !update_valid[0]);

endmodule

bind ar_acl_count ar_acl_count_chk #(
    .COUNT_LOG2   (COUNT_LOG2),
    .REQUEST_DEPTH(REQUEST_DEPTH),
    .IN_FLIGHT    (IN_FLIGHT)
) u_acl_count_chk (
    .clk(clk),
    .rst_n(rst_n),
    .hit_in(hit_in),
    .hit_rule(hit_rule),
    .enter_valid(enter.valid),
    .enter_op(enter.op),
    .enter_rule(enter.rule),
    .clearing(clearing_q),
    .request(count.req),
    .request_take(request_take),
    .request_used(request_used_q),
    .ret(count.ret),
    .add_valid(add_q.valid),
    .add_hit(add_q.op == COUNT_HIT),
    .add_rule(add_q.rule),
    .forward(forward_q),
    .update_valid({update_q[3].valid, update_q[2].valid, update_q[1].valid, update_q[0].valid}),
    .update_rule('{update_q[0].rule, update_q[1].rule, update_q[2].rule, update_q[3].rule}),
    .current_count(current_count),
    .update_count({
      update_q[0].value.carry ? update_q[0].value.high + 1'b1 : update_q[0].value.high,
      update_q[0].value.low
    }),
    .current_restarted(current.restarted),
    .update_restarted(update_q[0].value.restarted)
);
