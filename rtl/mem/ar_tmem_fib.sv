// FIB tables of a lane: path list, ECMP groups, member rows and protected pairs in their read
// copies, and adjacencies
module ar_tmem_fib
  import ar_pkg::*;
  import ar_tmem_pkg::*;
#(
    parameter int unsigned TABLE_SHIFT = 0,
    localparam int unsigned L_PATH = 0,
    localparam int unsigned L_GROUP = 1,
    localparam int unsigned L_MEMBER = 2,
    localparam int unsigned L_PAIR = L_MEMBER + MEMBER_COPIES,
    localparam int unsigned L_ADJ = L_PAIR + PAIR_COPIES,
    localparam int unsigned FIB_RAMS = L_ADJ + 1,
    localparam int unsigned WORD_W = deepest_ram_log2(TABLE_SHIFT)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic        [  FIB_RAMS-1:0]                 init_en,
    input  logic        [    WORD_W-1:0]                 init_addr,
           ar_rd_if.mem                                  path_rd,
           ar_rd_if.mem                                  group_rd,
           ar_rd_if.mem                                  member_rd      [MEMBER_COPIES],
           ar_rd_if.mem                                  pair_rd        [  PAIR_COPIES],
           ar_rd_if.mem                                  adj_rd,
    output logic        [  FIB_RAMS-1:0]                 key_busy,
    input  logic        [  FIB_RAMS-1:0]                 wave_en,
    input  logic        [  FIB_RAMS-1:0]                 wave_hold,
    // verilator lint_off UNUSEDSIGNAL
    // Bits above the deepest FIB table and the widest FIB word are not used here
    input  logic        [    ADDR_W-1:0]                 wave_addr,
    input  logic        [CODE_MAX_W-1:0]                 wave_code,
    input  logic        [  FIB_RAMS-1:0]                 load,
    input  logic                                         load_read,
    input  logic        [    ADDR_W-1:0]                 load_addr,
    input  logic        [   COUNT_W-1:0]                 load_count_m1,
    input  logic        [CODE_MAX_W-1:0]                 load_code,
    input  logic        [  FIB_RAMS-1:0]                 scrub_read,
    input  logic        [    WORD_W-1:0]                 scrub_addr,
    input  logic        [  FIB_RAMS-1:0]                 scrub_load,
    input  logic        [    WORD_W-1:0]                 scrub_load_addr,
    input  logic        [CODE_MAX_W-1:0]                 scrub_load_code,
    // verilator lint_on UNUSEDSIGNAL
    output logic        [  FIB_RAMS-1:0]                 scrub_go,
    output logic        [  FIB_RAMS-1:0]                 pending,
    output logic        [  FIB_RAMS-1:0]                 op_write,
    output logic        [  FIB_RAMS-1:0]                 op_read,
    output logic        [  FIB_RAMS-1:0][CODE_MAX_W-1:0] rdata,
    output logic        [  FIB_RAMS-1:0]                 report_sbe,
    output logic        [  FIB_RAMS-1:0]                 report_dbe,
    output table_e      [  FIB_RAMS-1:0]                 report_table,
    output logic        [  FIB_RAMS-1:0][    ADDR_W-1:0] report_addr
);

  localparam int unsigned PATH_DEPTH = scaled_log2(PATH_LOG2, TABLE_SHIFT);
  localparam int unsigned GROUP_DEPTH = scaled_log2(GROUP_LOG2, TABLE_SHIFT);
  localparam int unsigned MEMBER_DEPTH = scaled_log2(MEMBER_LOG2, TABLE_SHIFT);
  localparam int unsigned PAIR_DEPTH = scaled_log2(PAIR_LOG2, TABLE_SHIFT);
  localparam int unsigned ADJ_DEPTH = scaled_log2(ADJ_LOG2, TABLE_SHIFT);

  logic [ PATH_CODE_W-1:0] path_rdata;
  logic [GROUP_CODE_W-1:0] group_rdata;
  logic [  ADJ_CODE_W-1:0] adj_rdata;

  ar_tmem_table #(
      .DEPTH_LOG2(PATH_DEPTH),
      .DATA_W    (PATH_W)
  ) u_path (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_en        (init_en[L_PATH]),
      .init_addr      (PATH_DEPTH'(init_addr)),
      .rd             (path_rd),
      .busy           (key_busy[L_PATH]),
      .wave_en        (wave_en[L_PATH]),
      .wave_hold      (wave_hold[L_PATH]),
      .wave_addr      (wave_addr[PATH_DEPTH-1:0]),
      .wave_code      (wave_code[PATH_CODE_W-1:0]),
      .load           (load[L_PATH]),
      .load_read      (load_read),
      .load_addr      (load_addr[PATH_DEPTH-1:0]),
      .load_count_m1  (load_count_m1),
      .load_code      (load_code[PATH_CODE_W-1:0]),
      .scrub_read     (scrub_read[L_PATH]),
      .scrub_addr     (scrub_addr[PATH_DEPTH-1:0]),
      .scrub_load     (scrub_load[L_PATH]),
      .scrub_load_addr(scrub_load_addr[PATH_DEPTH-1:0]),
      .scrub_load_code(scrub_load_code[PATH_CODE_W-1:0]),
      .scrub_go       (scrub_go[L_PATH]),
      .pending        (pending[L_PATH]),
      .op_write       (op_write[L_PATH]),
      .op_read        (op_read[L_PATH]),
      .rdata          (path_rdata),
      .report_sbe     (report_sbe[L_PATH]),
      .report_dbe     (report_dbe[L_PATH]),
      .report_addr    (report_addr[L_PATH])
  );

  ar_tmem_table #(
      .DEPTH_LOG2(GROUP_DEPTH),
      .DATA_W    (GROUP_W)
  ) u_group (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_en        (init_en[L_GROUP]),
      .init_addr      (GROUP_DEPTH'(init_addr)),
      .rd             (group_rd),
      .busy           (key_busy[L_GROUP]),
      .wave_en        (wave_en[L_GROUP]),
      .wave_hold      (wave_hold[L_GROUP]),
      .wave_addr      (wave_addr[GROUP_DEPTH-1:0]),
      .wave_code      (wave_code[GROUP_CODE_W-1:0]),
      .load           (load[L_GROUP]),
      .load_read      (load_read),
      .load_addr      (load_addr[GROUP_DEPTH-1:0]),
      .load_count_m1  (load_count_m1),
      .load_code      (load_code[GROUP_CODE_W-1:0]),
      .scrub_read     (scrub_read[L_GROUP]),
      .scrub_addr     (scrub_addr[GROUP_DEPTH-1:0]),
      .scrub_load     (scrub_load[L_GROUP]),
      .scrub_load_addr(scrub_load_addr[GROUP_DEPTH-1:0]),
      .scrub_load_code(scrub_load_code[GROUP_CODE_W-1:0]),
      .scrub_go       (scrub_go[L_GROUP]),
      .pending        (pending[L_GROUP]),
      .op_write       (op_write[L_GROUP]),
      .op_read        (op_read[L_GROUP]),
      .rdata          (group_rdata),
      .report_sbe     (report_sbe[L_GROUP]),
      .report_dbe     (report_dbe[L_GROUP]),
      .report_addr    (report_addr[L_GROUP])
  );

  logic [MEMBER_COPIES-1:0][MEMBER_CODE_W-1:0] member_rdata;
  logic [  PAIR_COPIES-1:0][  PAIR_CODE_W-1:0] pair_rdata;

  // The member rows are corrected a cycle early, because their liveness indices go through the
  // 4,096:1 reads of the liveness map in the cycle that the words arrive
  ar_tmem_copies #(
      .COPIES      (MEMBER_COPIES),
      .DEPTH_LOG2  (MEMBER_DEPTH),
      .DATA_W      (MEMBER_W),
      .EARLY_DECODE(1'b1)
  ) u_member (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_en        (init_en[L_MEMBER]),
      .init_addr      (MEMBER_DEPTH'(init_addr)),
      .rd             (member_rd),
      .key_busy       (key_busy[L_MEMBER+:MEMBER_COPIES]),
      .wave_en        (wave_en[L_MEMBER+:MEMBER_COPIES]),
      .wave_hold      (wave_hold[L_MEMBER+:MEMBER_COPIES]),
      .wave_addr      (wave_addr[MEMBER_DEPTH-1:0]),
      .wave_code      (wave_code[MEMBER_CODE_W-1:0]),
      .load           (load[L_MEMBER+:MEMBER_COPIES]),
      .load_read      (load_read),
      .load_addr      ({MEMBER_COPIES{load_addr[MEMBER_DEPTH-1:0]}}),
      .load_count_m1  (load_count_m1),
      .load_code      (load_code[MEMBER_CODE_W-1:0]),
      .scrub_read     (scrub_read[L_MEMBER+:MEMBER_COPIES]),
      .scrub_addr     (scrub_addr[MEMBER_DEPTH-1:0]),
      .scrub_load     (scrub_load[L_MEMBER+:MEMBER_COPIES]),
      .scrub_load_addr(scrub_load_addr[MEMBER_DEPTH-1:0]),
      .scrub_load_code(scrub_load_code[MEMBER_CODE_W-1:0]),
      .scrub_go       (scrub_go[L_MEMBER+:MEMBER_COPIES]),
      .pending        (pending[L_MEMBER+:MEMBER_COPIES]),
      .op_write       (op_write[L_MEMBER+:MEMBER_COPIES]),
      .op_read        (op_read[L_MEMBER+:MEMBER_COPIES]),
      .rdata          (member_rdata),
      .report_sbe     (report_sbe[L_MEMBER+:MEMBER_COPIES]),
      .report_dbe     (report_dbe[L_MEMBER+:MEMBER_COPIES]),
      .report_addr    (report_addr[L_MEMBER+:MEMBER_COPIES])
  );

  ar_tmem_copies #(
      .COPIES    (PAIR_COPIES),
      .DEPTH_LOG2(PAIR_DEPTH),
      .DATA_W    (PAIR_W)
  ) u_pair (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_en        (init_en[L_PAIR]),
      .init_addr      (PAIR_DEPTH'(init_addr)),
      .rd             (pair_rd),
      .key_busy       (key_busy[L_PAIR+:PAIR_COPIES]),
      .wave_en        (wave_en[L_PAIR+:PAIR_COPIES]),
      .wave_hold      (wave_hold[L_PAIR+:PAIR_COPIES]),
      .wave_addr      (wave_addr[PAIR_DEPTH-1:0]),
      .wave_code      (wave_code[PAIR_CODE_W-1:0]),
      .load           (load[L_PAIR+:PAIR_COPIES]),
      .load_read      (load_read),
      .load_addr      ({PAIR_COPIES{load_addr[PAIR_DEPTH-1:0]}}),
      .load_count_m1  (load_count_m1),
      .load_code      (load_code[PAIR_CODE_W-1:0]),
      .scrub_read     (scrub_read[L_PAIR+:PAIR_COPIES]),
      .scrub_addr     (scrub_addr[PAIR_DEPTH-1:0]),
      .scrub_load     (scrub_load[L_PAIR+:PAIR_COPIES]),
      .scrub_load_addr(scrub_load_addr[PAIR_DEPTH-1:0]),
      .scrub_load_code(scrub_load_code[PAIR_CODE_W-1:0]),
      .scrub_go       (scrub_go[L_PAIR+:PAIR_COPIES]),
      .pending        (pending[L_PAIR+:PAIR_COPIES]),
      .op_write       (op_write[L_PAIR+:PAIR_COPIES]),
      .op_read        (op_read[L_PAIR+:PAIR_COPIES]),
      .rdata          (pair_rdata),
      .report_sbe     (report_sbe[L_PAIR+:PAIR_COPIES]),
      .report_dbe     (report_dbe[L_PAIR+:PAIR_COPIES]),
      .report_addr    (report_addr[L_PAIR+:PAIR_COPIES])
  );

  for (genvar copy = 0; copy < MEMBER_COPIES; copy++) begin : g_member
    assign rdata[L_MEMBER+copy] = CODE_MAX_W'(member_rdata[copy]);
    assign report_table[L_MEMBER+copy] = TBL_MEMBER;
  end

  for (genvar copy = 0; copy < PAIR_COPIES; copy++) begin : g_pair
    assign rdata[L_PAIR+copy] = CODE_MAX_W'(pair_rdata[copy]);
    assign report_table[L_PAIR+copy] = TBL_PAIR;
  end

  ar_tmem_table #(
      .DEPTH_LOG2(ADJ_DEPTH),
      .DATA_W    (ADJ_DATA_W)
  ) u_adj (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_en        (init_en[L_ADJ]),
      .init_addr      (ADJ_DEPTH'(init_addr)),
      .rd             (adj_rd),
      .busy           (key_busy[L_ADJ]),
      .wave_en        (wave_en[L_ADJ]),
      .wave_hold      (wave_hold[L_ADJ]),
      .wave_addr      (wave_addr[ADJ_DEPTH-1:0]),
      .wave_code      (wave_code[ADJ_CODE_W-1:0]),
      .load           (load[L_ADJ]),
      .load_read      (load_read),
      .load_addr      (load_addr[ADJ_DEPTH-1:0]),
      .load_count_m1  (load_count_m1),
      .load_code      (load_code[ADJ_CODE_W-1:0]),
      .scrub_read     (scrub_read[L_ADJ]),
      .scrub_addr     (scrub_addr[ADJ_DEPTH-1:0]),
      .scrub_load     (scrub_load[L_ADJ]),
      .scrub_load_addr(scrub_load_addr[ADJ_DEPTH-1:0]),
      .scrub_load_code(scrub_load_code[ADJ_CODE_W-1:0]),
      .scrub_go       (scrub_go[L_ADJ]),
      .pending        (pending[L_ADJ]),
      .op_write       (op_write[L_ADJ]),
      .op_read        (op_read[L_ADJ]),
      .rdata          (adj_rdata),
      .report_sbe     (report_sbe[L_ADJ]),
      .report_dbe     (report_dbe[L_ADJ]),
      .report_addr    (report_addr[L_ADJ])
  );

  assign key_busy[L_PATH] = path_rd.en;
  assign key_busy[L_GROUP] = group_rd.en;
  assign key_busy[L_ADJ] = adj_rd.en;
  assign report_table[L_PATH] = TBL_PATH;
  assign report_table[L_GROUP] = TBL_GROUP;
  assign report_table[L_ADJ] = TBL_ADJ;

  assign rdata[L_PATH] = CODE_MAX_W'(path_rdata);
  assign rdata[L_GROUP] = CODE_MAX_W'(group_rdata);
  assign rdata[L_ADJ] = CODE_MAX_W'(adj_rdata);

endmodule
