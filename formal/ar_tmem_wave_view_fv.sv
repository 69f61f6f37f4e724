// Packed copies of the wave buffer arrays for the proof harness
module ar_tmem_wave_view_fv
  import ar_pkg::*;
  import ar_tmem_pkg::*;
(
    input targets_t               targets_q[MAX_WAVE],
    input logic     [STAGE_W-1:0] stage_q  [MAX_WAVE],
    input logic     [  STAGE_W:0] due_q    [MAX_WAVE],
    input logic     [ ADDR_W-1:0] addr_q   [MAX_WAVE]
);

  targets_t [MAX_WAVE-1:0] targets;
  logic [MAX_WAVE-1:0][STAGE_W-1:0] stage;
  logic [MAX_WAVE-1:0][STAGE_W:0] due;
  logic [MAX_WAVE-1:0][ADDR_W-1:0] addr;

  for (genvar index = 0; index < MAX_WAVE; index++) begin : g_entry
    assign targets[index] = targets_q[index];
    assign stage[index]   = stage_q[index];
    assign due[index]     = due_q[index];
    assign addr[index]    = addr_q[index];
  end

endmodule

bind ar_tmem_wave ar_tmem_wave_view_fv u_view (
    .targets_q(targets_q),
    .stage_q  (stage_q),
    .due_q    (due_q),
    .addr_q   (addr_q)
);
