// Assertions on the reverse-path check's reads, verdict and statistics
module ar_rpf_check_chk
  import ar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      key_valid,
    input logic                      key_en,
    input rpf_mode_e                 key_mode,
    input logic                      key_allow_default,
    input rpf_action_e               key_action,
    input logic        [QUEUE_W-1:0] key_queue,
    input logic        [ PORT_W-1:0] key_port,

    input logic         walk_valid,
    input leaf_e        walk_kind,
    input logic  [15:0] walk_value,
    input logic         walk_dbe,

    input logic                        map_en,
    input logic     [RPF_MAP_LOG2-1:0] map_addr,
    input rpf_map_t                    map_entry,
    input logic                        map_dbe,

    input logic                    set_en,
    input logic [RPF_SET_LOG2-1:0] set_addr,
    input logic [   RPF_SET_W-1:0] set_data,
    input logic                    set_dbe,

    input logic                       rpf_valid,
    input rpf_verdict_e               rpf_verdict,
    input rpf_action_e                rpf_action,
    input logic         [QUEUE_W-1:0] rpf_queue,
    input logic                       rpf_checked,
    input logic                       rpf_failed
);

  // verilator lint_off TICKCOUNT
  // Deep $past only costs simulation time here, and the checker is never synthesized.

  localparam int unsigned MAP_DATA = ST_RPF_MAP + RAM_RD_LAT;
  localparam int unsigned SET_DATA = ST_RPF_SET + RAM_RD_LAT;
  localparam int unsigned STAT_LEAD = ST_RPF_VERDICT - SET_DATA - 1;

  int unsigned settled;
  logic [MAP_DATA-ST_KB_KEYS:1] allow_line;
  logic [SET_DATA-ST_KB_KEYS:1][PORT_W-1:0] port_line;
  logic [RAM_RD_LAT:1] map_en_line;
  logic [RAM_RD_LAT:1] set_en_line;
  logic entry_usable;
  logic map_failed;
  logic set_failed;
  logic set_listed;

  always_ff @(posedge clk) begin
    if (!rst_n) settled <= '0;
    else if (settled < 255) settled <= settled + 1;
  end

  // Key settings and read enables lined up with the data they apply to
  always_ff @(posedge clk) begin
    allow_line  <= {allow_line[MAP_DATA-ST_KB_KEYS-1:1], key_allow_default};
    port_line   <= {port_line[SET_DATA-ST_KB_KEYS-1:1], key_port};
    map_en_line <= {map_en_line[RAM_RD_LAT-1:1], map_en};
    set_en_line <= {set_en_line[RAM_RD_LAT-1:1], set_en};
  end

  assign entry_usable = !map_dbe && map_entry.valid &&
      (!map_entry.default_route || allow_line[MAP_DATA-ST_KB_KEYS]);
  assign map_failed = map_en_line[RAM_RD_LAT] && map_dbe;
  assign set_failed = set_en_line[RAM_RD_LAT] && set_dbe;
  assign set_listed = set_data[port_line[SET_DATA-ST_KB_KEYS]];

  // Map read: a path leaf of a key with the check on, at the leaf's value
  a_walk_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= ST_RPF_MAP - ST_KB_KEYS |-> walk_valid == $past(
      key_valid, ST_RPF_MAP - ST_KB_KEYS
  ));

  a_map_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= ST_RPF_MAP - ST_KB_KEYS |-> map_en == (walk_valid && walk_kind == LEAF_PATH && $past(
      key_en, ST_RPF_MAP - ST_KB_KEYS
  )));

  a_map_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
    map_en |-> map_addr == RPF_MAP_LOG2'(walk_value));

  // Set read: a strict check whose map entry is usable
  a_set_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= ST_RPF_SET - ST_KB_KEYS |-> set_en == ($past(
      map_en, ST_RPF_SET - ST_RPF_MAP
  ) && $past(
      entry_usable
  ) && $past(
      key_mode, ST_RPF_SET - ST_KB_KEYS
  ) == RPF_STRICT));

  a_set_addr :
  assert property (@(posedge clk) disable iff (!rst_n) set_en |-> set_addr == $past(map_entry.set));

  a_no_read_when_off :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= ST_RPF_SET - ST_KB_KEYS |-> (!map_en || $past(
      key_en, ST_RPF_MAP - ST_KB_KEYS
  )) && (!set_en || $past(
      key_en, ST_RPF_SET - ST_KB_KEYS
  )));

  // Verdict, action and queue of the key
  a_verdict_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= ST_RPF_VERDICT - ST_KB_KEYS |-> rpf_valid == $past(
      key_valid, ST_RPF_VERDICT - ST_KB_KEYS
  ));

  a_verdict_none :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= ST_RPF_VERDICT - ST_KB_KEYS && rpf_valid |->
        (rpf_verdict == VERDICT_NONE) == !$past(
      key_en, ST_RPF_VERDICT - ST_KB_KEYS
  ));

  a_verdict_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= ST_RPF_VERDICT - ST_KB_KEYS && rpf_valid && rpf_verdict != VERDICT_NONE |->
        (rpf_verdict == VERDICT_ERROR) == ($past(
      walk_dbe, ST_RPF_VERDICT - ST_RPF_MAP
  ) || $past(
      map_failed, ST_RPF_VERDICT - MAP_DATA
  ) || $past(
      set_failed, ST_RPF_VERDICT - SET_DATA
  )));

  a_pass_needs_map :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= ST_RPF_VERDICT - ST_KB_KEYS && rpf_valid && rpf_verdict == VERDICT_PASS |-> $past(
      map_en, ST_RPF_VERDICT - ST_RPF_MAP
  ) && $past(
      entry_usable, ST_RPF_VERDICT - MAP_DATA
  ));

  a_strict_pass_needs_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= ST_RPF_VERDICT - ST_KB_KEYS && rpf_valid && rpf_verdict == VERDICT_PASS && $past(
      key_mode, ST_RPF_VERDICT - ST_KB_KEYS
  ) == RPF_STRICT |-> $past(
      set_en, ST_RPF_VERDICT - ST_RPF_SET
  ) && $past(
      set_listed, ST_RPF_VERDICT - SET_DATA
  ));

  a_fail_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= ST_RPF_VERDICT - ST_KB_KEYS && rpf_valid && rpf_verdict == VERDICT_FAIL |-> !$past(
      map_en, ST_RPF_VERDICT - ST_RPF_MAP
  ) || !$past(
      entry_usable, ST_RPF_VERDICT - MAP_DATA
  ) || ($past(
      set_en, ST_RPF_VERDICT - ST_RPF_SET
  ) && !$past(
      set_listed, ST_RPF_VERDICT - SET_DATA
  )));

  a_action_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= ST_RPF_VERDICT - ST_KB_KEYS && rpf_valid |-> rpf_action == $past(
      key_action, ST_RPF_VERDICT - ST_KB_KEYS
  ) && rpf_queue == $past(
      key_queue, ST_RPF_VERDICT - ST_KB_KEYS
  ));

  // One statistics pulse per checked key, ahead of the verdict's delay line
  a_checked_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= ST_RPF_VERDICT - ST_KB_KEYS |-> $past(
      rpf_checked, STAT_LEAD
  ) == (rpf_valid && rpf_verdict != VERDICT_NONE));

  a_failed_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= ST_RPF_VERDICT - ST_KB_KEYS |-> $past(
      rpf_failed, STAT_LEAD
  ) == (rpf_valid && rpf_verdict == VERDICT_FAIL));

  // verilator lint_on TICKCOUNT

