// DPI-C surface of the top-level testbench
package ar_tb_pkg;
  import ar_pkg::*;

  import "DPI-C" function void ar_tb_start(
    input string test,
    input int seed,
    input int shift
  );

  import "DPI-C" function void ar_tb_exact_engine(input int built);

  import "DPI-C" function void ar_tb_case(input int test_case);

  import "DPI-C" function void ar_tb_result(
    input int lane,
    input int valid,
    input int ready,
    input int tag,
    input int epoch,
    input int status,
    input int reason,
    input int source,
    input int cpu_queue,
    input int path,
    input int adj_index,
    input longint adj_data,
    input int acl_hit,
    input int acl_rule,
    input int acl_action,
    input int member,
    input int backup,
    input int rpf_verdict
  );

  import "DPI-C" function void ar_tb_axi_done(
    input int write,
    input int addr,
    input int data,
    input int resp
  );

  import "DPI-C" function void ar_tb_irq(input int level);

  import "DPI-C" function void ar_tb_axi_port(
    input int awvalid,
    input int awready,
    input int wvalid,
    input int wready,
    input int arvalid,
    input int arready,
    input int bvalid,
    input int rvalid
  );

  import "DPI-C" function void ar_tb_cycle(
    input  int rst_n,
    input  int key_valid,
    input  int key_ready,
    input  int upd_tvalid,
    input  int upd_tready,
    input  int live_valid,
    input  int live_ready,
    input  int unknown,
    output bit next_rst_n,
    output bit finish,
    output bit failed
  );

  import "DPI-C" function bit ar_tb_key(
    input int lane,
    output bit [HDR_W-1:0] header,
    output bit [PORT_W-1:0] port,
    output bit [VRF_W-1:0] vrf,
    output bit [PROF_W-1:0] profile,
    output bit [TAG_W-1:0] tag
  );

  import "DPI-C" function bit ar_tb_res_ready(input int lane);

  import "DPI-C" function bit ar_tb_update(
    output bit [UPD_W-1:0] data,
    output bit last
  );

  import "DPI-C" function bit ar_tb_live(
    output bit [LIVE_W-1:0] index,
    output bit state
  );

  import "DPI-C" function bit ar_tb_flip(
    output int ram,
    output int lane,
    output int copy,
    output int column,
    output int bank,
    output int row,
    output bit [511:0] mask
  );

  import "DPI-C" function bit ar_tb_axi_next(
    output bit write,
    output bit [11:0] addr,
    output bit [31:0] data
  );

  import "DPI-C" function bit ar_tb_axi_levels(
    output bit awvalid,
    output bit [11:0] awaddr,
    output bit wvalid,
    output bit [31:0] wdata,
    output bit bready,
    output bit arvalid,
    output bit [11:0] araddr,
    output bit rready
  );
endpackage
