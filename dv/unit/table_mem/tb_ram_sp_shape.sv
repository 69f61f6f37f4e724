// Random traffic on one ar_ram_sp shape against a plain array
module tb_ram_sp_shape #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned CYCLES = 3000
) (
    input  logic               clk,
    input  logic        [63:0] seed,
    input  logic               start,
    output logic               done,
    output int unsigned        checks,
    output int unsigned        errors
);

  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                    en;
  logic                    we;
  logic        [   AW-1:0] addr;
  logic        [WIDTH-1:0] wdata;
  logic        [WIDTH-1:0] rdata;
  logic        [WIDTH-1:0] model       [DEPTH];
  logic        [WIDTH-1:0] expect_data [    4];
  logic                    expect_valid[    4];
  logic        [     63:0] state;
  int unsigned             step;

  ar_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [63:0] draw();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function automatic logic [WIDTH-1:0] draw_word();
    logic [((WIDTH+63)/64)*64-1:0] value;
    for (int part = 0; part < (WIDTH + 63) / 64; part++) value[part*64+:64] = draw();
    return WIDTH'(value);
  endfunction

  initial begin
    done = 1'b0;
    checks = 0;
    errors = 0;
    step = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    for (int slot = 0; slot < 4; slot++) expect_valid[slot] = 1'b0;
  end

  // Every word is written first, since the array starts unknown
  always @(posedge clk) begin
    logic             next_en;
    logic             next_we;
    logic [   AW-1:0] next_addr;
    logic [WIDTH-1:0] next_wdata;
    if (start && !done) begin
      if (step == 0) state = seed ^ 64'(DEPTH * 131 + WIDTH);
      next_wdata = draw_word();
      if (step < DEPTH) begin
        next_en   = 1'b1;
        next_we   = 1'b1;
        next_addr = AW'(step);
      end else begin
        next_en   = step < DEPTH + CYCLES && draw() % 4 != 0;
        next_we   = draw() % 2 == 0;
        next_addr = AW'(draw() % DEPTH);
      end
      if (next_en && next_we) model[next_addr] = next_wdata;
      if (next_en && !next_we) begin
        expect_valid[(step+2)%4] = 1'b1;
        expect_data[(step+2)%4]  = model[next_addr];
      end
      en    <= next_en;
      we    <= next_we;
      addr  <= next_addr;
      wdata <= next_wdata;
      step++;
      if (step > DEPTH + CYCLES + 4) done = 1'b1;
    end
  end

  // Data of the read issued two cycles back
  always @(negedge clk) begin
    if (start && !done && step > 0 && expect_valid[(step-1)%4]) begin
      checks++;
      if (rdata !== expect_data[(step-1)%4]) begin
        errors++;
        if (errors < 5)
          $error("sp %0dx%0d: read %h, want %h", DEPTH, WIDTH, rdata, expect_data[(step-1)%4]);
      end
      expect_valid[(step-1)%4] = 1'b0;
    end
  end

endmodule
