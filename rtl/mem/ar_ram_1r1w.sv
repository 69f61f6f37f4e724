// Two-port RAM wrapper, one read and one write port, read data one cycle after the address
module ar_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             we,
    input  logic [   AW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata,
    input  logic             re,
    input  logic [   AW-1:0] raddr,
    output logic [WIDTH-1:0] rdata
);

`ifdef SYNTHESIS

  localparam int unsigned FLOP_BITS_MAX = 4096;

  // Register-file macros of the PDK, costed as in ar_ram_sp
  localparam int unsigned NUM_MACROS = 3;
  localparam ar_ram_pkg::macro_size_t MACRO_DEPTH = '{128, 64, 32, 0, 0, 0, 0, 0};
  localparam ar_ram_pkg::macro_size_t MACRO_WIDTH = '{64, 64, 46, 0, 0, 0, 0, 0};
  localparam ar_ram_pkg::macro_cost_t MACRO_COST = '{46474, 39552, 20966, 0, 0, 0, 0, 0};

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

    // A read of the address written in the same cycle returns the old word
    always_ff @(posedge clk) begin
      if (we) mem[waddr] <= wdata;
      if (re) rdata <= mem[raddr];
    end

  end else begin : g_macros


    logic [TILE_AW-1:0] tile_waddr;
    logic [TILE_AW-1:0] tile_raddr;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] read_row_q;
    logic [COLS*TILE_WIDTH-1:0] padded_wdata;
    // Rows past the last tile read as zero, so the row index never leaves the array
    logic [(1<<ROW_W)-1:0][COLS*TILE_WIDTH-1:0] tile_rdata;

    assign tile_waddr   = TILE_AW'(waddr);
    assign tile_raddr   = TILE_AW'(raddr);
    assign padded_wdata = (COLS * TILE_WIDTH)'(wdata);

    if (ROWS > 1) begin : g_rows
      assign write_row = ROW_W'(waddr >> TILE_AW);
      assign read_row  = ROW_W'(raddr >> TILE_AW);
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    for (genvar spare_row = ROWS; spare_row < (1 << ROW_W); spare_row++) begin : g_spare_row
      assign tile_rdata[spare_row] = '0;
    end

    for (genvar tile_row = 0; tile_row < ROWS; tile_row++) begin : g_row
      logic wen;
      logic ren;

      assign wen = we && write_row == ROW_W'(tile_row);
      assign ren = re && read_row == ROW_W'(tile_row);

      for (genvar tile_col = 0; tile_col < COLS; tile_col++) begin : g_col
        logic [TILE_WIDTH-1:0] wd;
        logic [TILE_WIDTH-1:0] rd;

        assign wd = padded_wdata[tile_col*TILE_WIDTH+:TILE_WIDTH];
        assign tile_rdata[tile_row][tile_col*TILE_WIDTH+:TILE_WIDTH] = rd;

        case (MACRO)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (ren),
                .raddr_in (tile_raddr),
                .rdata_out(rd),
                .wen_in   (wen),
                .waddr_in (tile_waddr),
                .wdata_in (wd),
                .wmask_in ('1)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (ren),
                .raddr_in (tile_raddr),
                .rdata_out(rd),
                .wen_in   (wen),
                .waddr_in (tile_waddr),
                .wdata_in (wd),
                .wmask_in ('1)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (ren),
                .raddr_in (tile_raddr),
                .rdata_out(rd),
                .wen_in   (wen),
                .waddr_in (tile_waddr),
                .wdata_in (wd),
                .wmask_in ('1)
            );
          end
        endcase
      end
    end

    // The read data comes straight from the macros, only the tile choice is held
    always_ff @(posedge clk) begin
      if (re) read_row_q <= read_row;
    end

    assign rdata = tile_rdata[read_row_q][WIDTH-1:0];

  end

`else

  logic [WIDTH-1:0] mem[DEPTH];

  // A read of the address written in the same cycle returns the old word
  always_ff @(posedge clk) begin
    if (we) mem[waddr] <= wdata;
    if (re) rdata <= mem[raddr];
  end

`endif

endmodule
