// Lane controller issue order and wave start, bound into every ar_lane_ctrl
module ar_lane_sva
  import ar_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  key_valid,
    input logic                                  key_ready,
    input logic       [               HDR_W-1:0] key_hdr,
    input logic       [              PORT_W-1:0] key_port,
    input logic       [               VRF_W-1:0] key_vrf,
    input logic       [              PROF_W-1:0] key_profile,
    input lane_slot_t                            slot,
    input logic                                  wave_ready,
    input logic                                  wave_slot,
    input logic       [          WAVE_CNT_W-2:0] wave_index,
    input logic                                  slip_push,
    input logic                                  slip_pass,
    input logic                                  slip_pop,
    input logic       [$clog2(SLIP_DEPTH+1)-1:0] slip_count,
    input logic                                  context_push
);

  localparam int unsigned RING = 256;

  typedef struct packed {
    logic [HDR_W-1:0]  hdr;
    logic [PORT_W-1:0] port;
    logic [VRF_W-1:0]  vrf;
    logic [PROF_W-1:0] profile;
  } key_t;

  // Checks pause in the first cycle after reset, as in the unit checkers
  logic out_of_reset;
  logic live;

  always_ff @(posedge clk) out_of_reset <= rst_n;
  assign live = rst_n && out_of_reset;

  // Accepted keys in order
  key_t accepted_key[RING];
  int unsigned accepted;
  int unsigned issued;
  key_t expected;
  key_t shown;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= 0;
      issued   <= 0;
    end else begin
      if (key_valid && key_ready) begin
        accepted_key[accepted%RING] <= '{
            hdr: key_hdr,
            port: key_port,
            vrf: key_vrf,
            profile: key_profile
        };
        accepted <= accepted + 1;
      end
      if (slot.kind == SLOT_KEY) issued <= issued + 1;
    end
  end

  assign expected = accepted_key[issued%RING];
  assign shown = '{hdr: slot.hdr, port: slot.port, vrf: slot.vrf, profile: slot.profile};

  a_issue_order :
  assert property (@(posedge clk) disable iff (!live)
      slot.kind == SLOT_KEY |-> issued < accepted && shown == expected)
  else $error("lane %0d: key slot %0d does not show the next accepted key", LANE, issued);

  // A wave starts on an offer and never right behind another wave's slot
  a_wave_gap :
  assert property (@(posedge clk) disable iff (!live) wave_slot && wave_index == '0 |-> $past(
      wave_ready
  ) && !$past(
      wave_slot
  ))
  else $error("lane %0d: wave started without an offer or right behind a wave slot", LANE);

  // A key may pass the slip FIFO only while it is empty
  a_slip_pass :
  assert property (@(posedge clk) disable iff (!live)
      slip_pass |-> slip_push && !slip_pop && slip_count == '0)
  else $error("lane %0d: key passed a slip FIFO holding %0d keys", LANE, slip_count);

  // Every key slot left its context one cycle earlier, and only key slots do
  a_context_push :
  assert property (@(posedge clk) disable iff (!live) $past(
      rst_n
  ) |-> (slot.kind == SLOT_KEY) == $past(
      context_push
  ))
  else $error("lane %0d: key slot and context push out of step", LANE);

endmodule

bind ar_lane_ctrl ar_lane_sva #(
    .LANE(LANE)
) u_lane_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .key_valid   (key_valid),
    .key_ready   (key_ready),
    .key_hdr     (key_hdr),
    .key_port    (key_port),
    .key_vrf     (key_vrf),
    .key_profile (key_profile),
    .slot        (slot.slot),
    .wave_ready  (wave.ready),
    .wave_slot   (wave_slot_q),
    .wave_index  (wave_index_q),
    .slip_push   (slip_push),
    .slip_pass   (issue_bypass),
    .slip_pop    (slip_pop),
    .slip_count  (slip_count),
    .context_push(ctx_push)
);
