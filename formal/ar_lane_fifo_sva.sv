// Lane FIFO against a reference queue, bound into every ar_lane_fifo
module ar_lane_fifo_sva #(
    parameter  int unsigned DEPTH   = 32,
    parameter  int unsigned WIDTH   = 64,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               pass,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop,
    input logic               head_valid,
    input logic [  WIDTH-1:0] head_data,
    input logic [COUNT_W-1:0] count
);

  // Checks pause in the first cycle after reset, as in the unit checkers
  logic out_of_reset;
  logic live;

  always_ff @(posedge clk) out_of_reset <= rst_n;
  assign live = rst_n && out_of_reset;

  // Reference queue
  logic [WIDTH-1:0] queue[$];
  logic [WIDTH-1:0] queue_head;
  int unsigned queue_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue.delete();
    end else begin
      if (pop && queue.size() != 0) void'(queue.pop_front());
      if (push && !pass) queue.push_back(push_data);
    end
  end

  always_comb begin
    queue_count = queue.size();
    queue_head  = (queue.size() != 0) ? queue[0] : '0;
  end

  a_fifo_pop :
  assert property (@(posedge clk) disable iff (!live) pop |-> queue_count != 0)
  else $error("%m: pop from an empty FIFO");

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!live) push && !pass |-> queue_count < DEPTH)
  else $error("%m: push into a full FIFO");

  a_fifo_pass :
  assert property (@(posedge clk) disable iff (!live) pass |-> push && !pop && queue_count == 0)
  else $error("%m: pass while the FIFO holds %0d words", queue_count);

  a_fifo_valid :
  assert property (@(posedge clk) disable iff (!live) head_valid == (queue_count != 0))
  else $error("%m: head valid %0d with %0d words queued", head_valid, queue_count);

  a_fifo_data :
  assert property (@(posedge clk) disable iff (!live) head_valid |-> head_data == queue_head)
  else $error("%m: head word differs from the oldest queued word");

  a_fifo_count :
  assert property (@(posedge clk) disable iff (!live) 32'(count) == queue_count)
  else $error("%m: count %0d with %0d words queued", count, queue_count);

endmodule

bind ar_lane_fifo ar_lane_fifo_sva #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_lane_fifo_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .pass      (pass),
    .push_data (push_data),
    .pop       (pop),
    .head_valid(head_valid),
    .head_data (head_data),
    .count     (count)
);
