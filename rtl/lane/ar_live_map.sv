// Liveness bitmap, one bit per link, written by liveness events
module ar_live_map
  import ar_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                init_done,
    input  logic                live_valid,
    output logic                live_ready,
    input  logic [  LIVE_W-1:0] live_index,
    input  logic                live_state,
    output logic [NUM_LIVE-1:0] live_bits
);

  logic ready_q;
  logic event_valid;
  logic [LIVE_W-1:0] event_index;
  logic event_state;

  // Event register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      event_valid <= 1'b0;
    end else begin
      ready_q <= init_done;
      event_valid <= live_valid && ready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (live_valid && ready_q) begin
      event_index <= live_index;
      event_state <= live_state;
    end
  end

  // Map write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_bits <= '0;
    end else if (event_valid) begin
      live_bits[event_index] <= event_state;
    end
  end

  assign live_ready = ready_q;

endmodule
