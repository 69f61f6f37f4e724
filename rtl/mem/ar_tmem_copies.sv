// A table kept in several RAMs, each with its own key read port. Read copies of one table get
// the same writes. The exact-match tables share their free cycles instead, so that the four
// reads of a quad operation land in one cycle.
module ar_tmem_copies
  import ar_pkg::*;
  import ar_tmem_pkg::*;
#(
    parameter int unsigned COPIES = 4,
    parameter int unsigned DEPTH_LOG2 = 10,
    parameter int unsigned DATA_W = 64,
    parameter bit SHARED_FREE = 1'b0,
    // Key ports correct the word a cycle early, see ar_tmem_port
    parameter bit EARLY_DECODE = 1'b0,
    // Bit at which the copy number is put into a reported address, 0 for none
    parameter int unsigned COPY_LSB = 0,
    localparam int unsigned CODE_W = ecc_code_w(DATA_W)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         init_en,
    input  logic        [DEPTH_LOG2-1:0]                 init_addr,
           ar_rd_if.mem                                  rd             [COPIES],
    output logic        [    COPIES-1:0]                 key_busy,
    input  logic        [    COPIES-1:0]                 wave_en,
    input  logic        [    COPIES-1:0]                 wave_hold,
    input  logic        [DEPTH_LOG2-1:0]                 wave_addr,
    input  logic        [    CODE_W-1:0]                 wave_code,
    input  logic        [    COPIES-1:0]                 load,
    input  logic                                         load_read,
    input  logic        [    COPIES-1:0][DEPTH_LOG2-1:0] load_addr,
    input  logic        [   COUNT_W-1:0]                 load_count_m1,
    input  logic        [    CODE_W-1:0]                 load_code,
    input  logic        [    COPIES-1:0]                 scrub_read,
    input  logic        [DEPTH_LOG2-1:0]                 scrub_addr,
    input  logic        [    COPIES-1:0]                 scrub_load,
    input  logic        [DEPTH_LOG2-1:0]                 scrub_load_addr,
    input  logic        [    CODE_W-1:0]                 scrub_load_code,
    output logic        [    COPIES-1:0]                 scrub_go,
    output logic        [    COPIES-1:0]                 pending,
    output logic        [    COPIES-1:0]                 op_write,
    output logic        [    COPIES-1:0]                 op_read,
    output logic        [    COPIES-1:0][    CODE_W-1:0] rdata,
    output logic        [    COPIES-1:0]                 report_sbe,
    output logic        [    COPIES-1:0]                 report_dbe,
    output logic        [    COPIES-1:0][    ADDR_W-1:0] report_addr
);

  logic [COPIES-1:0] ram_busy;

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_busy
    assign key_busy[copy] = rd[copy].en;
  end

  if (SHARED_FREE) begin : g_shared
    assign ram_busy = {COPIES{key_busy != '0 || wave_en != '0 || wave_hold != '0}};
  end else begin : g_own
    assign ram_busy = key_busy;
  end

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    logic [ADDR_W-1:0] word_addr;

    ar_tmem_table #(
        .DEPTH_LOG2  (DEPTH_LOG2),
        .DATA_W      (DATA_W),
        .EARLY_DECODE(EARLY_DECODE)
    ) u_table (
        .clk            (clk),
        .rst_n          (rst_n),
        .init_en        (init_en),
        .init_addr      (init_addr),
        .rd             (rd[copy]),
        .busy           (ram_busy[copy]),
        .wave_en        (wave_en[copy]),
        .wave_hold      (wave_hold[copy]),
        .wave_addr      (wave_addr),
        .wave_code      (wave_code),
        .load           (load[copy]),
        .load_read      (load_read),
        .load_addr      (load_addr[copy]),
        .load_count_m1  (load_count_m1),
        .load_code      (load_code),
        .scrub_read     (scrub_read[copy]),
        .scrub_addr     (scrub_addr),
        .scrub_load     (scrub_load[copy]),
        .scrub_load_addr(scrub_load_addr),
        .scrub_load_code(scrub_load_code),
        .scrub_go       (scrub_go[copy]),
        .pending        (pending[copy]),
        .op_write       (op_write[copy]),
        .op_read        (op_read[copy]),
        .rdata          (rdata[copy]),
        .report_sbe     (report_sbe[copy]),
        .report_dbe     (report_dbe[copy]),
        .report_addr    (word_addr)
    );

    if (COPY_LSB > 0) begin : g_named
      assign report_addr[copy] = word_addr | (ADDR_W'(copy) << COPY_LSB);
    end else begin : g_plain
      assign report_addr[copy] = word_addr;
    end
  end

endmodule