endmodule

bind ar_rpf_check ar_rpf_check_chk u_rpf_check_chk (
    .clk(clk),
    .rst_n(rst_n),
    .key_valid(kb.keys.valid),
    .key_en(kb.keys.rpf_en),
    .key_mode(kb.keys.rpf_mode),
    .key_allow_default(kb.keys.rpf_allow_default),
    .key_action(kb.keys.rpf_action),
    .key_queue(kb.keys.rpf_queue),
    .key_port(kb.keys.rpf_port),
    .walk_valid(walk.lpm.valid),
    .walk_kind(walk.lpm.res.kind),
    .walk_value(walk.lpm.res.value),
    .walk_dbe(walk.lpm.dbe),
    .map_en(map_rd.en),
    .map_addr(map_rd.addr),
    .map_entry(map_rd.data),
    .map_dbe(map_rd.dbe),
    .set_en(set_rd.en),
    .set_addr(set_rd.addr),
    .set_data(set_rd.data),
    .set_dbe(set_rd.dbe),
    .rpf_valid(rpf.valid),
    .rpf_verdict(rpf.verdict),
    .rpf_action(rpf.action),
    .rpf_queue(rpf.cpu_queue),
    .rpf_checked(rpf_checked),
    .rpf_failed(rpf_failed)
);
