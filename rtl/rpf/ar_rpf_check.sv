// Reverse-path check of one lane
//
// The second LPM walk hands over the leaf of the source address at
// ST_RPF_MAP, where a path leaf of a key with the check on reads its RPF map
// entry. A strict check whose entry is usable also reads the entry's port set
// at ST_RPF_SET. The verdict is registered when the set data returns and
// waits in a delay line for the result format at ST_RPF_VERDICT.
module ar_rpf_check
  import ar_pkg::*;
(
    input logic clk,
    input logic rst_n,

           ar_kb_if.use_kb kb,
           ar_src_if.rpf   walk,
           ar_rd_if.req    map_rd,
           ar_rd_if.req    set_rd,
           ar_rpf_if.check rpf,
    output logic           rpf_checked,
    output logic           rpf_failed
);

  localparam int unsigned MAP_DATA = ST_RPF_MAP + RAM_RD_LAT;
  localparam int unsigned SET_DATA = ST_RPF_SET + RAM_RD_LAT;
  localparam int unsigned VERDICT = SET_DATA + 1;

  if (ST_RPF_MAP <= ST_LPM_RES || ST_RPF_SET != MAP_DATA + 1 || VERDICT > ST_RPF_VERDICT)
  begin : g_stage_check
    $error("reverse-path stage offsets do not match the check pipeline");
  end

  typedef struct packed {
    logic               en;
    rpf_mode_e          mode;
    logic               allow_default;
    rpf_action_e        action;
    logic [QUEUE_W-1:0] cpu_queue;
    logic [PORT_W-1:0]  port;
  } setting_t;

  typedef struct packed {
    logic                       valid;
    logic                       map_read;
    logic                       error;
    logic                       usable;
    logic                       set_read;
    logic [RPF_SET_INDEX_W-1:0] set;
  } check_t;

  typedef struct packed {
    logic               valid;
    rpf_verdict_e       verdict;
    rpf_action_e        action;
    logic [QUEUE_W-1:0] cpu_queue;
  } verdict_t;

  setting_t setting_q   [ ST_KB_KEYS+1:SET_DATA];
  check_t   check_q     [ ST_RPF_MAP+1:SET_DATA];
  check_t   map_step;
  check_t   set_step;
  rpf_map_t map_entry;
  logic     port_listed;

  verdict_t verdict_d;
  verdict_t verdict_q   [VERDICT:ST_RPF_VERDICT];

  // Settings of the key, from the key builder to the set data
  always_ff @(posedge clk) begin
    setting_q[ST_KB_KEYS+1] <= '{
        en: kb.keys.rpf_en,
        mode: kb.keys.rpf_mode,
        allow_default: kb.keys.rpf_allow_default,
        action: kb.keys.rpf_action,
        cpu_queue: kb.keys.rpf_queue,
        port: kb.keys.rpf_port
    };
    for (int stage = ST_KB_KEYS + 2; stage <= SET_DATA; stage++) begin
      setting_q[stage] <= setting_q[stage-1];
    end
  end

  // Map read
  always_comb begin
    map_step = '0;
    map_step.valid = walk.lpm.valid;
    map_step.map_read = walk.lpm.valid && setting_q[ST_RPF_MAP].en &&
        walk.lpm.res.kind == LEAF_PATH;
    map_step.error = walk.lpm.dbe;
  end

  assign map_rd.en   = map_step.map_read;
  assign map_rd.addr = RPF_MAP_LOG2'(walk.lpm.res.value);

  // Map entry and set read. An entry read with an error is never used.
  assign map_entry   = rpf_map_t'(map_rd.data);

  always_comb begin
    set_step = check_q[MAP_DATA];
    if (check_q[MAP_DATA].map_read) begin
      set_step.error = check_q[MAP_DATA].error || map_rd.dbe;
      set_step.usable = !map_rd.dbe && map_entry.valid &&
          (!map_entry.default_route || setting_q[MAP_DATA].allow_default);
    end
    set_step.set_read = set_step.usable && setting_q[MAP_DATA].mode == RPF_STRICT;
    set_step.set      = map_entry.set;
  end

  assign set_rd.en   = check_q[ST_RPF_SET].set_read;
  assign set_rd.addr = check_q[ST_RPF_SET].set;

  always_ff @(posedge clk) begin
    check_q[ST_RPF_MAP+1] <= map_step;
    for (int stage = ST_RPF_MAP + 2; stage <= SET_DATA; stage++) begin
      check_q[stage] <= (stage == MAP_DATA + 1) ? set_step : check_q[stage-1];
    end
    if (!rst_n) begin
      for (int stage = ST_RPF_MAP + 1; stage <= SET_DATA; stage++) begin
        check_q[stage].valid    <= 1'b0;
        check_q[stage].map_read <= 1'b0;
        check_q[stage].set_read <= 1'b0;
      end
    end
  end

  // Verdict
  assign port_listed = set_rd.data[setting_q[SET_DATA].port];

  always_comb begin
    verdict_d.valid = check_q[SET_DATA].valid;
    verdict_d.action = setting_q[SET_DATA].action;
    verdict_d.cpu_queue = setting_q[SET_DATA].cpu_queue;
    if (!setting_q[SET_DATA].en) verdict_d.verdict = VERDICT_NONE;
    else if (check_q[SET_DATA].error || (check_q[SET_DATA].set_read && set_rd.dbe))
      verdict_d.verdict = VERDICT_ERROR;
    else if (!check_q[SET_DATA].usable) verdict_d.verdict = VERDICT_FAIL;
    else if (check_q[SET_DATA].set_read && !port_listed) verdict_d.verdict = VERDICT_FAIL;
    else verdict_d.verdict = VERDICT_PASS;
  end

  always_ff @(posedge clk) begin
    verdict_q[VERDICT] <= verdict_d;
    for (int stage = VERDICT + 1; stage <= ST_RPF_VERDICT; stage++) begin
      verdict_q[stage] <= verdict_q[stage-1];
    end
    if (!rst_n) begin
      for (int stage = VERDICT; stage <= ST_RPF_VERDICT; stage++) verdict_q[stage].valid <= 1'b0;
    end
  end

  assign rpf_checked = verdict_q[VERDICT].valid && verdict_q[VERDICT].verdict != VERDICT_NONE;
  assign rpf_failed = verdict_q[VERDICT].valid && verdict_q[VERDICT].verdict == VERDICT_FAIL;

  assign rpf.valid = verdict_q[ST_RPF_VERDICT].valid;
  assign rpf.verdict = verdict_q[ST_RPF_VERDICT].verdict;
  assign rpf.action = verdict_q[ST_RPF_VERDICT].action;
  assign rpf.cpu_queue = verdict_q[ST_RPF_VERDICT].cpu_queue;

  // Corrected-error flags
  logic unused_flags;
  assign unused_flags = ^{map_rd.sbe, set_rd.sbe};

endmodule
