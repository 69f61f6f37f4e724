// One table RAM with its initialisation, key reads, wave writes, pending operation and scrub reads
module ar_tmem_ram
  import ar_pkg::*;
#(
    parameter int unsigned DEPTH_LOG2 = 10,
    parameter int unsigned CODE_W = 72
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  init_en,
    input  logic [DEPTH_LOG2-1:0] init_addr,
    input  logic                  key_busy,
    input  logic                  key_en,
    input  logic [DEPTH_LOG2-1:0] key_addr,
    input  logic                  wave_en,
    input  logic                  wave_hold,
    input  logic [DEPTH_LOG2-1:0] wave_addr,
    input  logic [    CODE_W-1:0] wave_code,
    input  logic                  load,
    input  logic                  load_read,
    input  logic [DEPTH_LOG2-1:0] load_addr,
    input  logic [   COUNT_W-1:0] load_count_m1,
    input  logic [    CODE_W-1:0] load_code,
    input  logic                  scrub_read,
    input  logic [DEPTH_LOG2-1:0] scrub_addr,
    input  logic                  scrub_load,
    input  logic [DEPTH_LOG2-1:0] scrub_load_addr,
    input  logic [    CODE_W-1:0] scrub_load_code,
    output logic                  scrub_go,
    output logic                  pending,
    output logic                  op_write,
    output logic                  op_read,
    output logic [    CODE_W-1:0] rdata,
    output logic [    CODE_W-1:0] rdata_next
);

  logic                  pend_free;
  logic                  pend_go;
  logic                  pend_read;
  logic [DEPTH_LOG2-1:0] pend_addr;
  logic [    CODE_W-1:0] pend_code;

  logic                  ram_en;
  logic                  ram_we;
  logic [DEPTH_LOG2-1:0] ram_addr;
  logic [    CODE_W-1:0] ram_wdata;

  // Undelivered wave writes hold the operation back, so ops behind a wave keep their order
  assign pend_free = !init_en && !key_busy && !wave_en && !wave_hold;

  // Scrub write-back guard. The scrubber holds its walk on the word it read, so scrub_addr names
  // that word until the write-back is taken. A write to it since the read cancels the write-back.
  logic scrub_stale_q;
  logic scrub_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_stale_q <= 1'b0;
    end else if (scrub_go) begin
      scrub_stale_q <= 1'b0;
    end else if ((op_write && pend_addr == scrub_addr) || (wave_en && wave_addr == scrub_addr)) begin
      scrub_stale_q <= 1'b1;
    end
  end

  assign scrub_take = scrub_load && !scrub_stale_q;

  // The dispatcher holds operations off this RAM while the scrubber offers a write-back, so the
  // two never meet and the operation load reaches only the valid bit
  ar_tmem_pend #(
      .ADDR_BITS(DEPTH_LOG2),
      .DATA_W   (CODE_W)
  ) u_pend (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (load || scrub_take),
      .load_read    (!scrub_load && load_read),
      .load_addr    (scrub_load ? scrub_load_addr : load_addr),
      .load_count_m1(scrub_load ? '0 : load_count_m1),
      .load_data    (scrub_load ? scrub_load_code : load_code),
      .free         (pend_free),
      .valid        (pending),
      .go           (pend_go),
      .read         (pend_read),
      .addr         (pend_addr),
      .data         (pend_code)
  );

  assign op_write = pend_go && !pend_read;
  assign op_read  = pend_go && pend_read;

  // Scrub reads take only cycles that nothing else wants
  assign scrub_go = scrub_read && pend_free && !pending;

  // Port arbitration
  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = key_addr;
    ram_wdata = pend_code;
    if (init_en) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = init_addr;
      ram_wdata = '0;
    end else if (key_en) begin
      ram_en = 1'b1;
    end else if (wave_en) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = wave_addr;
      ram_wdata = wave_code;
    end else if (pend_go) begin
      ram_en   = 1'b1;
      ram_we   = !pend_read;
      ram_addr = pend_addr;
    end else if (scrub_go) begin
      ram_en   = 1'b1;
      ram_addr = scrub_addr;
    end
  end

  ar_ram_sp #(
      .DEPTH(1 << DEPTH_LOG2),
      .WIDTH(CODE_W)
  ) u_ram (
      .clk       (clk),
      .en        (ram_en),
      .we        (ram_we),
      .addr      (ram_addr),
      .wdata     (ram_wdata),
      .rdata     (rdata),
      .rdata_next(rdata_next)
  );

endmodule
