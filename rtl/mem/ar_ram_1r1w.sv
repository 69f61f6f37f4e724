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

  localparam ar_ram_pkg::grid_t GRID = ar_ram_pkg::cheapest_grid(
      DEPTH, WIDTH, NUM_MACROS, MACRO_DEPTH, MACRO_WIDTH, MACRO_COST
  );
  localparam int unsigned TILE_AW = GRID.tile_aw;
  localparam int unsigned TILE_WIDTH = GRID.tile_width;
  localparam int unsigned ROW_W = GRID.row_w;
  localparam int unsigned ROW_BITS = GRID.cols * TILE_WIDTH;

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
    logic [ROW_BITS-1:0] padded_wdata;
    logic [GRID.rows-1:0][ROW_BITS-1:0] tile_rdata;

    assign tile_waddr   = TILE_AW'(waddr);
    assign tile_raddr   = TILE_AW'(raddr);
    assign padded_wdata = ROW_BITS'(wdata);
    assign write_row    = (GRID.rows > 1) ? ROW_W'(waddr >> TILE_AW) : '0;
    assign read_row     = (GRID.rows > 1) ? ROW_W'(raddr >> TILE_AW) : '0;

    // Every macro has the same ports, only its name changes with the choice
    `define AR_RAM_1R1W_MACRO(NAME) \
    NAME u_macro ( \
        .rclk     (clk), \
        .wclk     (clk), \
        .ren_in   (ren), \
        .raddr_in (tile_raddr), \
        .rdata_out(rd), \
        .wen_in   (wen), \
        .waddr_in (tile_waddr), \
        .wdata_in (wd), \
        .wmask_in ('1) \
    );

    for (genvar tile_row = 0; tile_row < GRID.rows; tile_row++) begin : g_row
      logic wen;
      logic ren;

      assign wen = we && write_row == ROW_W'(tile_row);
      assign ren = re && read_row == ROW_W'(tile_row);

      for (genvar tile_col = 0; tile_col < GRID.cols; tile_col++) begin : g_col
        logic [TILE_WIDTH-1:0] wd;
        logic [TILE_WIDTH-1:0] rd;

        assign wd = padded_wdata[tile_col*TILE_WIDTH+:TILE_WIDTH];
        assign tile_rdata[tile_row][tile_col*TILE_WIDTH+:TILE_WIDTH] = rd;

        case (GRID.macro)
          0: begin : g_128x64
            `AR_RAM_1R1W_MACRO(fakeregfile_128x64)
          end
          1: begin : g_64x64
            `AR_RAM_1R1W_MACRO(fakeregfile_64x64)
          end
          default:
          begin : g_32x46
            `AR_RAM_1R1W_MACRO(fakeregfile_32x46)
          end
        endcase
      end
    end

    `undef AR_RAM_1R1W_MACRO

    // The read data comes straight from the macros, only the tile choice is held
    ar_ram_tile_read #(
        .WIDTH   (WIDTH),
        .ROWS    (GRID.rows),
        .ROW_W   (ROW_W),
        .ROW_BITS(ROW_BITS)
    ) u_read (
        .clk       (clk),
        .take      (re),
        .row       (read_row),
        .tile_rdata(tile_rdata),
        .rdata     (rdata)
    );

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
