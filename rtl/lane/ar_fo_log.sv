// Failover log: a 64-entry FIFO of liveness changes and a saturating count of
// the changes that found it full
module ar_fo_log
  import ar_pkg::*;
#(
    localparam int unsigned LOG_COUNT_W = $clog2(FO_DEPTH + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          push,
    input  fo_entry_t                     push_entry,
    input  logic                          pop,
    input  logic                          clear,
    output logic                          valid,
    output fo_entry_t                     entry,
    output logic      [  LOG_COUNT_W-1:0] count,
    output logic      [FO_OVERFLOW_W-1:0] overflow
);

  logic fifo_rst_n;
  logic full;
  logic store;
  logic take;

  // A clear restarts the FIFO through its reset, which drops an entry that
  // is pushed in the same cycle.
  assign fifo_rst_n = rst_n && !clear;
  assign full = count == LOG_COUNT_W'(FO_DEPTH);
  assign store = push && !full && !clear;
  assign take = pop && valid && !clear;

  ar_lane_fifo #(
      .DEPTH(FO_DEPTH),
      .WIDTH($bits(fo_entry_t))
  ) u_fifo (
      .clk       (clk),
      .rst_n     (fifo_rst_n),
      .push      (store),
      .pass      (1'b0),
      .push_data (push_entry),
      .pop       (take),
      .head_valid(valid),
      .head_data (entry),
      .count     (count)
  );

  // Lost entries
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      overflow <= '0;
    end else if (push && full && overflow != '1) begin
      overflow <= overflow + 1'b1;
    end
  end

endmodule
