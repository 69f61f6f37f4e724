// RPF tables of a lane: the IPv4 and IPv6 roots of the source tree, read beside the
// destination roots, and the map from path list index to port set with the port sets
// themselves. The tree's nodes below the roots sit in column banks that the carve map gives
// to the RPF port.
module ar_tmem_rpf
  import ar_pkg::*;
  import ar_tmem_pkg::*;
#(
    parameter int unsigned TABLE_SHIFT = 0,
    localparam int unsigned L_ROOT4 = 0,
    localparam int unsigned L_ROOT6 = 1,
    localparam int unsigned L_MAP = 2,
    localparam int unsigned L_SET = 3,
    localparam int unsigned RPF_RAMS = 4,
    localparam int unsigned WORD_W = deepest_ram_log2(TABLE_SHIFT)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic        [  RPF_RAMS-1:0]                 init_en,
    input  logic        [    WORD_W-1:0]                 init_addr,
           ar_rd_if.mem                                  root4_rd,
           ar_rd_if.mem                                  root6_rd,
           ar_rd_if.mem                                  map_rd,
           ar_rd_if.mem                                  set_rd,
    output logic        [  RPF_RAMS-1:0]                 key_busy,
    input  logic        [  RPF_RAMS-1:0]                 wave_en,
    input  logic        [  RPF_RAMS-1:0]                 wave_hold,
    // verilator lint_off UNUSEDSIGNAL
    // Bits above the deepest RPF table and the widest RPF word are not used here
    input  logic        [    ADDR_W-1:0]                 wave_addr,
    input  logic        [CODE_MAX_W-1:0]                 wave_code,
    input  logic        [  RPF_RAMS-1:0]                 load,
    input  logic                                         load_read,
    input  logic        [    ADDR_W-1:0]                 load_addr,
    input  logic        [   COUNT_W-1:0]                 load_count_m1,
    input  logic        [CODE_MAX_W-1:0]                 load_code,
    input  logic        [  RPF_RAMS-1:0]                 scrub_read,
    input  logic        [    WORD_W-1:0]                 scrub_addr,
    input  logic        [  RPF_RAMS-1:0]                 scrub_load,
    input  logic        [    WORD_W-1:0]                 scrub_load_addr,
    input  logic        [CODE_MAX_W-1:0]                 scrub_load_code,
    // verilator lint_on UNUSEDSIGNAL
    output logic        [  RPF_RAMS-1:0]                 scrub_go,
    output logic        [  RPF_RAMS-1:0]                 pending,
    output logic        [  RPF_RAMS-1:0]                 op_write,
    output logic        [  RPF_RAMS-1:0]                 op_read,
    output logic        [  RPF_RAMS-1:0][CODE_MAX_W-1:0] rdata,
    output logic        [  RPF_RAMS-1:0]                 report_sbe,
    output logic        [  RPF_RAMS-1:0]                 report_dbe,
    output logic        [  RPF_RAMS-1:0][    ADDR_W-1:0] report_addr
);

  localparam int unsigned MAP_DEPTH = scaled_log2(RPF_MAP_LOG2, TABLE_SHIFT);
  localparam int unsigned SET_DEPTH = scaled_log2(RPF_SET_LOG2, TABLE_SHIFT);

  logic [   NODE_CODE_W-1:0] root4_rdata;
  logic [   NODE_CODE_W-1:0] root6_rdata;
  logic [RPF_MAP_CODE_W-1:0] map_rdata;
  logic [RPF_SET_CODE_W-1:0] set_rdata;

  // Roots
  ar_tmem_table #(
      .DEPTH_LOG2(ROOT_LOG2),
      .DATA_W    (NODE_W)
  ) u_root4 (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_en        (init_en[L_ROOT4]),
      .init_addr      (ROOT_LOG2'(init_addr)),
      .rd             (root4_rd),
      .busy           (key_busy[L_ROOT4]),
      .wave_en        (wave_en[L_ROOT4]),
      .wave_hold      (wave_hold[L_ROOT4]),
      .wave_addr      (wave_addr[ROOT_LOG2-1:0]),
      .wave_code      (wave_code[NODE_CODE_W-1:0]),
      .load           (load[L_ROOT4]),
      .load_read      (load_read),
      .load_addr      (load_addr[ROOT_LOG2-1:0]),
      .load_count_m1  (load_count_m1),
      .load_code      (load_code[NODE_CODE_W-1:0]),
      .scrub_read     (scrub_read[L_ROOT4]),
      .scrub_addr     (scrub_addr[ROOT_LOG2-1:0]),
      .scrub_load     (scrub_load[L_ROOT4]),
      .scrub_load_addr(scrub_load_addr[ROOT_LOG2-1:0]),
      .scrub_load_code(scrub_load_code[NODE_CODE_W-1:0]),
      .scrub_go       (scrub_go[L_ROOT4]),
      .pending        (pending[L_ROOT4]),
      .op_write       (op_write[L_ROOT4]),
      .op_read        (op_read[L_ROOT4]),
      .rdata          (root4_rdata),
      .report_sbe     (report_sbe[L_ROOT4]),
      .report_dbe     (report_dbe[L_ROOT4]),
      .report_addr    (report_addr[L_ROOT4])
  );

  ar_tmem_table #(
      .DEPTH_LOG2(ROOT_LOG2),
      .DATA_W    (NODE_W)
  ) u_root6 (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_en        (init_en[L_ROOT6]),
      .init_addr      (ROOT_LOG2'(init_addr)),
      .rd             (root6_rd),
      .busy           (key_busy[L_ROOT6]),
      .wave_en        (wave_en[L_ROOT6]),
      .wave_hold      (wave_hold[L_ROOT6]),
      .wave_addr      (wave_addr[ROOT_LOG2-1:0]),
      .wave_code      (wave_code[NODE_CODE_W-1:0]),
      .load           (load[L_ROOT6]),
      .load_read      (load_read),
      .load_addr      (load_addr[ROOT_LOG2-1:0]),
      .load_count_m1  (load_count_m1),
      .load_code      (load_code[NODE_CODE_W-1:0]),
      .scrub_read     (scrub_read[L_ROOT6]),
      .scrub_addr     (scrub_addr[ROOT_LOG2-1:0]),
      .scrub_load     (scrub_load[L_ROOT6]),
      .scrub_load_addr(scrub_load_addr[ROOT_LOG2-1:0]),
      .scrub_load_code(scrub_load_code[NODE_CODE_W-1:0]),
      .scrub_go       (scrub_go[L_ROOT6]),
      .pending        (pending[L_ROOT6]),
      .op_write       (op_write[L_ROOT6]),
      .op_read        (op_read[L_ROOT6]),
      .rdata          (root6_rdata),
      .report_sbe     (report_sbe[L_ROOT6]),
      .report_dbe     (report_dbe[L_ROOT6]),
      .report_addr    (report_addr[L_ROOT6])
  );

  // Path list to port set, and the sets
  ar_tmem_table #(
      .DEPTH_LOG2(MAP_DEPTH),
      .DATA_W    (RPF_MAP_W)
  ) u_map (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_en        (init_en[L_MAP]),
      .init_addr      (MAP_DEPTH'(init_addr)),
      .rd             (map_rd),
      .busy           (key_busy[L_MAP]),
      .wave_en        (wave_en[L_MAP]),
      .wave_hold      (wave_hold[L_MAP]),
      .wave_addr      (wave_addr[MAP_DEPTH-1:0]),
      .wave_code      (wave_code[RPF_MAP_CODE_W-1:0]),
      .load           (load[L_MAP]),
      .load_read      (load_read),
      .load_addr      (load_addr[MAP_DEPTH-1:0]),
      .load_count_m1  (load_count_m1),
      .load_code      (load_code[RPF_MAP_CODE_W-1:0]),
      .scrub_read     (scrub_read[L_MAP]),
      .scrub_addr     (scrub_addr[MAP_DEPTH-1:0]),
      .scrub_load     (scrub_load[L_MAP]),
      .scrub_load_addr(scrub_load_addr[MAP_DEPTH-1:0]),
      .scrub_load_code(scrub_load_code[RPF_MAP_CODE_W-1:0]),
      .scrub_go       (scrub_go[L_MAP]),
      .pending        (pending[L_MAP]),
      .op_write       (op_write[L_MAP]),
      .op_read        (op_read[L_MAP]),
      .rdata          (map_rdata),
      .report_sbe     (report_sbe[L_MAP]),
      .report_dbe     (report_dbe[L_MAP]),
      .report_addr    (report_addr[L_MAP])
  );

  ar_tmem_table #(
      .DEPTH_LOG2(SET_DEPTH),
      .DATA_W    (RPF_SET_W)
  ) u_set (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_en        (init_en[L_SET]),
      .init_addr      (SET_DEPTH'(init_addr)),
      .rd             (set_rd),
      .busy           (key_busy[L_SET]),
      .wave_en        (wave_en[L_SET]),
      .wave_hold      (wave_hold[L_SET]),
      .wave_addr      (wave_addr[SET_DEPTH-1:0]),
      .wave_code      (wave_code[RPF_SET_CODE_W-1:0]),
      .load           (load[L_SET]),
      .load_read      (load_read),
      .load_addr      (load_addr[SET_DEPTH-1:0]),
      .load_count_m1  (load_count_m1),
      .load_code      (load_code[RPF_SET_CODE_W-1:0]),
      .scrub_read     (scrub_read[L_SET]),
      .scrub_addr     (scrub_addr[SET_DEPTH-1:0]),
      .scrub_load     (scrub_load[L_SET]),
      .scrub_load_addr(scrub_load_addr[SET_DEPTH-1:0]),
      .scrub_load_code(scrub_load_code[RPF_SET_CODE_W-1:0]),
      .scrub_go       (scrub_go[L_SET]),
      .pending        (pending[L_SET]),
      .op_write       (op_write[L_SET]),
      .op_read        (op_read[L_SET]),
      .rdata          (set_rdata),
      .report_sbe     (report_sbe[L_SET]),
      .report_dbe     (report_dbe[L_SET]),
      .report_addr    (report_addr[L_SET])
  );

  assign key_busy[L_ROOT4] = root4_rd.en;
  assign key_busy[L_ROOT6] = root6_rd.en;
  assign key_busy[L_MAP] = map_rd.en;
  assign key_busy[L_SET] = set_rd.en;

  assign rdata[L_ROOT4] = root4_rdata;
  assign rdata[L_ROOT6] = root6_rdata;
  assign rdata[L_MAP] = CODE_MAX_W'(map_rdata);
  assign rdata[L_SET] = CODE_MAX_W'(set_rdata);

endmodule
