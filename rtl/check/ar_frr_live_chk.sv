// Assertions on the liveness map: reset, the read window, the customer's
// eight-cycle bound, change detection and the map word read
module ar_frr_live_chk
  import ar_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic              live_valid,
    input logic              live_ready,
    input logic [LIVE_W-1:0] live_index,
    input logic              live_state,

    input logic [NUM_LANES-1:0][LIVE_READS-1:0][LIVE_W-1:0] read_index,
    input logic [NUM_LANES-1:0][LIVE_READS-1:0]             read_up,

    input logic      push,
    input fo_entry_t push_entry,

    input logic [ 6:0] live_word_index,
    input logic [31:0] live_word
);

  // A key is issued at least one cycle after it is accepted, so a key read
  // in cycle t was accepted in cycle t - ST_LIVE - 1 or earlier.
  localparam int unsigned ISSUE_MIN = 1;
  localparam int unsigned KEY_AGE_MIN = ST_LIVE + ISSUE_MIN;
  localparam int unsigned TARGET = 8;
  localparam int unsigned WORD_W = 32;

  logic accept;
  logic [NUM_LIVE-1:0] ref_bits;
  logic [NUM_LIVE-1:0] ref_visible;
  logic [FO_STAMP_W-1:0] cycle;
  logic [FO_STAMP_W-1:0] last_event[NUM_LIVE];

  assign accept = live_valid && live_ready;

  // Reference map, and the cycle of the last event to each bit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_bits <= '0;
      ref_visible <= '0;
      cycle <= '0;
      for (int index = 0; index < NUM_LIVE; index++) last_event[index] <= '0;
    end else begin
      if (accept) begin
        ref_bits[live_index]   <= live_state;
        last_event[live_index] <= cycle;
      end
      ref_visible <= ref_bits;
      cycle <= cycle + 1'b1;
    end
  end

  a_ready_reset :
  assert property (@(posedge clk) !rst_n |=> !live_ready);

  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> live_ready == $past(
      init_done
  ));

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    for (genvar read = 0; read < LIVE_READS; read++) begin : g_read
      // Every event accepted up to t - 2 is seen in cycle t, and none after
      a_window :
      assert property (@(posedge clk) disable iff (!rst_n)
        read_up[lane][read] == ref_visible[read_index[lane][read]]);

      // A key accepted 8 or more cycles after the last event to its bit reads
      // that event's state
      a_eight_cycles :
      assert property (@(posedge clk) disable iff (!rst_n)
        cycle - last_event[read_index[lane][read]] >= FO_STAMP_W'(KEY_AGE_MIN + TARGET) |->
            read_up[lane][read] == ref_bits[read_index[lane][read]]);
    end
  end

  // A log entry for exactly the events that change their bit
  a_change :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> push == ($past(
      accept
  ) && ref_visible[$past(
      live_index
  )] != $past(
      live_state
  )));

  a_entry :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_entry.index == $past(
      live_index
  ) && push_entry.state == $past(
      live_state
  ) && push_entry.stamp == $past(
      cycle
  ));

  a_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    live_word == ref_visible[live_word_index*WORD_W+:WORD_W]);

endmodule

bind ar_live_map ar_frr_live_chk u_frr_live_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .live_valid(live_valid),
    .live_ready(live_ready),
    .live_index(live_index),
    .live_state(live_state),
    .read_index(read_index),
    .read_up(read_up),
    .push(changed),
    .push_entry('{stamp: event_stamp, state: event_state, index: event_index}),
    .live_word_index(fo.live_word_index),
    .live_word(fo.live_word)
);
