// We keep the completion records of commits in flight and of commits waiting
// to be read in one ring. A record is written when its commit has been parsed,
// becomes visible to the registers once both lanes have retired its wave, and
// leaves on a pop. Retires come in commit order in each lane, so a count per
// lane is enough.
module ar_completion
  import ar_pkg::*;
  import ar_upd_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             commit_done,
    input  logic                             commit_aborted,
    input  logic        [  PART_COUNT_W-1:0] commit_writes,
    input  logic        [               3:0] commit_errors,
    input  logic        [               7:0] commit_unsupported,
    input  logic        [               7:0] commit_inserts,
    input  logic        [               7:0] commit_insert_fail,
    input  logic        [               7:0] commit_deletes,
    input  logic                             commit_em_dbe,
    input  logic                             commit_em_alone,
    input  logic        [     NUM_LANES-1:0] retire,
    output logic                             record_free,
    output logic                             landed,
    output logic                             comp_valid,
    output completion_t                      comp,
    output logic        [RECORD_COUNT_W-1:0] comp_count,
    input  logic                             comp_pop
);

  localparam int unsigned PTR_W = $clog2(RECORD_DEPTH);

  completion_t [RECORD_DEPTH-1:0] records;
  logic [RECORD_COUNT_W-1:0] head_q;
  logic [RECORD_COUNT_W-1:0] done_q;
  logic [RECORD_COUNT_W-1:0] tail_q;
  logic [RECORD_COUNT_W-1:0] allocated;
  logic [EPOCH_W-1:0] epoch_q;
  logic [NUM_LANES-1:0][RECORD_COUNT_W-1:0] retired_q;
  logic [NUM_LANES-1:0] lane_retired;
  logic complete;
  logic pop;
  completion_t record_new;

  assign allocated = tail_q - head_q;
  assign record_free = allocated < RECORD_COUNT_W'(RECORD_DEPTH);
  assign comp_count = done_q - head_q;
  assign comp_valid = comp_count != '0;
  assign comp = records[head_q[PTR_W-1:0]];
  assign pop = comp_pop && comp_valid;

  // Retired in both lanes
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assign lane_retired[lane] = retired_q[lane] != '0;
  end

  // A record is held back in a pop cycle so that every push raises comp_count
  assign complete = &lane_retired && !comp_pop;
  assign landed   = complete;

  // New record
  always_comb begin
    record_new = '0;
    record_new.epoch = epoch_q + 1'b1;
    record_new.error_count = commit_errors;
    record_new.status = commit_aborted ? CMP_ABORTED : CMP_OK;
    record_new.writes = commit_writes;
    record_new.unsupported = commit_unsupported;
    record_new.insert_ok = commit_inserts;
    record_new.insert_fail = commit_insert_fail;
    record_new.delete_ok = commit_deletes;
    record_new.em_dbe = commit_em_dbe;
    record_new.em_repair_alone = commit_em_alone;
  end

  always_ff @(posedge clk) begin
    if (commit_done) records[tail_q[PTR_W-1:0]] <= record_new;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      done_q <= '0;
      tail_q <= '0;
      epoch_q <= '0;
      retired_q <= '0;
    end else begin
      if (commit_done) begin
        tail_q  <= tail_q + 1'b1;
        epoch_q <= epoch_q + 1'b1;
      end
      if (complete) done_q <= done_q + 1'b1;
      if (pop) head_q <= head_q + 1'b1;
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        retired_q[lane] <= retired_q[lane] + RECORD_COUNT_W'(retire[lane]) -
            RECORD_COUNT_W'(complete);
      end
    end
  end

endmodule
