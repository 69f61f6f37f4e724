// Test plan cover points of the reverse-path check, in each lane
module ar_rpf_cover
  import ar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      walk_valid,
    input logic      walk_on,
    input leaf_e     walk_kind,
    input logic      walk_dbe,
    input logic      map_read,
    input logic      map_dbe,
    input logic      set_read,
    input logic      set_dbe,

    input logic         verdict_valid,
    input rpf_mode_e    mode,
    input rpf_verdict_e verdict
);

  // Leaf of the source address, read without error by a key with the check on
  logic leaf;
  assign leaf = walk_valid && walk_on && !walk_dbe;

  c_rpf_leaf_path :
  cover property (@(posedge clk) disable iff (!rst_n) leaf && walk_kind == LEAF_PATH);

  c_rpf_leaf_miss :
  cover property (@(posedge clk) disable iff (!rst_n) leaf && walk_kind == LEAF_MISS);

  c_rpf_leaf_drop :
  cover property (@(posedge clk) disable iff (!rst_n) leaf && walk_kind == LEAF_DROP);

  c_rpf_leaf_receive :
  cover property (@(posedge clk) disable iff (!rst_n) leaf && walk_kind == LEAF_RECEIVE);

  // Verdicts by mode
  logic loose;
  logic strict;
  assign loose  = verdict_valid && mode == RPF_LOOSE;
  assign strict = verdict_valid && mode == RPF_STRICT;

  c_rpf_loose_passed :
  cover property (@(posedge clk) disable iff (!rst_n) loose && verdict == VERDICT_PASS);

  c_rpf_loose_failed :
  cover property (@(posedge clk) disable iff (!rst_n) loose && verdict == VERDICT_FAIL);

  c_rpf_loose_error :
  cover property (@(posedge clk) disable iff (!rst_n) loose && verdict == VERDICT_ERROR);

  c_rpf_strict_passed :
  cover property (@(posedge clk) disable iff (!rst_n) strict && verdict == VERDICT_PASS);

  c_rpf_strict_failed :
  cover property (@(posedge clk) disable iff (!rst_n) strict && verdict == VERDICT_FAIL);

  c_rpf_strict_error :
  cover property (@(posedge clk) disable iff (!rst_n) strict && verdict == VERDICT_ERROR);

  // Uncorrectable map and set entries. Only a key with the check on reads them.
  c_rpf_map_error :
  cover property (@(posedge clk) disable iff (!rst_n) map_read && map_dbe);

  c_rpf_set_error :
  cover property (@(posedge clk) disable iff (!rst_n) set_read && set_dbe);

endmodule

bind ar_rpf_check ar_rpf_cover u_rpf_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .walk_valid   (walk.lpm.valid),
    .walk_on      (setting_q[ST_RPF_MAP].en),
    .walk_kind    (walk.lpm.res.kind),
    .walk_dbe     (walk.lpm.dbe),
    .map_read     (check_q[MAP_DATA].map_read),
    .map_dbe      (map_rd.dbe),
    .set_read     (check_q[SET_DATA].set_read),
    .set_dbe      (set_rd.dbe),
    .verdict_valid(verdict_d.valid),
    .mode         (setting_q[SET_DATA].mode),
    .verdict      (verdict_d.verdict)
);
