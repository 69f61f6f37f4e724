// Single-port RAM wrapper, read data two cycles after the address
module ar_ram_sp #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

`ifdef SYNTHESIS

  localparam int unsigned FLOP_BITS_MAX = 4096;

  // Single-port macros of the PDK. The cost is the footprint with a 2 um halo on every side,
  // in units of 0.01 um2.
  localparam int unsigned NUM_MACROS = 7;
  localparam ar_ram_pkg::macro_size_t MACRO_DEPTH = '{2048, 256, 256, 256, 512, 32, 64, 0};
  localparam ar_ram_pkg::macro_size_t MACRO_WIDTH = '{39, 256, 128, 64, 8, 46, 21, 0};
  localparam ar_ram_pkg::macro_cost_t MACRO_COST = '{
      415070,
      327800,
      182336,
      95312,
      37628,
      15322,
      14455,
      0
  };

  localparam int unsigned MACRO = ar_ram_pkg::cheapest_macro(
      DEPTH, WIDTH, NUM_MACROS, MACRO_DEPTH, MACRO_WIDTH, MACRO_COST
  );
  localparam int unsigned TILE_DEPTH = MACRO_DEPTH[MACRO];
  localparam int unsigned TILE_WIDTH = MACRO_WIDTH[MACRO];
  localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] macro_q;

    always_ff @(posedge clk) begin
      if (en && we) mem[addr] <= wdata;
      if (en && !we) macro_q <= mem[addr];
      rdata <= macro_q;
    end

  end else begin : g_macros


    logic [TILE_AW-1:0] tile_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] read_row_q;
    logic [COLS*TILE_WIDTH-1:0] padded_wdata;
    // Rows past the last tile read as zero, so the row index never leaves the array
    logic [(1<<ROW_W)-1:0][COLS*TILE_WIDTH-1:0] tile_rdata;

    assign tile_addr = TILE_AW'(addr);
    assign padded_wdata = (COLS * TILE_WIDTH)'(wdata);

    if (ROWS > 1) begin : g_rows
      assign row = ROW_W'(addr >> TILE_AW);
    end else begin : g_one_row
      assign row = '0;
    end

    for (genvar spare_row = ROWS; spare_row < (1 << ROW_W); spare_row++) begin : g_spare_row
      assign tile_rdata[spare_row] = '0;
    end

    for (genvar tile_row = 0; tile_row < ROWS; tile_row++) begin : g_row
      logic ce;

      assign ce = en && row == ROW_W'(tile_row);

      for (genvar tile_col = 0; tile_col < COLS; tile_col++) begin : g_col
        logic [TILE_WIDTH-1:0] wd;
        logic [TILE_WIDTH-1:0] rd;

        assign wd = padded_wdata[tile_col*TILE_WIDTH+:TILE_WIDTH];
        assign tile_rdata[tile_row][tile_col*TILE_WIDTH+:TILE_WIDTH] = rd;

        case (MACRO)
          0: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          2: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          3: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          4: begin : g_512x8
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          5: begin : g_32x46
            fakeram_32x46 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          default:
          begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
        endcase
      end
    end

    // The macro output holds the last read, the row of that read picks the tile
    always_ff @(posedge clk) begin
      if (en && !we) read_row_q <= row;
      rdata <= tile_rdata[read_row_q][WIDTH-1:0];
    end

  end

`else

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] macro_q;

  // A plain always block, because the flip task below writes the array too
  always @(posedge clk) begin
    if (en && we) mem[addr] <= wdata;
    if (en && !we) macro_q <= mem[addr];
    rdata <= macro_q;
  end

  // Fault injection for tests, which XORs a stored word as it sits in the array
  task automatic flip(input int unsigned word, input logic [WIDTH-1:0] mask);
    if (word < DEPTH) mem[word] = mem[word] ^ mask;
    else $error("flip: word %0d is past the depth %0d", word, DEPTH);
  endtask

`endif

endmodule
