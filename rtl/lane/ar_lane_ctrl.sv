// Lane controller: admits keys against credits, issues one slot per cycle
// into the lane pipeline and releases each result exactly LATENCY_L cycles
// after its key was accepted. Keys wait in the slip FIFO while a commit wave
// is issued, and a wave only starts when the oldest waiting key still meets
// its slack. Every result is paired with the tag, epoch and acceptance stamp
// its key left in the context FIFO at issue.
module ar_lane_ctrl
  import ar_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // LANE only names the instance for the bound checker.
    parameter int unsigned LANE = 0
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         init_done,
    input  logic                         key_valid,
    output logic                         key_ready,
    input  logic            [ HDR_W-1:0] key_hdr,
    input  logic            [PORT_W-1:0] key_port,
    input  logic            [ VRF_W-1:0] key_vrf,
    input  logic            [PROF_W-1:0] key_profile,
    input  logic            [ TAG_W-1:0] key_tag,
    output logic                         res_valid,
    input  logic                         res_ready,
    output result_t                      res_data,
           ar_slot_if.issue              slot,
           ar_wave_if.lane               wave,
           ar_res_if.dst                 res_in,
    output logic                         key_accepted,
    output logic                         result_sent,
    output status_e                      result_status,
    output reason_e                      result_reason,
    output logic                         wave_slot,
    output logic                         default_answer,
    output logic                         error_punt
);

  typedef struct packed {
    logic [HDR_W-1:0]   hdr;
    logic [PORT_W-1:0]  port;
    logic [VRF_W-1:0]   vrf;
    logic [PROF_W-1:0]  profile;
    logic [TAG_W-1:0]   tag;
    logic [STAMP_W-1:0] stamp;
  } slip_entry_t;

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [EPOCH_W-1:0] epoch;
    logic [STAMP_W-1:0] stamp;
  } context_t;

  localparam int unsigned SLIP_W = $bits(slip_entry_t);
  localparam int unsigned CONTEXT_W = $bits(context_t);
  localparam int unsigned CONTEXT_DEPTH = 64;
  localparam int unsigned CREDIT_W = $clog2(RESULT_DEPTH + 1);
  localparam int unsigned INDEX_W = WAVE_CNT_W - 1;

  // A result counts as ripe at this age, so it is loaded into the output
  // register one cycle later and shown the cycle after that.
  localparam int unsigned RIPE_AGE = LATENCY_L - 2;
  localparam int unsigned DUE_LEN = RIPE_AGE - ST_RESULT - 1;

  logic [STAMP_W-1:0] stamp_now;
  logic accept;
  logic take;
  logic [CREDIT_W-1:0] outstanding;
  logic [CREDIT_W-1:0] outstanding_next;
  logic key_ready_q;

  logic slip_head_valid;
  slip_entry_t slip_head;
  slip_entry_t slip_in;
  logic slip_push;
  logic slip_pop;

  slot_e slot_kind_q;
  logic [HDR_W-1:0] slot_hdr_q;
  logic [PORT_W-1:0] slot_port_q;
  logic [VRF_W-1:0] slot_vrf_q;
  logic [PROF_W-1:0] slot_profile_q;
  logic wave_slot_q;
  logic [INDEX_W-1:0] wave_index_q;
  logic [INDEX_W-1:0] wave_end_q;
  logic wave_last_q;
  logic [EPOCH_W-1:0] epoch_q;
  logic [ST_LAST_READ:0] retire_line;

  logic [STAMP_W-1:0] head_age;
  logic [STAMP_W:0] wave_limit;
  logic wave_fits;
  logic wave_more;
  logic wave_start;
  logic issue_wave;
  logic issue_key;
  logic issue_bypass;
  logic [INDEX_W-1:0] next_index;
  logic [INDEX_W-1:0] next_end;
  slip_entry_t issue_entry;

  logic ctx_push;
  context_t ctx_in;
  context_t ctx_head;

  result_t result_in;
  result_t result_head;
  logic [STAMP_W-1:0] result_age;
  logic [STAMP_W-1:0] due_index;
  logic [DUE_LEN-1:0] due;
  logic [CREDIT_W-1:0] ripe;
  logic load;

  logic res_valid_q;
  result_t res_data_q;

  // verilator lint_off UNUSEDSIGNAL
  // FIFO levels and head flags are read only by the bound checker.
  logic [$clog2(SLIP_DEPTH+1)-1:0] slip_count;
  logic ctx_head_valid;
  logic [$clog2(CONTEXT_DEPTH+1)-1:0] ctx_count;
  logic result_head_valid;
  logic [$clog2(RESULT_DEPTH+1)-1:0] result_count;
  // verilator lint_on UNUSEDSIGNAL

  logic key_accepted_q;
  logic result_sent_q;
  status_e result_status_q;
  reason_e result_reason_q;
  logic default_answer_q;
  logic error_punt_q;

  // Admission and credits
  assign accept = key_valid && key_ready_q;
  assign take = res_valid_q && res_ready;
  assign outstanding_next = outstanding + CREDIT_W'(accept) - CREDIT_W'(take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamp_now   <= '0;
      outstanding <= '0;
      key_ready_q <= 1'b0;
    end else begin
      stamp_now   <= stamp_now + 1'b1;
      outstanding <= outstanding_next;
      key_ready_q <= init_done && (outstanding_next < CREDIT_W'(RESULT_DEPTH));
    end
  end

  // Slip FIFO
  assign slip_in = '{
          hdr: key_hdr,
          port: key_port,
          vrf: key_vrf,
          profile: key_profile,
          tag: key_tag,
          stamp: stamp_now
      };

  ar_lane_fifo #(
      .DEPTH(SLIP_DEPTH),
      .WIDTH(SLIP_W)
  ) u_slip_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (slip_push),
      .pass      (issue_bypass),
      .push_data (slip_in),
      .pop       (slip_pop),
      .head_valid(slip_head_valid),
      .head_data (slip_head),
      .count     (slip_count)
  );

  // Wave admission against the oldest waiting key
  assign head_age = stamp_now - slip_head.stamp;
  assign wave_limit = (STAMP_W + 1)'(SLACK_B) - (STAMP_W + 1)'(wave.size);
  assign wave_fits = !wave_limit[STAMP_W] &&
      (!slip_head_valid || (head_age <= wave_limit[STAMP_W-1:0]));

  // The table memory may still show ready while the last slot of a wave is
  // out, so ready is ignored in every wave slot cycle.
  assign wave_more = wave_slot_q && !wave_last_q;
  assign wave_start = !wave_slot_q && wave.ready && wave_fits;
  assign issue_wave = wave_more || wave_start;
  assign next_index = wave_start ? '0 : wave_index_q + 1'b1;
  assign next_end = wave_start ? INDEX_W'(wave.size - 1'b1) : wave_end_q;

  // Slot choice
  assign issue_key = !issue_wave && (slip_head_valid || accept);
  assign issue_bypass = issue_key && !slip_head_valid;
  assign slip_pop = issue_key && slip_head_valid;
  assign slip_push = accept;
  assign issue_entry = slip_head_valid ? slip_head : slip_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_kind_q <= SLOT_IDLE;
      wave_slot_q <= 1'b0;
      wave_index_q <= '0;
      wave_end_q <= '0;
      wave_last_q <= 1'b0;
      epoch_q <= '0;
      retire_line <= '0;
    end else begin
      slot_kind_q <= issue_wave ? SLOT_WAVE : (issue_key ? SLOT_KEY : SLOT_IDLE);
      wave_slot_q <= issue_wave;
      wave_last_q <= issue_wave && (next_index == next_end);
      if (issue_wave) begin
        wave_index_q <= next_index;
        wave_end_q   <= next_end;
      end

      // The new epoch is current from the cycle the last slot is out
      if (issue_wave && (next_index == next_end)) epoch_q <= epoch_q + 1'b1;

      retire_line <= {retire_line[ST_LAST_READ-1:0], wave_last_q};
    end
  end

  always_ff @(posedge clk) begin
    if (issue_key) begin
      slot_hdr_q <= issue_entry.hdr;
      slot_port_q <= issue_entry.port;
      slot_vrf_q <= issue_entry.vrf;
      slot_profile_q <= issue_entry.profile;
    end
  end

  assign slot.slot = '{
          kind: slot_kind_q,
          hdr: slot_hdr_q,
          port: slot_port_q,
          vrf: slot_vrf_q,
          profile: slot_profile_q
      };
  assign wave.slot = wave_slot_q;
  assign wave.index = wave_index_q;
  assign wave.last = wave_last_q;
  assign wave.epoch = epoch_q;
  assign wave.retire = retire_line[ST_LAST_READ];

  // Context FIFO
  assign ctx_push = issue_key;
  assign ctx_in = '{tag: issue_entry.tag, epoch: epoch_q, stamp: issue_entry.stamp};

  ar_lane_fifo #(
      .DEPTH(CONTEXT_DEPTH),
      .WIDTH(CONTEXT_W)
  ) u_context_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (ctx_push),
      .pass      (1'b0),
      .push_data (ctx_in),
      .pop       (res_in.valid),
      .head_valid(ctx_head_valid),
      .head_data (ctx_head),
      .count     (ctx_count)
  );

  // Result FIFO
  always_comb begin
    result_in = res_in.res;
    result_in.tag = ctx_head.tag;
    result_in.epoch = ctx_head.epoch;
  end

  ar_lane_fifo #(
      .DEPTH(RESULT_DEPTH),
      .WIDTH(RESULT_W)
  ) u_result_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (res_in.valid),
      .pass      (1'b0),
      .push_data (result_in),
      .pop       (load),
      .head_valid(result_head_valid),
      .head_data (result_head),
      .count     (result_count)
  );

  // Release timer. A result arrives 52 to 68 cycles after its key was
  // accepted, so its stamp gives a short delay to the cycle in which it
  // ripens. We count ripe results instead of comparing the head's stamp with
  // the clock, because a result held back by res_ready outlives the stamp.
  assign result_age = stamp_now - ctx_head.stamp;
  assign due_index  = STAMP_W'(RIPE_AGE - 1) - result_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due  <= '0;
      ripe <= '0;
    end else begin
      due  <= (due >> 1) | (res_in.valid ? (DUE_LEN'(1) << due_index) : '0);
      ripe <= ripe + CREDIT_W'(due[0]) - CREDIT_W'(load);
    end
  end

  // Output register
  assign load = (ripe != '0) && (!res_valid_q || res_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid_q <= 1'b0;
    end else if (!res_valid_q || res_ready) begin
      res_valid_q <= load;
    end
  end

  always_ff @(posedge clk) begin
    if (load) res_data_q <= result_head;
  end

  assign key_ready = key_ready_q;
  assign res_valid = res_valid_q;
  assign res_data  = res_data_q;

  // Counter events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_accepted_q <= 1'b0;
      result_sent_q <= 1'b0;
      default_answer_q <= 1'b0;
      error_punt_q <= 1'b0;
    end else begin
      key_accepted_q <= accept;
      result_sent_q <= take;
      default_answer_q <= take && (res_data_q.source == SRC_NONE) &&
          (res_data_q.status != STATUS_ERROR);
      error_punt_q <= take && (res_data_q.status == STATUS_ERROR);
    end
  end

  // The status and reason of a taken result go out beside its result_sent pulse, because the
  // output register may already hold the next result by then
  always_ff @(posedge clk) begin
    result_status_q <= res_data_q.status;
    result_reason_q <= res_data_q.reason;
  end

  assign key_accepted = key_accepted_q;
  assign result_sent = result_sent_q;
  assign result_status = result_status_q;
  assign result_reason = result_reason_q;
  assign wave_slot = wave_slot_q;
  assign default_answer = default_answer_q;
  assign error_punt = error_punt_q;

endmodule
