// Key read port, which follows the read through the RAM latency, corrects the word and keeps
// the error report
module ar_tmem_port
  import ar_pkg::*;
#(
    parameter int unsigned DATA_W = 512,
    parameter int unsigned ROW_BITS = 10,
    parameter int unsigned BANKS = 1,
    localparam int unsigned CODE_W = ar_tmem_pkg::ecc_code_w(DATA_W),
    localparam int unsigned BANK_BITS = (BANKS > 1) ? $clog2(BANKS) : 1,
    localparam int unsigned WORD_BITS = ROW_BITS + ((BANKS > 1) ? BANK_BITS : 0)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
           ar_rd_if.mem                          rd,
    input  logic                                 owned,
    input  logic        [ BANKS-1:0][CODE_W-1:0] bank_rdata,
    output logic                                 report_sbe,
    output logic                                 report_dbe,
    output logic        [ADDR_W-1:0]             report_addr
);

  logic [       1:0]                en_q;
  logic [       1:0]                owned_q;
  logic [       1:0][WORD_BITS-1:0] word_q;

  logic [CODE_W-1:0]                code;
  logic [DATA_W-1:0]                corrected;
  logic                             sbe;
  logic                             dbe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      en_q <= '0;
    end else begin
      en_q <= {en_q[0], rd.en};
    end
  end

  // Address bits above the word are ignored
  logic unused_addr_bits;
  assign unused_addr_bits = ^rd.addr;

  always_ff @(posedge clk) begin
    owned_q <= {owned_q[0], owned};
    word_q  <= {word_q[0], rd.addr[WORD_BITS-1:0]};
  end

  // The bank read two cycles ago picks the word to correct
  if (BANKS > 1) begin : g_banked
    logic [1:0][BANK_BITS-1:0] bank_q;

    always_ff @(posedge clk) begin
      bank_q <= {bank_q[0], rd.addr[ROW_BITS+:BANK_BITS]};
    end

    assign code = bank_rdata[bank_q[1]];
  end else begin : g_single
    assign code = bank_rdata[0];
  end

  ar_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code(code),
      .data(corrected),
      .sbe (sbe),
      .dbe (dbe)
  );

  // A bank carved away from this port reads as an all-zero word without errors
  assign rd.data = owned_q[1] ? corrected : '0;
  assign rd.sbe  = en_q[1] && owned_q[1] && sbe;
  assign rd.dbe  = en_q[1] && owned_q[1] && dbe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_sbe <= 1'b0;
      report_dbe <= 1'b0;
    end else begin
      report_sbe <= rd.sbe;
      report_dbe <= rd.dbe;
    end
  end

  always_ff @(posedge clk) begin
    report_addr <= ADDR_W'(word_q[1]);
  end

endmodule
