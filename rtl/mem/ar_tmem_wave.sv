// Commit wave buffer of a lane. The group is loaded once the barrier has passed, and each
// issued slot k books its write for cycle t_k + S(k). Writes are sorted by stage, so those due
// times rise with k and the buffer is delivered strictly in order from one pointer.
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

  targets_t                  targets_q     [ENTRIES];
  logic     [    ADDR_W-1:0] addr_q        [ENTRIES];
  logic     [   STAGE_W-1:0] stage_q       [ENTRIES];
  logic     [CODE_MAX_W-1:0] code_q        [ENTRIES];
  logic     [    TIME_W-1:0] due_q         [ENTRIES];

  logic     [   ENTRIES-1:0] live_q;
  logic     [   ENTRIES-1:0] issued_q;
  logic     [WAVE_CNT_W-1:0] count_q;
  logic     [     PTR_W-1:0] issue_ptr_q;
  logic     [     PTR_W-1:0] deliver_ptr_q;
  logic     [   STAGE_W-1:0] last_stage_q;
  logic     [    TIME_W-1:0] now_q;
  logic                      loading_q;
  logic                      ready_q;

  logic     [     PTR_W-1:0] load_ptr;
  logic     [   STAGE_W-1:0] entry_stage;
  logic                      due_now;
  logic                      due_at_issue;
  logic                      fire;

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

  // A stage-0 write lands in its issue cycle, any other one at its booked time
  assign due_now = live_q[deliver_ptr_q] && issued_q[deliver_ptr_q]
      && due_q[deliver_ptr_q] == now_q;
  assign due_at_issue = wave.slot && live_q[deliver_ptr_q] && issue_ptr_q == deliver_ptr_q
      && stage_q[deliver_ptr_q] == '0;
  assign fire = due_now || due_at_issue;

  assign deliver = fire ? targets_q[deliver_ptr_q] : '0;
  assign deliver_addr = addr_q[deliver_ptr_q];
  assign deliver_code = code_q[deliver_ptr_q];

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
