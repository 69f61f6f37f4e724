// Lane controller proof harness with one watched key among free traffic
module ar_lane_ctrl_fv
  import ar_pkg::*;
(
    input logic                     clk,
    input logic                     init_done,
    input logic                     key_valid,
    input logic    [     HDR_W-1:0] key_hdr,
    input logic    [    PORT_W-1:0] key_port,
    input logic    [     VRF_W-1:0] key_vrf,
    input logic    [    PROF_W-1:0] key_profile,
    input logic    [     TAG_W-1:0] key_tag,
    input logic                     res_ready,
    input logic                     wave_ready,
    input logic    [WAVE_CNT_W-1:0] wave_size,
    input result_t                  pipe_result,
    input logic                     pick,
    input logic    [     TAG_W-1:0] pick_tag,
    input logic    [     VRF_W-1:0] pick_vrf
);

  localparam int unsigned TRACK_W = 8;
  localparam int unsigned AGE_MAX = 255;

  typedef enum logic [1:0] {
    WATCH_IDLE    = 2'd0,
    WATCH_WAITING = 2'd1,
    WATCH_ISSUED  = 2'd2
  } watch_e;

  // Reset in the first cycle only
  logic first = 1'b1;
  logic first_check = 1'b0;
  logic checking = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    first <= 1'b0;
    first_check <= first;
    checking <= first || checking;
  end

  assign rst_n = !first;

  // The watched key carries this tag and VRF, and no other key does
  logic [TAG_W-1:0] watch_tag;
  logic [VRF_W-1:0] watch_vrf;

  always_ff @(posedge clk) begin
    if (first) begin
      watch_tag <= pick_tag;
      watch_vrf <= pick_vrf;
    end
  end

  // Design under test
  logic key_ready;
  logic res_valid;
  result_t res_data;
  logic key_accepted;
  logic result_sent;
  status_e result_status;
  reason_e result_reason;
  logic wave_slot_event;
  logic default_answer;
  logic error_punt;

  ar_slot_if slot ();
  ar_wave_if wave ();
  ar_res_if res_in ();

  logic unused_outputs;

  assign unused_outputs = ^{key_accepted, result_sent, result_status, result_reason,
      wave_slot_event, default_answer, error_punt,
      slot.slot.hdr, slot.slot.port, slot.slot.profile};

  ar_lane_ctrl #(
      .LANE(0)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .key_valid     (key_valid),
      .key_ready     (key_ready),
      .key_hdr       (key_hdr),
      .key_port      (key_port),
      .key_vrf       (key_vrf),
      .key_profile   (key_profile),
      .key_tag       (key_tag),
      .res_valid     (res_valid),
      .res_ready     (res_ready),
      .res_data      (res_data),
      .slot          (slot),
      .wave          (wave),
      .res_in        (res_in),
      .key_accepted  (key_accepted),
      .result_sent   (result_sent),
      .result_status (result_status),
      .result_reason (result_reason),
      .wave_slot     (wave_slot_event),
      .default_answer(default_answer),
      .error_punt    (error_punt)
  );

  // Table memory offer
  assign wave.ready = wave_ready;
  assign wave.size  = wave_size;

  a_wave_offer :
  assume property (@(posedge clk) !wave_ready
      || (wave_size != '0 && wave_size <= WAVE_CNT_W'(MAX_WAVE)));

  // The lane FIFOs behave as plain queues, which ar_lane_fifo.sby proves
  // separately. The proof script cuts the FIFO outputs, so the assumptions
  // below are all that drives them. Each reference queue keeps only whether
  // an entry is the watched key and its stamp.
  typedef struct packed {
    logic               watched;
    logic [STAMP_W-1:0] stamp;
  } slip_word_t;

  typedef struct packed {
    logic               watched;
    logic [STAMP_W-1:0] stamp;
  } context_word_t;

  localparam int unsigned CONTEXT_DEPTH = 64;
  localparam int unsigned SINCE_W = 6;
  localparam logic [SINCE_W-1:0] SINCE_MAX = '1;
  localparam int unsigned SLIP_COUNT_W = $clog2(SLIP_DEPTH + 1);
  localparam int unsigned CONTEXT_COUNT_W = $clog2(CONTEXT_DEPTH + 1);
  localparam int unsigned RESULT_COUNT_W = $clog2(RESULT_DEPTH + 1);

  slip_word_t [SLIP_DEPTH-1:0] slip_q;
  logic [SLIP_COUNT_W-1:0] slip_count_q;
  logic [SLIP_COUNT_W-1:0] slip_kept;
  logic slip_store;
  slip_word_t slip_in;
  slip_word_t slip_head;

  assign slip_store = u_dut.u_slip_fifo.push && !u_dut.u_slip_fifo.pass;
  assign slip_kept = slip_count_q - SLIP_COUNT_W'(u_dut.u_slip_fifo.pop);
  assign slip_in = '{watched: u_dut.slip_in.tag == watch_tag, stamp: u_dut.slip_in.stamp};
  assign slip_head = '{watched: u_dut.slip_head.tag == watch_tag, stamp: u_dut.slip_head.stamp};

  always_ff @(posedge clk) begin
    if (!rst_n) slip_count_q <= '0;
    else slip_count_q <= slip_kept + SLIP_COUNT_W'(slip_store);
    for (int entry = 0; entry < SLIP_DEPTH; entry++) begin
      if (slip_store && SLIP_COUNT_W'(entry) == slip_kept) slip_q[entry] <= slip_in;
      else if (u_dut.u_slip_fifo.pop && entry + 1 < SLIP_DEPTH) slip_q[entry] <= slip_q[entry+1];
    end
  end

  a_slip_queue :
  assume property (@(posedge clk) !checking || (u_dut.slip_head_valid == (slip_count_q != '0)
      && u_dut.slip_count == slip_count_q && (slip_count_q == '0 || (slip_head == slip_q[0]
      && (u_dut.slip_head.vrf == watch_vrf) == slip_q[0].watched))));

  f_slip_use :
  assert property (@(posedge clk) !checking
      || ((!u_dut.u_slip_fifo.pop || slip_count_q != '0)
      && (!slip_store || slip_count_q < SLIP_COUNT_W'(SLIP_DEPTH))
      && (!u_dut.u_slip_fifo.pass || (u_dut.u_slip_fifo.push && !u_dut.u_slip_fifo.pop
      && slip_count_q == '0))));

  context_word_t [CONTEXT_DEPTH-1:0] context_q;
  logic [CONTEXT_DEPTH-1:0][SINCE_W-1:0] context_since_q;
  logic [CONTEXT_COUNT_W-1:0] context_count_q;
  logic [CONTEXT_COUNT_W-1:0] context_kept;
  context_word_t context_in;
  context_word_t context_head;
  logic [EPOCH_W-1:0] watch_context_epoch_q;

  assign context_kept = context_count_q - CONTEXT_COUNT_W'(res_in.valid);
  assign context_in   = '{watched: u_dut.ctx_in.tag == watch_tag, stamp: u_dut.ctx_in.stamp};
  assign context_head = '{watched: u_dut.ctx_head.tag == watch_tag, stamp: u_dut.ctx_head.stamp};

  always_ff @(posedge clk) begin
    if (!rst_n) context_count_q <= '0;
    else context_count_q <= context_kept + CONTEXT_COUNT_W'(u_dut.ctx_push);
    for (int entry = 0; entry < CONTEXT_DEPTH; entry++) begin
      if (u_dut.ctx_push && CONTEXT_COUNT_W'(entry) == context_kept) context_q[entry] <= context_in;
      else if (res_in.valid && entry + 1 < CONTEXT_DEPTH) context_q[entry] <= context_q[entry+1];
    end
    if (u_dut.ctx_push && context_in.watched) watch_context_epoch_q <= u_dut.ctx_in.epoch;
  end

  // Pipeline: every key slot comes back as a result at stage ST_RESULT. The
  // context reference queue below counts each key's cycles since its slot,
  // and f_context_push ties its entries to the key slots.
  assign res_in.valid = context_count_q != '0 && context_since_q[0] == SINCE_W'(ST_RESULT);
  assign res_in.res   = pipe_result;

  a_context_queue :
  assume property (@(posedge clk) !checking
      || (u_dut.ctx_head_valid == (context_count_q != '0) && u_dut.ctx_count == context_count_q
      && (context_count_q == '0 || (context_head == context_q[0]
      && (!context_q[0].watched || u_dut.ctx_head.epoch == watch_context_epoch_q)))));

  f_context_use :
  assert property (@(posedge clk) !checking || ((!res_in.valid || context_count_q != '0)
      && (!u_dut.ctx_push || context_count_q < CONTEXT_COUNT_W'(CONTEXT_DEPTH))));

  logic [RESULT_DEPTH-1:0] result_q;
  logic [RESULT_COUNT_W-1:0] result_count_q;
  logic [RESULT_COUNT_W-1:0] result_kept;
  logic result_in;
  logic [EPOCH_W-1:0] watch_result_epoch_q;

  assign result_kept = result_count_q - RESULT_COUNT_W'(u_dut.load);
  assign result_in   = u_dut.result_in.tag == watch_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) result_count_q <= '0;
    else result_count_q <= result_kept + RESULT_COUNT_W'(res_in.valid);
    for (int entry = 0; entry < RESULT_DEPTH; entry++) begin
      if (res_in.valid && RESULT_COUNT_W'(entry) == result_kept) result_q[entry] <= result_in;
      else if (u_dut.load && entry + 1 < RESULT_DEPTH) result_q[entry] <= result_q[entry+1];
    end
    if (res_in.valid && result_in) watch_result_epoch_q <= u_dut.result_in.epoch;
  end

  a_result_queue :
  assume property (@(posedge clk) !checking
      || (u_dut.result_head_valid == (result_count_q != '0)
      && u_dut.result_count == result_count_q
      && (result_count_q == '0 || ((u_dut.result_head.tag == watch_tag) == result_q[0]
      && (!result_q[0] || u_dut.result_head.epoch == watch_result_epoch_q)))));

  f_result_use :
  assert property (@(posedge clk) !checking || ((!u_dut.load || result_count_q != '0)
      && (!res_in.valid || result_count_q < RESULT_COUNT_W'(RESULT_DEPTH))));

  // Watched key
  logic accept;
  logic take;
  logic slot_key;
  logic slot_watched;
  logic pick_now;
  watch_e watch_q;
  logic taken_q;
  logic [TRACK_W-1:0] age_q;
  logic [TRACK_W-1:0] waiting_q;
  logic [TRACK_W-1:0] outstanding_q;
  logic [TRACK_W-1:0] ahead_issue_q;
  logic [TRACK_W-1:0] ahead_take_q;
  logic [EPOCH_W-1:0] issue_epoch_q;
  logic result_open;
  logic result_watched;

  assign accept = key_valid && key_ready;
  assign take = res_valid && res_ready;
  assign slot_key = slot.slot.kind == SLOT_KEY;
  assign slot_watched = slot_key && slot.slot.vrf == watch_vrf;
  assign pick_now = pick && watch_q == WATCH_IDLE;
  assign result_open = watch_q != WATCH_IDLE && !taken_q;
  assign result_watched = res_valid && res_data.tag == watch_tag;

  a_watch_unique :
  assume property (@(posedge clk) !accept || (pick_now ?
      key_tag == watch_tag && key_vrf == watch_vrf : key_tag != watch_tag && key_vrf != watch_vrf));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_q <= WATCH_IDLE;
      taken_q <= 1'b0;
      age_q <= '0;
      waiting_q <= '0;
      outstanding_q <= '0;
      ahead_issue_q <= '0;
      ahead_take_q <= '0;
    end else begin
      waiting_q <= waiting_q + TRACK_W'(accept) - TRACK_W'(slot_key);
      outstanding_q <= outstanding_q + TRACK_W'(accept) - TRACK_W'(take);
      if (watch_q != WATCH_IDLE && age_q != TRACK_W'(AGE_MAX)) age_q <= age_q + 1'b1;
      if (slot_key && ahead_issue_q != '0) ahead_issue_q <= ahead_issue_q - 1'b1;
      if (take && ahead_take_q != '0) ahead_take_q <= ahead_take_q - 1'b1;

      if (accept && pick_now) begin
        watch_q <= WATCH_WAITING;
        age_q <= TRACK_W'(1);
        ahead_issue_q <= waiting_q - TRACK_W'(slot_key);
        ahead_take_q <= outstanding_q - TRACK_W'(take);
      end
      if (watch_q == WATCH_WAITING && slot_watched) watch_q <= WATCH_ISSUED;
      if (result_open && result_watched && res_ready) taken_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (watch_q == WATCH_WAITING && slot_watched) issue_epoch_q <= wave.epoch;
  end

  // Issue order, slack and credits
  f_key_slack :
  assert property (@(posedge clk) !checking || watch_q != WATCH_WAITING
      || age_q <= TRACK_W'(SLACK_B + 1));

  f_key_order :
  assert property (@(posedge clk) !checking || !slot_key
      || slot_watched == (watch_q == WATCH_WAITING && ahead_issue_q == '0));

  f_key_exists :
  assert property (@(posedge clk) !checking || !slot_key || waiting_q != '0);

  f_no_idle_while_waiting :
  assert property (@(posedge clk) !checking || slot.slot.kind != SLOT_IDLE || waiting_q == '0);

  f_credit :
  assert property (@(posedge clk) !checking
      || (outstanding_q <= TRACK_W'(RESULT_DEPTH)
      && (!key_ready || outstanding_q < TRACK_W'(RESULT_DEPTH))));

  // Result order and release
  f_result_order :
  assert property (@(posedge clk) !checking || !res_valid
      || result_watched == (result_open && ahead_take_q == '0));

  f_release_early :
  assert property (@(posedge clk) !checking || !result_watched || age_q >= TRACK_W'(LATENCY_L));

  f_release_due :
  assert property (@(posedge clk) !checking || res_valid || !result_open
      || ahead_take_q != '0 || age_q < TRACK_W'(LATENCY_L));

  f_result_epoch :
  assert property (@(posedge clk) !checking || !result_watched
      || (watch_q == WATCH_ISSUED && res_data.epoch == issue_epoch_q));

  logic hold_q;
  result_t held_q;

  always_ff @(posedge clk) begin
    hold_q <= rst_n && res_valid && !res_ready;
    held_q <= res_data;
  end

  f_result_stable :
  assert property (@(posedge clk) !checking || !hold_q || (res_valid && res_data == held_q));

  // Wave slots and epochs
  logic past_more_q;
  logic past_slot_q;
  logic past_ready_q;
  logic [WAVE_CNT_W-1:0] past_size_q;
  logic [WAVE_CNT_W-1:0] wave_size_q;
  logic [WAVE_CNT_W-2:0] past_index_q;
  logic [EPOCH_W-1:0] past_epoch_q;
  logic [ST_LAST_READ:0] last_line_q;
  logic [WAVE_CNT_W-1:0] wave_length;
  logic wave_first;

  assign wave_first  = wave.slot && !past_more_q;
  assign wave_length = wave_first ? past_size_q : wave_size_q;

  always_ff @(posedge clk) begin
    past_more_q  <= rst_n && wave.slot && !wave.last;
    past_slot_q  <= rst_n && wave.slot;
    past_ready_q <= wave_ready;
    past_size_q  <= wave_size;
    past_index_q <= wave.index;
    past_epoch_q <= wave.epoch;
    if (wave_first) wave_size_q <= past_size_q;
    if (!rst_n) last_line_q <= '0;
    else last_line_q <= {last_line_q[ST_LAST_READ-1:0], wave.slot && wave.last};
  end

  f_wave_kind :
  assert property (@(posedge clk) !checking || wave.slot == (slot.slot.kind == SLOT_WAVE));

  f_wave_start :
  assert property (@(posedge clk) !checking || !wave_first
      || (past_ready_q && !past_slot_q && wave.index == '0));

  f_wave_contiguous :
  assert property (@(posedge clk) !checking || !past_more_q
      || (wave.slot && wave.index == past_index_q + 1'b1));

  f_wave_length :
  assert property (@(posedge clk) !checking || !wave.slot
      || wave.last == (WAVE_CNT_W'(wave.index) == wave_length - 1'b1));

  f_last_in_wave :
  assert property (@(posedge clk) !checking || !wave.last || wave.slot);

  f_epoch_reset :
  assert property (@(posedge clk) !first_check || wave.epoch == '0);

  f_epoch_step :
  assert property (@(posedge clk) !checking || first_check
      || wave.epoch == ((wave.slot && wave.last) ? past_epoch_q + 1'b1 : past_epoch_q));

  f_retire :
  assert property (@(posedge clk) !checking || wave.retire == last_line_q[ST_LAST_READ]);

  // Inductive invariants of the issue side
  logic [STAMP_W-1:0] remaining;
  logic [SLIP_DEPTH-1:0][STAMP_W-1:0] slip_age;
  logic [SLIP_DEPTH-1:0] slip_watched;

  assign remaining = (u_dut.wave_slot_q && !u_dut.wave_last_q) ?
      STAMP_W'(u_dut.wave_end_q - u_dut.wave_index_q) : '0;

  for (genvar entry = 0; entry < SLIP_DEPTH; entry++) begin : g_slip
    assign slip_age[entry] = u_dut.stamp_now - slip_q[entry].stamp;
    assign slip_watched[entry] = watch_q == WATCH_WAITING && !slot_watched
        && ahead_issue_q == TRACK_W'(entry) + TRACK_W'(slot_key);

    f_inv_slip_age :
    assert property (@(posedge clk) !checking || SLIP_COUNT_W'(entry) >= slip_count_q
        || (slip_age[entry] != '0 && slip_age[entry] <= STAMP_W'(SLACK_B)));

    f_inv_slip_mark :
    assert property (@(posedge clk) !checking || SLIP_COUNT_W'(entry) >= slip_count_q
        || slip_q[entry].watched == slip_watched[entry]);

    if (entry + 1 < SLIP_DEPTH) begin : g_next
      f_inv_slip_order :
      assert property (@(posedge clk) !checking || SLIP_COUNT_W'(entry + 1) >= slip_count_q
          || slip_age[entry] > slip_age[entry+1]);
    end
  end

  f_inv_slip_head :
  assert property (@(posedge clk) !checking || slip_count_q == '0
      || slip_age[0] + remaining <= STAMP_W'(SLACK_B));

  f_inv_waiting :
  assert property (@(posedge clk) !checking
      || waiting_q == TRACK_W'(slip_count_q) + TRACK_W'(slot_key));

  f_inv_watched :
  assert property (@(posedge clk) !checking || watch_q != WATCH_WAITING || (slot_watched ?
      ahead_issue_q == '0 : (ahead_issue_q >= TRACK_W'(slot_key)
      && ahead_issue_q - TRACK_W'(slot_key) < TRACK_W'(slip_count_q)
      && age_q == TRACK_W'(slip_age[ahead_issue_q-TRACK_W'(slot_key)]))));

  f_inv_wave :
  assert property (@(posedge clk) !checking || (u_dut.wave_last_q
      == (u_dut.wave_slot_q && u_dut.wave_index_q == u_dut.wave_end_q)
      && (!u_dut.wave_slot_q || (u_dut.wave_index_q <= u_dut.wave_end_q
      && WAVE_CNT_W'(u_dut.wave_end_q) + 1'b1 == wave_length))));

  f_inv_retire :
  assert property (@(posedge clk) !checking || last_line_q == u_dut.retire_line);

  f_inv_reset :
  assert property (@(posedge clk) !(checking && first));

  f_inv_watch_state :
  assert property (@(posedge clk) !checking || watch_q != 2'd3);

  // Inductive invariants of the release side. The harness follows how long
  // each key has been in the context FIFO and how old each waiting result is.
  localparam logic [TRACK_W-1:0] RIPE = TRACK_W'(LATENCY_L - 1);
  localparam int unsigned DUE_LEN = LATENCY_L - 2 - ST_RESULT - 1;
  localparam int unsigned DUE_INDEX_W = $clog2(DUE_LEN);

  logic [RESULT_DEPTH-1:0][TRACK_W-1:0] result_age_q;
  logic [TRACK_W-1:0] output_age_q;
  logic [SINCE_W-1:0] watch_since_q;
  logic past_init_q;
  logic [TRACK_W-1:0] arrival_age;

  assign arrival_age = TRACK_W'(u_dut.stamp_now - context_q[0].stamp);

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < CONTEXT_DEPTH; entry++) begin
      if (u_dut.ctx_push && CONTEXT_COUNT_W'(entry) == context_kept) begin
        context_since_q[entry] <= '0;
      end else if (res_in.valid && entry + 1 < CONTEXT_DEPTH) begin
        context_since_q[entry] <= context_since_q[entry+1] + SINCE_W'(context_since_q[entry+1] != SINCE_MAX);
      end else begin
        context_since_q[entry] <= context_since_q[entry] + SINCE_W'(context_since_q[entry] != SINCE_MAX);
      end
    end
    for (int entry = 0; entry < RESULT_DEPTH; entry++) begin
      if (res_in.valid && RESULT_COUNT_W'(entry) == result_kept) begin
        result_age_q[entry] <= arrival_age + 1'b1;
      end else if (u_dut.load && entry + 1 < RESULT_DEPTH) begin
        result_age_q[entry] <= result_age_q[entry+1] + TRACK_W'(result_age_q[entry+1] != TRACK_W'(AGE_MAX));
      end else begin
        result_age_q[entry] <= result_age_q[entry] + TRACK_W'(result_age_q[entry] != TRACK_W'(AGE_MAX));
      end
    end
    if (u_dut.load)
      output_age_q <= result_age_q[0] + TRACK_W'(result_age_q[0] != TRACK_W'(AGE_MAX));
    else if (output_age_q != TRACK_W'(AGE_MAX)) output_age_q <= output_age_q + 1'b1;
    if (watch_q == WATCH_WAITING && slot_watched) watch_since_q <= SINCE_W'(1);
    else if (watch_since_q != SINCE_MAX) watch_since_q <= watch_since_q + 1'b1;
    past_init_q <= init_done && rst_n;
  end

  logic watch_in_context;
  logic watch_arrived;
  logic watch_out;
  logic [TRACK_W-1:0] watch_position;
  logic [SINCE_W-1:0] watch_since;

  assign watch_in_context = (watch_q == WATCH_WAITING && slot_watched)
      || (watch_q == WATCH_ISSUED && watch_since_q <= SINCE_W'(ST_RESULT));
  assign watch_arrived = watch_q == WATCH_ISSUED && watch_since_q > SINCE_W'(ST_RESULT) && !taken_q;
  assign watch_out = res_valid && res_data.tag == watch_tag;
  assign watch_position = ahead_take_q - TRACK_W'(res_valid);
  assign watch_since = slot_watched ? '0 : watch_since_q;

  // Credits
  f_release_inv_outstanding :
  assert property (@(posedge clk) !checking || (10'(outstanding_q) == 10'(slip_count_q)
      + 10'(context_count_q) + 10'(result_count_q) + 10'(res_valid)
      && outstanding_q <= TRACK_W'(RESULT_DEPTH) && TRACK_W'(u_dut.outstanding) == outstanding_q
      && key_ready == (past_init_q && outstanding_q < TRACK_W'(RESULT_DEPTH))));

  logic past_push_q;
  logic [CONTEXT_COUNT_W-1:0] watch_index_q;

  always_ff @(posedge clk) begin
    past_push_q <= rst_n && u_dut.ctx_push;
    if (u_dut.ctx_push && context_in.watched) watch_index_q <= context_kept;
    else if (res_in.valid) watch_index_q <= watch_index_q - 1'b1;
  end

  f_context_push :
  assert property (@(posedge clk) !checking || slot_key == past_push_q);

  // The level bound follows from each entry's own age, because the solver
  // handles a counting argument over the whole queue badly.
  f_context_inv_level :
  assert property (@(posedge clk) !checking || context_count_q <= CONTEXT_COUNT_W'(ST_RESULT + 1));

  f_context_inv_slot :
  assert property (@(posedge clk) !checking || !slot_key || (context_count_q != '0
      && context_since_q[CONTEXT_COUNT_W'(context_count_q-1'b1)] == '0));

  for (genvar entry = 0; entry < CONTEXT_DEPTH; entry++) begin : g_context
    logic [STAMP_W-1:0] age;
    logic [SINCE_W-1:0] since;

    assign age   = u_dut.stamp_now - context_q[entry].stamp;
    assign since = context_since_q[entry];

    f_context_inv_entry :
    assert property (@(posedge clk) !checking || CONTEXT_COUNT_W'(entry) >= context_count_q
        || (since <= SINCE_W'(ST_RESULT)
        && (since != '0 || (slot_key && CONTEXT_COUNT_W'(entry + 1) == context_count_q))
        && 7'(since) + 7'(entry) + 7'(1) >= 7'(context_count_q)
        && age > STAMP_W'(since) && age <= STAMP_W'(since) + STAMP_W'(SLACK_B + 1)));

    f_context_mark_entry :
    assert property (@(posedge clk) !checking || CONTEXT_COUNT_W'(entry) >= context_count_q
        || (context_q[entry].watched == (watch_in_context && since == watch_since)
        && (!context_q[entry].watched || TRACK_W'(age) == age_q)));

    f_release_inv_ahead_context :
    assert property (@(posedge clk) !checking || CONTEXT_COUNT_W'(entry) >= context_count_q
        || !context_q[entry].watched || ahead_take_q == TRACK_W'(entry)
        + TRACK_W'(result_count_q) + TRACK_W'(res_valid));

    if (entry + 1 < CONTEXT_DEPTH) begin : g_next
      f_context_inv_order :
      assert property (@(posedge clk) !checking || CONTEXT_COUNT_W'(entry + 1) >= context_count_q
          || (context_since_q[entry] > context_since_q[entry+1]
          && age > u_dut.stamp_now - context_q[entry+1].stamp));
    end
  end

  f_context_inv_slip :
  assert property (@(posedge clk) !checking || context_count_q == '0 || slip_count_q == '0
      || u_dut.stamp_now - context_q[CONTEXT_COUNT_W'(context_count_q-1'b1)].stamp > slip_age[0]);

  f_release_inv_context_result :
  assert property (@(posedge clk) !checking || context_count_q == '0 || result_count_q == '0
      || TRACK_W'(u_dut.stamp_now - context_q[0].stamp)
      < result_age_q[RESULT_COUNT_W'(result_count_q-1'b1)]);

  f_release_inv_ripe :
  assert property (@(posedge clk) !checking || TRACK_W'(u_dut.ripe) <= TRACK_W'(result_count_q));

  // Every due bit belongs to a waiting result that ripens then
  for (genvar position = 0; position < DUE_LEN; position++) begin : g_due
    logic found;

    always_comb begin
      found = 1'b0;
      for (int entry = 0; entry < RESULT_DEPTH; entry++) begin
        if (RESULT_COUNT_W'(entry) < result_count_q && result_age_q[entry] == RIPE - 1'b1
            - TRACK_W'(position))
          found = 1'b1;
      end
    end

    f_release_inv_due :
    assert property (@(posedge clk) !checking || !u_dut.due[position] || found);
  end

  for (genvar entry = 0; entry < RESULT_DEPTH; entry++) begin : g_result
    logic [TRACK_W-1:0] age;

    assign age = result_age_q[entry];

    f_release_inv_result :
    assert property (@(posedge clk) !checking || RESULT_COUNT_W'(entry) >= result_count_q
        || ((RESULT_COUNT_W'(entry) < RESULT_COUNT_W'(u_dut.ripe)) == (age > RIPE - 1'b1)
        && (age > RIPE - 1'b1 || (age > TRACK_W'(ST_RESULT + 1)
        && u_dut.due[DUE_INDEX_W'(RIPE-1'b1-age)]))
        && result_q[entry] == (watch_arrived && !watch_out && watch_position == TRACK_W'(entry))
        && (!result_q[entry] || age == age_q)));

    if (entry + 1 < RESULT_DEPTH) begin : g_next
      f_release_inv_result_order :
      assert property (@(posedge clk) !checking || RESULT_COUNT_W'(entry + 1) >= result_count_q
          || result_age_q[entry] > result_age_q[entry+1]
          || result_age_q[entry] == TRACK_W'(AGE_MAX));
    end
  end

  f_release_inv_output :
  assert property (@(posedge clk) !checking || !res_valid || (output_age_q > RIPE
      && (result_count_q == '0 || output_age_q > result_age_q[0]
      || output_age_q == TRACK_W'(AGE_MAX))
      && (!watch_out || (output_age_q == age_q && res_data.epoch == issue_epoch_q))));

  f_release_inv_head_waits :
  assert property (@(posedge clk) !checking || result_count_q == '0
      || result_age_q[0] <= RIPE || res_valid);

  f_release_inv_ahead :
  assert property (@(posedge clk) !checking || watch_q != WATCH_WAITING || slot_watched
      || ahead_take_q == ahead_issue_q + TRACK_W'(context_count_q) - TRACK_W'(slot_key)
      + TRACK_W'(result_count_q) + TRACK_W'(res_valid));

  f_release_inv_output_watched :
  assert property (@(posedge clk) !checking || !watch_out || taken_q || ahead_take_q == '0);

  f_context_mark_watched :
  assert property (@(posedge clk) !checking || !watch_in_context
      || (watch_index_q < context_count_q && context_q[watch_index_q].watched
      && context_since_q[watch_index_q] == watch_since));

  f_release_inv_arrived :
  assert property (@(posedge clk) !checking || !watch_arrived || watch_out
      || watch_position < TRACK_W'(result_count_q));

  f_context_mark_epoch :
  assert property (@(posedge clk) !checking || !watch_in_context
      || watch_context_epoch_q == (slot_watched ? wave.epoch : issue_epoch_q));

  f_release_inv_epoch :
  assert property (@(posedge clk) !checking || !watch_arrived
      || watch_result_epoch_q == issue_epoch_q);

  f_release_inv_taken :
  assert property (@(posedge clk) !checking || !taken_q
      || (watch_q == WATCH_ISSUED && watch_since_q > SINCE_W'(ST_RESULT) && !watch_out));

endmodule
