// Liveness bitmap shared by both lanes, with the change detection that feeds
// the failover log. An accepted event is registered and written to the map
// one cycle later, so a read in cycle t sees every event accepted up to t - 2.
// The event is compared with its map bit as it is accepted, with the event
// still in the register forwarded, and a change is pushed into the log in the
// next cycle.
module ar_live_map
  import ar_pkg::*;
#(
    parameter int unsigned TABLE_SHIFT = 0
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    init_done,
    input  logic                                                    live_valid,
    output logic                                                    live_ready,
    input  logic        [   LIVE_W-1:0]                             live_index,
    input  logic                                                    live_state,
    input  logic        [NUM_LANES-1:0][LIVE_READS-1:0][LIVE_W-1:0] read_index,
    output logic        [NUM_LANES-1:0][LIVE_READS-1:0]             read_up,
           ar_fo_if.log                                             fo
);

  localparam int unsigned WORD_W = 32;

  // A reduced map keeps the low index bits, so indexes that differ only above
  // them share one bit. Only the unit layout takes it smaller.
  localparam int unsigned MAP_W = LIVE_W - TABLE_SHIFT;
  localparam int unsigned MAP_BITS = 1 << MAP_W;
  localparam int unsigned WORD_INDEX_W = MAP_W - $clog2(WORD_W);

  logic                  ready_q;
  logic                  accept;
  logic                  event_valid;
  logic [    LIVE_W-1:0] event_index;
  logic                  event_state;
  logic [FO_STAMP_W-1:0] event_stamp;
  logic [FO_STAMP_W-1:0] cycle_count;
  logic [  MAP_BITS-1:0] live_bits;
  logic                  changed;
  logic                  bit_before;
  logic                  change_q;

  assign accept = live_valid && ready_q;

  // Event register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q     <= 1'b0;
      event_valid <= 1'b0;
      cycle_count <= '0;
    end else begin
      ready_q     <= init_done;
      event_valid <= accept;
      cycle_count <= cycle_count + 1'b1;
    end
  end

  // The bit as left by every earlier event
  // We compare here rather than after the register, because the 4,096:1
  // read in front of the log's write enables left that cycle late.
  assign bit_before = (event_valid && event_index[MAP_W-1:0] == live_index[MAP_W-1:0]) ?
      event_state : live_bits[live_index[MAP_W-1:0]];

  always_ff @(posedge clk) begin
    if (accept) begin
      event_index <= live_index;
      event_state <= live_state;
      event_stamp <= cycle_count;
      change_q    <= bit_before != live_state;
    end
  end

  assign live_ready = ready_q;

  // Map write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_bits <= '0;
    end else if (event_valid) begin
      live_bits[event_index[MAP_W-1:0]] <= event_state;
    end
  end

  // Lane reads
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int read = 0; read < LIVE_READS; read++) begin
        read_up[lane][read] = live_bits[read_index[lane][read][MAP_W-1:0]];
      end
    end
  end

  // Failover log
  assign changed = event_valid && change_q;

  ar_fo_log u_log (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (changed),
      .push_entry('{stamp: event_stamp, state: event_state, index: event_index}),
      .pop       (fo.pop),
      .clear     (fo.clear),
      .valid     (fo.valid),
      .entry     (fo.entry),
      .count     (fo.count),
      .overflow  (fo.overflow)
  );

  // Map word read by the register block
  assign fo.live_word = live_bits[fo.live_word_index[WORD_INDEX_W-1:0]*WORD_W+:WORD_W];

endmodule
