// Key read port, which follows the read through the RAM latency, corrects the word and keeps
// the error report. With EARLY_DECODE a single-bank port corrects the word as it enters the RAM
// wrapper's output register and hands out registered data and flags, for readers that spend
// their cycle on the data.
module ar_tmem_port
  import ar_pkg::*;
#(
    parameter int unsigned DATA_W = 512,
    parameter int unsigned ROW_BITS = 10,
    parameter int unsigned BANKS = 1,
    parameter bit EARLY_DECODE = 1'b0,
    localparam int unsigned CODE_W = ar_tmem_pkg::ecc_code_w(DATA_W),
    localparam int unsigned BANK_BITS = (BANKS > 1) ? $clog2(BANKS) : 1,
    localparam int unsigned WORD_BITS = ROW_BITS + ((BANKS > 1) ? BANK_BITS : 0)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
           ar_rd_if.mem                          rd,
    input  logic                                 owned,
    input  logic        [ BANKS-1:0][CODE_W-1:0] bank_rdata,
    input  logic        [ BANKS-1:0][CODE_W-1:0] bank_rdata_next,
    output logic                                 report_sbe,
    output logic                                 report_dbe,
    output logic        [ADDR_W-1:0]             report_addr
);

  logic [       1:0]                en_q;
  logic [       1:0]                owned_q;
  logic [       1:0][WORD_BITS-1:0] word_q;

  logic [CODE_W-1:0]                code;
  logic [DATA_W-1:0]                decoded;
  logic                             decoded_sbe;
  logic                             decoded_dbe;
  logic [DATA_W-1:0]                corrected;
  logic                             sbe;
  logic                             dbe;

  if (EARLY_DECODE && BANKS > 1) begin : g_early_check
    $error("only a single-bank port decodes early");
  end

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

  // The bank read two cycles ago picks the word to correct, through a one-hot select that is
  // all zeros for a bank carved away from this port. An all-zero word decodes without errors.
  if (BANKS > 1) begin : g_banked
    localparam int unsigned SEG_W = ar_tmem_pkg::ecc_seg_w(DATA_W);
    localparam int unsigned SEGMENTS = ar_tmem_pkg::ecc_segments(DATA_W);
    localparam int unsigned CHECK_W = ar_tmem_pkg::ecc_check_w(DATA_W);

    logic [BANKS-1:0] select_q;

    // One copy of the select per SECDED segment, kept apart so that synthesis does not merge
    // them back into one net to every data bit.
    (* keep *)
    logic [SEGMENTS-1:0][BANKS-1:0] segment_select_q;

    always_ff @(posedge clk) begin
      select_q <= owned ? BANKS'(1) << rd.addr[ROW_BITS+:BANK_BITS] : '0;
      segment_select_q <= {SEGMENTS{select_q}};
    end

    for (genvar seg = 0; seg < SEGMENTS; seg++) begin : g_segment
      localparam int unsigned DATA_LSB = seg * SEG_W;
      localparam int unsigned WIDTH = (DATA_W - DATA_LSB < SEG_W) ? DATA_W - DATA_LSB : SEG_W;
      localparam int unsigned CHECK_LSB = DATA_W + seg * CHECK_W;

      always_comb begin
        code[DATA_LSB+:WIDTH] = '0;
        code[CHECK_LSB+:CHECK_W] = '0;
        for (int bank = 0; bank < BANKS; bank++) begin
          code[DATA_LSB+:WIDTH] |= bank_rdata[bank][DATA_LSB+:WIDTH]
              & {WIDTH{segment_select_q[seg][bank]}};
          code[CHECK_LSB+:CHECK_W] |= bank_rdata[bank][CHECK_LSB+:CHECK_W]
              & {CHECK_W{segment_select_q[seg][bank]}};
        end
      end
    end

    assign rd.data = corrected;
  end else begin : g_single
    assign code = EARLY_DECODE ? bank_rdata_next[0] : bank_rdata[0];
    assign rd.data = owned_q[1] ? corrected : '0;
  end

  ar_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code(code),
      .data(decoded),
      .sbe (decoded_sbe),
      .dbe (decoded_dbe)
  );

  // The wrapper loads its output register in every cycle, so a word decoded on its way in
  // matches the word that the register then holds
  if (EARLY_DECODE) begin : g_decoded_q
    always_ff @(posedge clk) begin
      corrected <= decoded;
      sbe       <= decoded_sbe;
      dbe       <= decoded_dbe;
    end
  end else begin : g_decoded
    assign corrected = decoded;
    assign sbe       = decoded_sbe;
    assign dbe       = decoded_dbe;
  end

  // Each port reads either the output register or the word on its way in
  logic unused_rdata;
  assign unused_rdata = ^{bank_rdata, bank_rdata_next};

  assign rd.sbe = en_q[1] && owned_q[1] && sbe;
  assign rd.dbe = en_q[1] && owned_q[1] && dbe;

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
