// Lane FIFO proof harness against a plain reference queue
module ar_lane_fifo_fv #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             push,
    input logic             pass,
    input logic [WIDTH-1:0] push_data,
    input logic             pop
);

  // Reset in the first cycle only
  logic first = 1'b1;
  logic checking = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    first <= 1'b0;
    checking <= first || checking;
  end

  assign rst_n = !first;

  // Design under test
  logic head_valid;
  logic [WIDTH-1:0] head_data;
  logic [COUNT_W-1:0] count;

  ar_lane_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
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

  // Reference queue, head at entry 0
  logic [DEPTH-1:0][WIDTH-1:0] queue_q;
  logic [COUNT_W-1:0] queue_count_q;
  logic [COUNT_W-1:0] kept;
  logic store;

  assign store = push && !pass;
  assign kept  = queue_count_q - COUNT_W'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= kept + COUNT_W'(store);
    end
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (store && COUNT_W'(entry) == kept) queue_q[entry] <= push_data;
      else if (pop && entry + 1 < DEPTH) queue_q[entry] <= queue_q[entry+1];
    end
  end

  // Use as in the lane controller
  a_pop :
  assume property (@(posedge clk) !pop || queue_count_q != '0);

  a_room :
  assume property (@(posedge clk) !store || queue_count_q < COUNT_W'(DEPTH));

  a_pass :
  assume property (@(posedge clk) !pass || (push && !pop && queue_count_q == '0));

  f_fifo_valid :
  assert property (@(posedge clk) !checking || head_valid == (queue_count_q != '0));

  f_fifo_data :
  assert property (@(posedge clk) !checking || !head_valid || head_data == queue_q[0]);

  f_fifo_count :
  assert property (@(posedge clk) !checking || count == queue_count_q);

  // Inductive invariants: the head stage, the word in flight and the RAM
  // words between the pointers hold the reference queue in order
  localparam int unsigned AW = $clog2(DEPTH);

  logic [DEPTH-1:0][WIDTH-1:0] words;
  logic [COUNT_W-1:0] below_ram;

  assign words = u_dut.u_ram.u_view.words;
  assign below_ram = COUNT_W'(u_dut.stage_count) + COUNT_W'(u_dut.in_flight);

  f_inv_counts :
  assert property (@(posedge clk) !checking || (below_ram <= COUNT_W'(3) && queue_count_q <= COUNT_W'(DEPTH)
      && COUNT_W'(u_dut.ram_count) <= COUNT_W'(DEPTH)
      && below_ram + COUNT_W'(u_dut.ram_count) == queue_count_q
      && u_dut.write_ptr == u_dut.read_ptr + AW'(u_dut.ram_count)));

  f_inv_stage :
  assert property (@(posedge clk) !checking
      || ((u_dut.stage_count == '0 || u_dut.stage[0] == queue_q[0])
      && (u_dut.stage_count < 2'd2 || u_dut.stage[1] == queue_q[1])
      && (u_dut.stage_count < 2'd3 || u_dut.stage[2] == queue_q[2])));

  f_inv_in_flight :
  assert property (@(posedge clk) !checking || !u_dut.in_flight
      || u_dut.ram_data == queue_q[u_dut.stage_count]);

  for (genvar word = 0; word < DEPTH; word++) begin : g_word
    logic [AW-1:0] offset;

    assign offset = AW'(word) - u_dut.read_ptr;

    f_inv_word :
    assert property (@(posedge clk) !checking
        || COUNT_W'(offset) >= COUNT_W'(u_dut.ram_count)
        || words[word] == queue_q[below_ram+COUNT_W'(offset)]);
  end

  f_inv_reset :
  assert property (@(posedge clk) !(checking && first));

endmodule
