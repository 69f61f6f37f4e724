// Valid and payload held until the handshake, judged against the source's reset
module ar_hold_chk #(
    parameter int unsigned WIDTH   = 1,
    parameter string       CHANNEL = "channel"
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] payload
);

  // Checks also pause in the first cycle after reset, because disable iff
  // reads the current reset value and a reset released at the clock edge
  // would otherwise let attempts start on reset-time samples.
  logic out_of_reset;
  logic live;

  always_ff @(posedge clk) out_of_reset <= rst_n;
  assign live = rst_n && out_of_reset;

  a_held :
  assert property (@(posedge clk) disable iff (!live) valid && !ready |=> valid && $stable(
      payload
  ))
  else $error("%s: valid dropped or payload changed before the handshake", CHANNEL);

endmodule
