// Random traffic on one ar_ram_1r1w shape against a plain array
module tb_ram_1r1w_shape #(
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

  logic                    we;
  logic        [   AW-1:0] waddr;
  logic        [WIDTH-1:0] wdata;
  logic                    re;
  logic        [   AW-1:0] raddr;
  logic        [WIDTH-1:0] rdata;
  logic        [WIDTH-1:0] model        [DEPTH];
  logic        [WIDTH-1:0] expect_data;
  logic                    expect_valid;
  logic        [WIDTH-1:0] check_data;
  logic                    check_valid;
  logic        [     63:0] state;
  int unsigned             step;

  ar_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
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
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    expect_valid = 1'b0;
    check_valid = 1'b0;
  end

  // A read and a write of one address in one cycle must give the old word
  always @(posedge clk) begin
    logic             next_we;
    logic             next_re;
    logic [   AW-1:0] next_waddr;
    logic [   AW-1:0] next_raddr;
    logic [WIDTH-1:0] next_wdata;
    if (start && !done) begin
      if (step == 0) state = seed ^ 64'(DEPTH * 137 + WIDTH);
      check_valid = expect_valid;
      check_data = expect_data;
      next_wdata = draw_word();
      next_waddr = (step < DEPTH) ? AW'(step) : AW'(draw() % DEPTH);
      next_we = step < DEPTH || (step < DEPTH + CYCLES && draw() % 2 == 0);
      next_re = step >= DEPTH && step < DEPTH + CYCLES && draw() % 4 != 0;
      next_raddr = (draw() % 4 == 0) ? next_waddr : AW'(draw() % DEPTH);
      if (next_re) expect_data = model[next_raddr];
      expect_valid = next_re;
      if (next_we) model[next_waddr] = next_wdata;
      we    <= next_we;
      re    <= next_re;
      waddr <= next_waddr;
      raddr <= next_raddr;
      wdata <= next_wdata;
      step++;
      if (step > DEPTH + CYCLES + 4) done = 1'b1;
    end
  end

  // Read data one cycle after the address
  always @(negedge clk) begin
    if (check_valid && !done) begin
      checks++;
      if (rdata !== check_data) begin
        errors++;
        if (errors < 5) $error("1r1w %0dx%0d: read %h, want %h", DEPTH, WIDTH, rdata, check_data);
      end
    end
  end

endmodule
