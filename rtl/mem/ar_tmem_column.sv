// Search column of a lane: four banks, each owned by the LPM or the ACL port through the carve
// map. A port reading a bank it does not own gets a zero word, which is an empty node.
module ar_tmem_column
  import ar_pkg::*;
  import ar_tmem_pkg::*;
#(
    parameter int unsigned ROWS = 10
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           init_en,
    input  logic        [       ROWS-1:0]                  init_addr,
    input  logic        [  NUM_BANKS-1:0]                  carve,
           ar_rd_if.mem                                    lpm_rd,
           ar_rd_if.mem                                    acl_rd,
    output logic        [  NUM_BANKS-1:0]                  key_busy,
    input  logic        [  NUM_BANKS-1:0]                  wave_en,
    input  logic        [  NUM_BANKS-1:0]                  wave_hold,
    input  logic        [       ROWS-1:0]                  wave_addr,
    input  logic        [NODE_CODE_W-1:0]                  wave_code,
    input  logic        [  NUM_BANKS-1:0]                  load,
    input  logic                                           load_read,
    input  logic        [       ROWS-1:0]                  load_addr,
    input  logic        [    COUNT_W-1:0]                  load_count_m1,
    input  logic        [NODE_CODE_W-1:0]                  load_code,
    input  logic        [  NUM_BANKS-1:0]                  scrub_read,
    input  logic        [       ROWS-1:0]                  scrub_addr,
    input  logic        [  NUM_BANKS-1:0]                  scrub_load,
    input  logic        [       ROWS-1:0]                  scrub_load_addr,
    input  logic        [NODE_CODE_W-1:0]                  scrub_load_code,
    output logic        [  NUM_BANKS-1:0]                  scrub_go,
    output logic        [  NUM_BANKS-1:0]                  pending,
    output logic        [  NUM_BANKS-1:0]                  op_write,
    output logic        [  NUM_BANKS-1:0]                  op_read,
    output logic        [  NUM_BANKS-1:0][NODE_CODE_W-1:0] rdata,
    output logic        [            1:0]                  report_sbe,
    output logic        [            1:0]                  report_dbe,
    output logic        [            1:0][     ADDR_W-1:0] report_addr
);

  logic [BANK_W-1:0] lpm_bank;
  logic [BANK_W-1:0] acl_bank;
  logic              lpm_owned;
  logic              acl_owned;

  assign lpm_bank  = lpm_rd.addr[ROWS+:BANK_W];
  assign acl_bank  = acl_rd.addr[ROWS+:BANK_W];
  assign lpm_owned = !carve[lpm_bank];
  assign acl_owned = carve[acl_bank];

  logic [NUM_BANKS-1:0][NODE_CODE_W-1:0] rdata_next;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic lpm_hit;
    logic acl_hit;

    assign lpm_hit = lpm_rd.en && lpm_bank == BANK_W'(bank);
    assign acl_hit = acl_rd.en && acl_bank == BANK_W'(bank);
    assign key_busy[bank] = lpm_hit || acl_hit;

    // Only the owner's read reaches the RAM
    ar_tmem_ram #(
        .DEPTH_LOG2(ROWS),
        .CODE_W    (NODE_CODE_W)
    ) u_bank (
        .clk            (clk),
        .rst_n          (rst_n),
        .init_en        (init_en),
        .init_addr      (init_addr),
        .key_busy       (key_busy[bank]),
        .key_en         ((lpm_hit && lpm_owned) || (acl_hit && acl_owned)),
        .key_addr       ((lpm_hit && lpm_owned) ? lpm_rd.addr[ROWS-1:0] : acl_rd.addr[ROWS-1:0]),
        .wave_en        (wave_en[bank]),
        .wave_hold      (wave_hold[bank]),
        .wave_addr      (wave_addr),
        .wave_code      (wave_code),
        .load           (load[bank]),
        .load_read      (load_read),
        .load_addr      (load_addr),
        .load_count_m1  (load_count_m1),
        .load_code      (load_code),
        .scrub_read     (scrub_read[bank]),
        .scrub_addr     (scrub_addr),
        .scrub_load     (scrub_load[bank]),
        .scrub_load_addr(scrub_load_addr),
        .scrub_load_code(scrub_load_code),
        .scrub_go       (scrub_go[bank]),
        .pending        (pending[bank]),
        .op_write       (op_write[bank]),
        .op_read        (op_read[bank]),
        .rdata          (rdata[bank]),
        .rdata_next     (rdata_next[bank])
    );
  end

  ar_tmem_port #(
      .DATA_W  (NODE_W),
      .ROW_BITS(ROWS),
      .BANKS   (NUM_BANKS)
  ) u_lpm_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd             (lpm_rd),
      .owned          (lpm_owned),
      .bank_rdata     (rdata),
      .bank_rdata_next(rdata_next),
      .report_sbe     (report_sbe[0]),
      .report_dbe     (report_dbe[0]),
      .report_addr    (report_addr[0])
  );

  ar_tmem_port #(
      .DATA_W  (NODE_W),
      .ROW_BITS(ROWS),
      .BANKS   (NUM_BANKS)
  ) u_acl_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd             (acl_rd),
      .owned          (acl_owned),
      .bank_rdata     (rdata),
      .bank_rdata_next(rdata_next),
      .report_sbe     (report_sbe[1]),
      .report_dbe     (report_dbe[1]),
      .report_addr    (report_addr[1])
  );

endmodule
