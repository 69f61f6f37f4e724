// Liveness map proof harness: one watched bit, free events and free reads
module ar_frr_live_fv
  import ar_pkg::*;
#(
    localparam int unsigned AGE_W = 8
) (
    input logic                                             clk,
    input logic                                             init_done,
    input logic                                             live_valid,
    input logic [   LIVE_W-1:0]                             live_index,
    input logic                                             live_state,
    input logic [NUM_LANES-1:0][LIVE_READS-1:0][LIVE_W-1:0] read_index,
    input logic [NUM_LANES-1:0][LIVE_READS-1:0][ AGE_W-1:0] key_age,
    input logic                                             fo_pop,
    input logic                                             fo_clear,
    input logic [          6:0]                             live_word_index,
    input logic [   LIVE_W-1:0]                             pick_bit
);

  // The selector reads the map in the cycle its key reaches ST_LIVE, and a key
  // is issued at least one cycle after it is accepted.
  localparam int unsigned KEY_AGE_MIN = ST_LIVE + 1;
  localparam int unsigned AGE_MAX = (1 << AGE_W) - 1;

  // Reset in the first cycle only
  logic first = 1'b1;
  logic checking = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    first <= 1'b0;
    checking <= first || checking;
  end

  assign rst_n = !first;

  // Watched bit
  logic [LIVE_W-1:0] watched;

  always_ff @(posedge clk) begin
    if (first) watched <= pick_bit;
  end

  // Design under test
  logic live_ready;
  logic [NUM_LANES-1:0][LIVE_READS-1:0] read_up;

  ar_fo_if fo ();

  assign fo.pop = fo_pop;
  assign fo.clear = fo_clear;
  assign fo.live_word_index = live_word_index;

  logic unused_log;

  assign unused_log = ^{fo.valid, fo.entry, fo.count, fo.overflow};

  ar_live_map u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (init_done),
      .live_valid(live_valid),
      .live_ready(live_ready),
      .live_index(live_index),
      .live_state(live_state),
      .read_index(read_index),
      .read_up   (read_up),
      .fo        (fo)
  );

  // Reference of the watched bit
  logic accept;
  logic accept_q;
  logic [LIVE_W-1:0] index_q;
  logic state_q;
  logic [FO_STAMP_W-1:0] stamp_q;
  logic [FO_STAMP_W-1:0] cycle_q;
  logic bit_state_q;
  logic bit_visible_q;
  logic [AGE_W-1:0] bit_age_q;

  assign accept = rst_n && live_valid && live_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_q      <= 1'b0;
      cycle_q       <= '0;
      bit_state_q   <= 1'b0;
      bit_visible_q <= 1'b0;
      bit_age_q     <= AGE_W'(AGE_MAX);
    end else begin
      accept_q      <= accept;
      cycle_q       <= cycle_q + 1'b1;
      bit_visible_q <= bit_state_q;
      if (accept && live_index == watched) begin
        bit_state_q <= live_state;
        bit_age_q   <= AGE_W'(1);
      end else if (bit_age_q != AGE_W'(AGE_MAX)) begin
        bit_age_q <= bit_age_q + 1'b1;
      end
    end
    if (accept) begin
      index_q <= live_index;
      state_q <= live_state;
      stamp_q <= cycle_q;
    end
  end

  // Keys read the map no earlier than their first stage allows
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    for (genvar read = 0; read < LIVE_READS; read++) begin : g_read
      logic watched_read;

      assign watched_read = read_index[lane][read] == watched;

      a_key_age :
      assume property (@(posedge clk) key_age[lane][read] >= AGE_W'(KEY_AGE_MIN));

      // Every event accepted up to t - 2 is seen in cycle t, and none after
      f_live_window :
      assert property (@(posedge clk) !checking || !watched_read
          || read_up[lane][read] == bit_visible_q);

      // An event accepted in cycle e is seen from e + 2 on
      f_live_seen :
      assert property (@(posedge clk) !checking || !watched_read || bit_age_q < AGE_W'(2)
          || read_up[lane][read] == bit_state_q);

      // A key accepted at most ST_LIVE - 1 cycles before the last event to
      // its bit, or any time after it, reads that event's state
      f_live_key :
      assert property (@(posedge clk) !checking || !watched_read
          || 32'(bit_age_q) + ST_LIVE - 1 < 32'(key_age[lane][read])
          || read_up[lane][read] == bit_state_q);
    end
  end

  // Exactly the events that change their bit are pushed into the log, once,
  // with their own index, state and acceptance cycle
  f_live_change :
  assert property (@(posedge clk) !checking || !accept_q || index_q != watched
      || u_dut.changed == (state_q != bit_visible_q));

  f_live_push_event :
  assert property (@(posedge clk) !checking || !u_dut.changed || accept_q);

  f_live_entry :
  assert property (@(posedge clk) !checking || !u_dut.changed
      || (u_dut.event_index == index_q && u_dut.event_state == state_q
      && u_dut.event_stamp == stamp_q));

  // The map word read by the register block
  f_live_word :
  assert property (@(posedge clk) !checking || live_word_index != watched[LIVE_W-1:5]
      || fo.live_word[watched[4:0]] == bit_visible_q);

  // Inductive invariants: the event register and the map bit hold the
  // reference
  f_inv_event :
  assert property (@(posedge clk) !checking || (u_dut.event_valid == accept_q
      && u_dut.cycle_count == cycle_q
      && (!accept_q || (u_dut.event_index == index_q && u_dut.event_state == state_q
      && u_dut.event_stamp == stamp_q))));

  f_inv_bit :
  assert property (@(posedge clk) !checking || (u_dut.live_bits[watched] == bit_visible_q
      && ((accept_q && index_q == watched) ? bit_age_q == AGE_W'(1) && bit_state_q == state_q
      : bit_state_q == bit_visible_q)
      && (bit_age_q != '0)));

  f_inv_reset :
  assert property (@(posedge clk) !(checking && first));

endmodule
