// Commit wave buffer of a lane. The group is loaded once the barrier has passed, and each
// issued slot k books its write for cycle t_k + S(k). Writes are sorted by stage, so those due
// times rise with k and the buffer is delivered strictly in order from one pointer. Delivery is
// decided a cycle ahead into registers, except for stage-0 writes, which wait in those registers
// for their own slot.
module ar_tmem_wave
  import ar_pkg::*;
  import ar_tmem_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           load,
    input  logic                           load_last,
    input  targets_t                       load_targets,
    input  logic          [    ADDR_W-1:0] load_addr,
    input  logic          [   STAGE_W-1:0] load_stage,
    input  logic          [CODE_MAX_W-1:0] load_code,
    output logic                           loading,
    output logic                           idle,
           ar_wave_if.mem                  wave,
    output targets_t                       deliver,
    output logic          [    ADDR_W-1:0] deliver_addr,
    output logic          [CODE_MAX_W-1:0] deliver_code,
    output targets_t                       hold
);

  localparam int unsigned ENTRIES = MAX_WAVE;
  localparam int unsigned PTR_W = $clog2(ENTRIES);
  localparam int unsigned TIME_W = STAGE_W + 1;

  targets_t                  targets_q       [ENTRIES];
  logic     [    ADDR_W-1:0] addr_q          [ENTRIES];
  logic     [   STAGE_W-1:0] stage_q         [ENTRIES];
  logic     [CODE_MAX_W-1:0] code_q          [ENTRIES];
  logic     [    TIME_W-1:0] due_q           [ENTRIES];

  logic     [   ENTRIES-1:0] live_q;
  logic     [   ENTRIES-1:0] issued_q;
  logic     [WAVE_CNT_W-1:0] count_q;
  logic     [     PTR_W-1:0] issue_ptr_q;
  logic     [     PTR_W-1:0] deliver_ptr_q;
  logic     [   STAGE_W-1:0] last_stage_q;
  logic     [    TIME_W-1:0] now_q;
  logic                      loading_q;
  logic                      ready_q;

  logic                      fire_q;
  logic                      early_q;
  targets_t                  head_targets_q;
  logic     [    ADDR_W-1:0] head_addr_q;
  logic     [CODE_MAX_W-1:0] head_code_q;

  logic     [     PTR_W-1:0] load_ptr;
  logic     [   STAGE_W-1:0] entry_stage;
  logic                      early_fire;
  logic                      fire;
  logic     [     PTR_W-1:0] next_ptr;
  logic                      next_issuing;
  logic                      due_next;
  logic                      due_after_issue;
  logic                      early_next;

  // A slot without a write keeps the stage of the one before it, so due times still rise
  assign load_ptr = loading_q ? count_q[PTR_W-1:0] : '0;
  assign entry_stage = (load_targets != '0) ? load_stage : (loading_q ? last_stage_q : '0);

  always_ff @(posedge clk) begin
    if (load) begin
      targets_q[load_ptr] <= load_targets;
      addr_q[load_ptr]    <= load_addr;
      stage_q[load_ptr]   <= entry_stage;
      code_q[load_ptr]    <= load_code;
      last_stage_q        <= entry_stage;
    end
    if (wave.slot) due_q[issue_ptr_q] <= now_q + TIME_W'(stage_q[issue_ptr_q]);
  end

  // The head registers hold the entry at the delivery pointer. A stage-0 write lands in its issue
  // cycle, which only wave.slot tells, so it fires through one gate after early_q.
  assign early_fire = wave.slot && early_q;
  assign fire = fire_q || early_fire;

  assign deliver = fire ? head_targets_q : '0;
  assign deliver_addr = head_addr_q;
  assign deliver_code = head_code_q;

  // Next cycle's delivery, from the entry the pointer moves to
  assign next_ptr = fire ? deliver_ptr_q + 1'b1 : deliver_ptr_q;
  assign next_issuing = wave.slot && issue_ptr_q == next_ptr;
  assign due_next = issued_q[next_ptr] && due_q[next_ptr] == now_q + 1'b1;
  assign due_after_issue = next_issuing && stage_q[next_ptr] == STAGE_W'(1);
  assign early_next = !issued_q[next_ptr] && !next_issuing && stage_q[next_ptr] == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fire_q  <= 1'b0;
      early_q <= 1'b0;
    end else begin
      fire_q  <= live_q[next_ptr] && (due_next || due_after_issue);
      early_q <= live_q[next_ptr] && early_next;
    end
  end

  always_ff @(posedge clk) begin
    head_targets_q <= targets_q[next_ptr];
    head_addr_q    <= addr_q[next_ptr];
    head_code_q    <= code_q[next_ptr];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q        <= '0;
      issued_q      <= '0;
      count_q       <= '0;
      issue_ptr_q   <= '0;
      deliver_ptr_q <= '0;
      now_q         <= '0;
      loading_q     <= 1'b0;
      ready_q       <= 1'b0;
    end else begin
      now_q <= now_q + 1'b1;

      if (load) begin
        if (!loading_q) begin
          issued_q      <= '0;
          issue_ptr_q   <= '0;
          deliver_ptr_q <= '0;
        end
        live_q[load_ptr] <= 1'b1;
        count_q          <= WAVE_CNT_W'(load_ptr) + 1'b1;
        loading_q        <= !load_last;
        ready_q          <= load_last;
      end

      if (wave.slot) begin
        issued_q[issue_ptr_q] <= 1'b1;
        issue_ptr_q           <= issue_ptr_q + 1'b1;
        if (wave.last) ready_q <= 1'b0;
      end

      if (fire) begin
        live_q[deliver_ptr_q] <= 1'b0;
        deliver_ptr_q         <= deliver_ptr_q + 1'b1;
      end
    end
  end

  always_comb begin
    hold = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (live_q[entry]) hold |= targets_q[entry];
    end
  end

  // Slots come in order, so the buffer keeps its own issue pointer and the checker holds the
  // lane to that. Retire and epoch are meant for the update engine.
  logic unused_lane_outputs;
  assign unused_lane_outputs = ^{wave.index, wave.retire, wave.epoch};

  assign loading             = loading_q;
  assign idle                = !loading_q && !ready_q && live_q == '0;
  assign wave.ready          = ready_q;
  assign wave.size           = count_q;

endmodule
