// Search column of a lane: four banks, each given by the carve map to the LPM, the ACL or the
// RPF port, or to none. Only the owner's read reaches a bank's RAM, and a port reading a bank
// it does not own gets a zero word, which is an empty node.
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
    input  owner_e      [  NUM_BANKS-1:0]                  carve,
           ar_rd_if.mem                                    lpm_rd,
           ar_rd_if.mem                                    acl_rd,
           ar_rd_if.mem                                    rpf_rd,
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
    output logic        [  COL_PORTS-1:0]                  report_sbe,
    output logic        [  COL_PORTS-1:0]                  report_dbe,
    output logic        [  COL_PORTS-1:0][     ADDR_W-1:0] report_addr
);

  logic   [COL_PORTS-1:0][   BANK_W-1:0] port_bank;
  logic   [COL_PORTS-1:0][     ROWS-1:0] port_row;
  logic   [COL_PORTS-1:0]                port_en;
  logic   [COL_PORTS-1:0]                port_owned;
  owner_e [COL_PORTS-1:0]                port_owner;
  logic   [COL_PORTS-1:0][NUM_BANKS-1:0] key_hit;
  logic   [COL_PORTS-1:0][NUM_BANKS-1:0] key_select;
  logic   [NUM_BANKS-1:0]                bank_key_en;
  logic   [NUM_BANKS-1:0][     ROWS-1:0] bank_key_row;

  assign port_owner = {OWNER_RPF, OWNER_ACL, OWNER_LPM};

  assign port_en[COL_PORT_LPM] = lpm_rd.en;
  assign port_en[COL_PORT_ACL] = acl_rd.en;
  assign port_en[COL_PORT_RPF] = rpf_rd.en;
  assign port_bank[COL_PORT_LPM] = lpm_rd.addr[ROWS+:BANK_W];
  assign port_bank[COL_PORT_ACL] = acl_rd.addr[ROWS+:BANK_W];
  assign port_bank[COL_PORT_RPF] = rpf_rd.addr[ROWS+:BANK_W];
  assign port_row[COL_PORT_LPM] = lpm_rd.addr[ROWS-1:0];
  assign port_row[COL_PORT_ACL] = acl_rd.addr[ROWS-1:0];
  assign port_row[COL_PORT_RPF] = rpf_rd.addr[ROWS-1:0];

  // Owner match per port and per bank, both straight from the carve word in the address cycle
  for (genvar port = 0; port < COL_PORTS; port++) begin : g_port_decode
    assign port_owned[port] = carve[port_bank[port]] == port_owner[port];

    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_decode
      assign key_hit[port][bank] = port_en[port] && port_bank[port] == BANK_W'(bank);
      assign key_select[port][bank] = key_hit[port][bank] && carve[bank] == port_owner[port];
    end
  end

  logic [NUM_BANKS-1:0][NODE_CODE_W-1:0] rdata_next;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign key_busy[bank] = key_hit[COL_PORT_LPM][bank] || key_hit[COL_PORT_ACL][bank]
        || key_hit[COL_PORT_RPF][bank];
    assign bank_key_en[bank] = key_select[COL_PORT_LPM][bank] || key_select[COL_PORT_ACL][bank]
        || key_select[COL_PORT_RPF][bank];

    // A bank has one owner, so at most one select is set and the address is an AND-OR
    always_comb begin
      bank_key_row[bank] = '0;
      for (int port = 0; port < COL_PORTS; port++) begin
        bank_key_row[bank] |= port_row[port] & {ROWS{key_select[port][bank]}};
      end
    end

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
        .key_en         (bank_key_en[bank]),
        .key_addr       (bank_key_row[bank]),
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
      .owned          (port_owned[COL_PORT_LPM]),
      .bank_rdata     (rdata),
      .bank_rdata_next(rdata_next),
      .report_sbe     (report_sbe[COL_PORT_LPM]),
      .report_dbe     (report_dbe[COL_PORT_LPM]),
      .report_addr    (report_addr[COL_PORT_LPM])
  );

  ar_tmem_port #(
      .DATA_W  (NODE_W),
      .ROW_BITS(ROWS),
      .BANKS   (NUM_BANKS)
  ) u_acl_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd             (acl_rd),
      .owned          (port_owned[COL_PORT_ACL]),
      .bank_rdata     (rdata),
      .bank_rdata_next(rdata_next),
      .report_sbe     (report_sbe[COL_PORT_ACL]),
      .report_dbe     (report_dbe[COL_PORT_ACL]),
      .report_addr    (report_addr[COL_PORT_ACL])
  );

  ar_tmem_port #(
      .DATA_W  (NODE_W),
      .ROW_BITS(ROWS),
      .BANKS   (NUM_BANKS)
  ) u_rpf_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd             (rpf_rd),
      .owned          (port_owned[COL_PORT_RPF]),
      .bank_rdata     (rdata),
      .bank_rdata_next(rdata_next),
      .report_sbe     (report_sbe[COL_PORT_RPF]),
      .report_dbe     (report_dbe[COL_PORT_RPF]),
      .report_addr    (report_addr[COL_PORT_RPF])
  );

endmodule
