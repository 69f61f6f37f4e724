// Lane controller assertions, bound into every ar_lane_ctrl
module ar_lane_ctrl_chk
  import ar_pkg::*;
#(
    parameter int unsigned LANE = 0,
    parameter int unsigned CONTEXT_DEPTH = 64
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  init_done,
    input logic                                  key_valid,
    input logic                                  key_ready,
    input logic    [                  TAG_W-1:0] key_tag,
    input logic                                  res_valid,
    input logic                                  res_ready,
    input result_t                               res_data,
    input slot_e                                 slot_kind,
    input logic                                  wave_ready,
    input logic    [             WAVE_CNT_W-1:0] wave_size,
    input logic                                  wave_slot,
    input logic    [             WAVE_CNT_W-2:0] wave_index,
    input logic                                  wave_last,
    input logic                                  wave_retire,
    input logic    [                EPOCH_W-1:0] wave_epoch,
    input logic                                  res_in_valid,
    input logic    [   $clog2(SLIP_DEPTH+1)-1:0] slip_count,
    input logic                                  slip_head_valid,
    input logic                                  slip_push,
    input logic                                  slip_pass,
    input logic                                  slip_pop,
    input logic    [$clog2(CONTEXT_DEPTH+1)-1:0] ctx_count,
    input logic                                  ctx_head_valid,
    input logic    [ $clog2(RESULT_DEPTH+1)-1:0] result_count,
    input logic                                  result_head_valid,
    input logic                                  result_load,
    input logic    [ $clog2(RESULT_DEPTH+1)-1:0] ripe,
    input logic    [                STAMP_W-1:0] result_age
);

  localparam int unsigned RING = 256;

  // Checks also pause in the first cycle after reset, because disable iff
  // reads the current reset value and a reset released at the clock edge
  // would otherwise let attempts start on reset-time samples.
  logic out_of_reset;
  logic live;

  always_ff @(posedge clk) out_of_reset <= rst_n;
  assign live = rst_n && out_of_reset;


  // Keys seen at the ports, in acceptance order
  int unsigned cycle;
  int unsigned accepted;
  int unsigned issued;
  int unsigned taken;
  int unsigned last_take;
  logic any_take;
  int unsigned accept_cycle[RING];
  logic [TAG_W-1:0] accept_tag[RING];
  logic [EPOCH_W-1:0] issue_epoch[RING];
  logic [WAVE_CNT_W-1:0] size_before;
  logic [WAVE_CNT_W-1:0] wave_end;
  logic [ST_LAST_READ:0] last_history;

  logic accept;
  logic take;
  int unsigned outstanding;
  int unsigned head_due;
  int unsigned head_present;

  assign accept = key_valid && key_ready;
  assign take = res_valid && res_ready;
  assign outstanding = accepted - taken;
  assign head_due = accept_cycle[taken%RING] + LATENCY_L;
  assign head_present = (any_take && last_take + 1 > head_due) ? last_take + 1 : head_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      accepted <= 0;
      issued <= 0;
      taken <= 0;
      last_take <= 0;
      any_take <= 1'b0;
      wave_end <= '0;
      last_history <= '0;
    end else begin
      last_history <= {last_history[ST_LAST_READ-1:0], wave_slot && wave_last};
      cycle <= cycle + 1;
      if (accept) begin
        accept_cycle[accepted%RING] <= cycle;
        accept_tag[accepted%RING] <= key_tag;
        accepted <= accepted + 1;
      end
      if (slot_kind == SLOT_KEY) begin
        issue_epoch[issued%RING] <= wave_epoch;
        issued <= issued + 1;
      end
      if (take) begin
        taken <= taken + 1;
        last_take <= cycle;
        any_take <= 1'b1;
      end
      if (wave_slot && wave_index == '0) wave_end <= size_before - 1'b1;
    end
    size_before <= wave_size;
  end

  // Reset and initialisation
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !key_ready && !res_valid && !wave_slot)
  else $error("lane %0d: ready or valid out of reset", LANE);

  a_ready_rule :
  assert property (@(posedge clk) disable iff (!live) key_ready == ($past(
      rst_n
  ) && $past(
      init_done
  ) && outstanding < RESULT_DEPTH))
  else $error("lane %0d: key_ready breaks the credit rule", LANE);

  // Slot issue and slack
  a_key_exists :
  assert property (@(posedge clk) disable iff (!live) slot_kind == SLOT_KEY |-> issued < accepted)
  else $error("lane %0d: key slot without a waiting key", LANE);

  a_key_slack :
  assert property (@(posedge clk) disable iff (!live)
      slot_kind == SLOT_KEY |-> cycle - accept_cycle[issued%RING] - 1 <= SLACK_B)
  else $error("lane %0d: key waited more than SLACK_B", LANE);

  a_no_idle_while_waiting :
  assert property (@(posedge clk) disable iff (!live) slot_kind == SLOT_IDLE |-> issued == accepted)
  else $error("lane %0d: idle slot while a key waits", LANE);

  a_wave_admission :
  assert property (@(posedge clk) disable iff (!live)
      wave_slot && wave_index == '0 && issued < accepted |->
      cycle + 32'(size_before) - accept_cycle[issued%RING] - 1 <= SLACK_B)
  else $error("lane %0d: wave admitted past the oldest key's slack", LANE);

  // Wave slots
  a_wave_kind :
  assert property (@(posedge clk) disable iff (!live) wave_slot == (slot_kind == SLOT_WAVE))
  else $error("lane %0d: wave.slot disagrees with the slot kind", LANE);

  a_wave_first :
  assert property (@(posedge clk) disable iff (!live) wave_slot && wave_index == '0 |-> $past(
      wave_ready
  ) && size_before >= 1 && 32'(size_before) <= MAX_WAVE && wave_last == (size_before == 1))
  else $error("lane %0d: wave started without a valid offer", LANE);

  a_wave_contiguous :
  assert property (@(posedge clk) disable iff (!live)
      wave_slot && !wave_last |=> wave_slot && wave_index == $past(
      wave_index
  ) + 1'b1)
  else $error("lane %0d: wave slots not contiguous", LANE);

  a_wave_length :
  assert property (@(posedge clk) disable iff (!live)
      wave_slot && wave_index != '0 |-> wave_last == (WAVE_CNT_W'(wave_index) == wave_end))
  else $error("lane %0d: wave length differs from its size", LANE);

  a_last_in_wave :
  assert property (@(posedge clk) disable iff (!live) wave_last |-> wave_slot)
  else $error("lane %0d: wave.last outside a wave slot", LANE);

  // Epochs and retire
  a_epoch_reset :
  assert property (@(posedge clk) !rst_n |=> wave_epoch == '0)
  else $error("lane %0d: epoch not cleared by reset", LANE);

  a_epoch_step :
  assert property (@(posedge clk) disable iff (!live) $past(
      rst_n
  ) && wave_epoch != $past(
      wave_epoch
  ) |-> wave_slot && wave_last && wave_epoch == $past(
      wave_epoch
  ) + 1'b1)
  else $error("lane %0d: epoch moved outside a wave's last slot", LANE);

  a_epoch_at_last :
  assert property (@(posedge clk) disable iff (!live)
      wave_slot && wave_last |-> wave_epoch != $past(
      wave_epoch
  ))
  else $error("lane %0d: epoch did not advance at the last slot", LANE);

  a_retire :
  assert property (@(posedge clk) disable iff (!live) wave_retire == last_history[ST_LAST_READ])
  else $error("lane %0d: retire not exactly ST_LAST_READ + 1 after a last slot", LANE);

  // FIFOs
  a_slip_bound :
  assert property (@(posedge clk) disable iff (!live) 32'(slip_count) <= SLACK_B + 1)
  else $error("lane %0d: slip FIFO holds more than SLACK_B + 1 keys", LANE);

  a_slip_head :
  assert property (@(posedge clk) disable iff (!live) slip_head_valid == (slip_count != '0))
  else $error("lane %0d: slip FIFO head lags its count", LANE);

  a_slip_pass :
  assert property (@(posedge clk) disable iff (!live) slip_pass |-> slip_count == '0)
  else $error("lane %0d: key bypassed a non-empty slip FIFO", LANE);

  a_slip_underflow :
  assert property (@(posedge clk) disable iff (!live) slip_pop |-> slip_head_valid)
  else $error("lane %0d: slip FIFO underflow", LANE);

  a_slip_overflow :
  assert property (@(posedge clk) disable iff (!live)
      slip_push && !slip_pop |-> 32'(slip_count) < SLIP_DEPTH)
  else $error("lane %0d: slip FIFO overflow", LANE);

  a_context_underflow :
  assert property (@(posedge clk) disable iff (!live) res_in_valid |-> ctx_head_valid)
  else $error("lane %0d: result without a context", LANE);

  a_context_overflow :
  assert property (@(posedge clk) disable iff (!live) 32'(ctx_count) <= ST_RESULT + 1)
  else $error("lane %0d: context FIFO above the pipeline depth", LANE);

  a_result_overflow :
  assert property (@(posedge clk) disable iff (!live) 32'(result_count) <= RESULT_DEPTH)
  else $error("lane %0d: result FIFO overflow", LANE);

  a_result_underflow :
  assert property (@(posedge clk) disable iff (!live) result_load |-> result_head_valid)
  else $error("lane %0d: result FIFO underflow", LANE);

  a_ripe_present :
  assert property (@(posedge clk) disable iff (!live) ripe <= result_count)
  else $error("lane %0d: ripe count above the FIFO level", LANE);

  // Results
  a_result_age :
  assert property (@(posedge clk) disable iff (!live)
      res_in_valid |-> 32'(result_age) >= ST_RESULT + 1 &&
      32'(result_age) <= ST_RESULT + SLACK_B + 1)
  else $error("lane %0d: pipeline result outside its stage window", LANE);

  a_res_stable :
  assert property (@(posedge clk) disable iff (!live)
      res_valid && !res_ready |=> res_valid && $stable(
      res_data
  ))
  else $error("lane %0d: result changed before it was taken", LANE);

  a_res_release :
  assert property (@(posedge clk) disable iff (!live)
      res_valid == (taken < accepted && cycle >= head_present))
  else $error("lane %0d: result not presented at max(accept + LATENCY_L, previous take + 1)", LANE);

  a_res_order :
  assert property (@(posedge clk) disable iff (!live)
      res_valid |-> res_data.tag == accept_tag[taken%RING])
  else $error("lane %0d: result out of acceptance order", LANE);

  a_res_epoch :
  assert property (@(posedge clk) disable iff (!live)
      res_valid |-> res_data.epoch == issue_epoch[taken%RING])
  else $error("lane %0d: result epoch differs from the issue epoch", LANE);

endmodule

bind ar_lane_ctrl ar_lane_ctrl_chk #(
    .LANE         (LANE),
    .CONTEXT_DEPTH(CONTEXT_DEPTH)
) u_lane_ctrl_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .init_done        (init_done),
    .key_valid        (key_valid),
    .key_ready        (key_ready),
    .key_tag          (key_tag),
    .res_valid        (res_valid),
    .res_ready        (res_ready),
    .res_data         (res_data),
    .slot_kind        (slot_kind_q),
    .wave_ready       (wave.ready),
    .wave_size        (wave.size),
    .wave_slot        (wave_slot_q),
    .wave_index       (wave_index_q),
    .wave_last        (wave_last_q),
    .wave_retire      (retire_line[ST_LAST_READ]),
    .wave_epoch       (epoch_q),
    .res_in_valid     (res_in.valid),
    .slip_count       (slip_count),
    .slip_head_valid  (slip_head_valid),
    .slip_push        (slip_push),
    .slip_pass        (issue_bypass),
    .slip_pop         (slip_pop),
    .ctx_count        (ctx_count),
    .ctx_head_valid   (ctx_head_valid),
    .result_count     (result_count),
    .result_head_valid(result_head_valid),
    .result_load      (load),
    .ripe             (ripe),
    .result_age       (result_age)
);
