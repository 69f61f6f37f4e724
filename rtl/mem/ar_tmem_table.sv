// One table RAM of a lane with its key read port
module ar_tmem_table
  import ar_pkg::*;
  import ar_tmem_pkg::*;
#(
    parameter int unsigned DEPTH_LOG2 = 10,
    parameter int unsigned DATA_W = 64,
    parameter bit EARLY_DECODE = 1'b0,
    localparam int unsigned CODE_W = ecc_code_w(DATA_W)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         init_en,
    input  logic        [DEPTH_LOG2-1:0] init_addr,
           ar_rd_if.mem                  rd,
    input  logic                         busy,
    input  logic                         wave_en,
    input  logic                         wave_hold,
    input  logic        [DEPTH_LOG2-1:0] wave_addr,
    input  logic        [    CODE_W-1:0] wave_code,
    input  logic                         load,
    input  logic                         load_read,
    input  logic        [DEPTH_LOG2-1:0] load_addr,
    input  logic        [   COUNT_W-1:0] load_count_m1,
    input  logic        [    CODE_W-1:0] load_code,
    input  logic                         scrub_read,
    input  logic        [DEPTH_LOG2-1:0] scrub_addr,
    input  logic                         scrub_load,
    input  logic        [DEPTH_LOG2-1:0] scrub_load_addr,
    input  logic        [    CODE_W-1:0] scrub_load_code,
    output logic                         scrub_go,
    output logic                         pending,
    output logic                         op_write,
    output logic                         op_read,
    output logic        [    CODE_W-1:0] rdata,
    output logic                         report_sbe,
    output logic                         report_dbe,
    output logic        [    ADDR_W-1:0] report_addr
);

  logic [CODE_W-1:0] rdata_next;

  ar_tmem_ram #(
      .DEPTH_LOG2(DEPTH_LOG2),
      .CODE_W    (CODE_W)
  ) u_ram (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_en        (init_en),
      .init_addr      (init_addr),
      .key_busy       (busy),
      .key_en         (rd.en),
      .key_addr       (rd.addr[DEPTH_LOG2-1:0]),
      .wave_en        (wave_en),
      .wave_hold      (wave_hold),
      .wave_addr      (wave_addr),
      .wave_code      (wave_code),
      .load           (load),
      .load_read      (load_read),
      .load_addr      (load_addr),
      .load_count_m1  (load_count_m1),
      .load_code      (load_code),
      .scrub_read     (scrub_read),
      .scrub_addr     (scrub_addr),
      .scrub_load     (scrub_load),
      .scrub_load_addr(scrub_load_addr),
      .scrub_load_code(scrub_load_code),
      .scrub_go       (scrub_go),
      .pending        (pending),
      .op_write       (op_write),
      .op_read        (op_read),
      .rdata          (rdata),
      .rdata_next     (rdata_next)
  );

  ar_tmem_port #(
      .DATA_W      (DATA_W),
      .ROW_BITS    (DEPTH_LOG2),
      .EARLY_DECODE(EARLY_DECODE)
  ) u_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd             (rd),
      .owned          (1'b1),
      .bank_rdata     (rdata),
      .bank_rdata_next(rdata_next),
      .report_sbe     (report_sbe),
      .report_dbe     (report_dbe),
      .report_addr    (report_addr)
  );

endmodule
