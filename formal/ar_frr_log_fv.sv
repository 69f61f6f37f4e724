// Failover log proof harness against a reference queue, with free pushes,
// pops and clears
module ar_frr_log_fv
  import ar_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(FO_DEPTH + 1)
) (
    input logic            clk,
    input logic            push,
    input fo_entry_t       push_entry,
    input logic            pop,
    input logic            clear,
    input logic      [5:0] pick_bit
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
  logic valid;
  fo_entry_t entry;
  logic [COUNT_W-1:0] count;
  logic [FO_OVERFLOW_W-1:0] overflow;

  ar_fo_log u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push),
      .push_entry(push_entry),
      .pop       (pop),
      .clear     (clear),
      .valid     (valid),
      .entry     (entry),
      .count     (count),
      .overflow  (overflow)
  );

  // The log never looks at its data, so one bit position of the entries,
  // picked by the solver, stands for all of them
  localparam int unsigned ENTRY_W = $bits(fo_entry_t);

  logic [5:0] watched;

  always_ff @(posedge clk) begin
    if (first) watched <= pick_bit;
  end

  a_watched_bit :
  assume property (@(posedge clk) 32'(watched) < ENTRY_W);

  // Reference queue of the watched bit, head at entry 0, emptied by a clear
  logic [FO_DEPTH-1:0] queue_q;
  logic [COUNT_W-1:0] queue_count_q;
  logic [FO_OVERFLOW_W-1:0] lost_q;
  logic [COUNT_W-1:0] kept;
  logic full;
  logic store;
  logic take;

  assign full  = queue_count_q == COUNT_W'(FO_DEPTH);
  assign store = push && !full;
  assign take  = pop && queue_count_q != '0;
  assign kept  = queue_count_q - COUNT_W'(take);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      queue_count_q <= '0;
      lost_q <= '0;
    end else begin
      queue_count_q <= kept + COUNT_W'(store);
      if (push && full && lost_q != '1) lost_q <= lost_q + 1'b1;
    end
    for (int index = 0; index < FO_DEPTH; index++) begin
      if (store && COUNT_W'(index) == kept) queue_q[index] <= push_entry[watched];
      else if (take && index + 1 < FO_DEPTH) queue_q[index] <= queue_q[index+1];
    end
  end

  // Entries leave in push order, each exactly once, and a push that finds
  // the log full is counted instead
  f_log_valid :
  assert property (@(posedge clk) !checking || valid == (queue_count_q != '0));

  f_log_head :
  assert property (@(posedge clk) !checking || !valid || entry[watched] == queue_q[0]);

  f_log_count :
  assert property (@(posedge clk) !checking || count == queue_count_q);

  f_log_overflow :
  assert property (@(posedge clk) !checking || overflow == lost_q);

  // Inductive invariants: the FIFO's head stage, the word in flight and the
  // RAM words between the pointers hold the reference queue in order
  localparam int unsigned AW = $clog2(FO_DEPTH);

  logic [FO_DEPTH-1:0][ENTRY_W-1:0] words;
  logic [COUNT_W-1:0] below_ram;

  assign words = u_dut.u_fifo.u_ram.u_view.words;
  assign below_ram = COUNT_W'(u_dut.u_fifo.stage_count) + COUNT_W'(u_dut.u_fifo.in_flight);

  f_inv_counts :
  assert property (@(posedge clk) !checking || (below_ram <= COUNT_W'(3)
      && queue_count_q <= COUNT_W'(FO_DEPTH)
      && COUNT_W'(u_dut.u_fifo.ram_count) <= COUNT_W'(FO_DEPTH)
      && below_ram + COUNT_W'(u_dut.u_fifo.ram_count) == queue_count_q
      && u_dut.u_fifo.write_ptr == u_dut.u_fifo.read_ptr + AW'(u_dut.u_fifo.ram_count)));

  f_inv_stage :
  assert property (@(posedge clk) !checking
      || ((u_dut.u_fifo.stage_count == '0 || u_dut.u_fifo.stage[0][watched] == queue_q[0])
      && (u_dut.u_fifo.stage_count < 2'd2 || u_dut.u_fifo.stage[1][watched] == queue_q[1])
      && (u_dut.u_fifo.stage_count < 2'd3 || u_dut.u_fifo.stage[2][watched] == queue_q[2])));

  f_inv_in_flight :
  assert property (@(posedge clk) !checking || !u_dut.u_fifo.in_flight
      || u_dut.u_fifo.ram_data[watched] == queue_q[u_dut.u_fifo.stage_count]);

  for (genvar word = 0; word < FO_DEPTH; word++) begin : g_word
    logic [AW-1:0] offset;

    assign offset = AW'(word) - u_dut.u_fifo.read_ptr;

    f_inv_word :
    assert property (@(posedge clk) !checking
        || COUNT_W'(offset) >= COUNT_W'(u_dut.u_fifo.ram_count)
        || words[word][watched] == queue_q[below_ram+COUNT_W'(offset)]);
  end

  f_inv_reset :
  assert property (@(posedge clk) !(checking && first));

endmodule
