// Assertions on the failover log against a shadow FIFO
module ar_frr_log_chk
  import ar_pkg::*;
#(
    localparam int unsigned LOG_COUNT_W = $clog2(FO_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                          push,
    input fo_entry_t                     push_entry,
    input logic                          pop,
    input logic                          clear,
    input logic                          valid,
    input fo_entry_t                     entry,
    input logic      [  LOG_COUNT_W-1:0] count,
    input logic      [FO_OVERFLOW_W-1:0] overflow
);

  localparam int unsigned POINTER_W = $clog2(FO_DEPTH);

  fo_entry_t shadow[FO_DEPTH];
  logic [POINTER_W-1:0] head;
  logic [LOG_COUNT_W-1:0] held;
  logic [FO_OVERFLOW_W-1:0] lost;
  logic stored;
  logic taken;

  assign stored = push && held != LOG_COUNT_W'(FO_DEPTH);
  assign taken  = pop && held != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head <= '0;
      held <= '0;
      lost <= '0;
    end else begin
      if (stored) shadow[POINTER_W'(head+POINTER_W'(held))] <= push_entry;
      if (taken) head <= head + 1'b1;
      held <= held + LOG_COUNT_W'(stored) - LOG_COUNT_W'(taken);
      if (push && !stored && lost != '1) lost <= lost + 1'b1;
    end
  end

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == held && valid == (held != '0));

  a_head :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> entry == shadow[head]);

  a_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) overflow == lost);

  a_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count <= LOG_COUNT_W'(FO_DEPTH));

endmodule

bind ar_fo_log ar_frr_log_chk u_frr_log_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .push_entry(push_entry),
    .pop(pop),
    .clear(clear),
    .valid(valid),
    .entry(entry),
    .count(count),
    .overflow(overflow)
);
