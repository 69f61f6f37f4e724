// Single-port RAM wrapper, read data two cycles after the address. The word that the output
// register takes at the next edge is given too, for a reader that decodes it a cycle early.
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
    output logic [WIDTH-1:0] rdata,
    output logic [WIDTH-1:0] rdata_next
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

  localparam ar_ram_pkg::grid_t GRID = ar_ram_pkg::cheapest_grid(
      DEPTH, WIDTH, NUM_MACROS, MACRO_DEPTH, MACRO_WIDTH, MACRO_COST
  );
  localparam int unsigned TILE_AW = GRID.tile_aw;
  localparam int unsigned TILE_WIDTH = GRID.tile_width;
  localparam int unsigned ROW_W = GRID.row_w;
  localparam int unsigned ROW_BITS = GRID.cols * TILE_WIDTH;

  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] macro_q;

    always_ff @(posedge clk) begin
      if (en && we) mem[addr] <= wdata;
      if (en && !we) macro_q <= mem[addr];
      rdata <= macro_q;
    end

    assign rdata_next = macro_q;

  end else begin : g_macros

    logic [TILE_AW-1:0] tile_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_BITS-1:0] padded_wdata;
    logic [GRID.rows-1:0][ROW_BITS-1:0] tile_rdata;
    logic [WIDTH-1:0] read_data;

    assign tile_addr = TILE_AW'(addr);
    assign padded_wdata = ROW_BITS'(wdata);
    assign row = (GRID.rows > 1) ? ROW_W'(addr >> TILE_AW) : '0;

    // Every macro has the same ports, only its name changes with the choice
    `define AR_RAM_SP_MACRO(NAME) \
    NAME u_macro ( \
        .clk    (clk), \
        .ce_in  (ce), \
        .we_in  (we), \
        .addr_in(tile_addr), \
        .wd_in  (wd), \
        .rd_out (rd) \
    );

    for (genvar tile_row = 0; tile_row < GRID.rows; tile_row++) begin : g_row
      logic ce;

      assign ce = en && row == ROW_W'(tile_row);

      for (genvar tile_col = 0; tile_col < GRID.cols; tile_col++) begin : g_col
        logic [TILE_WIDTH-1:0] wd;
        logic [TILE_WIDTH-1:0] rd;

        assign wd = padded_wdata[tile_col*TILE_WIDTH+:TILE_WIDTH];
        assign tile_rdata[tile_row][tile_col*TILE_WIDTH+:TILE_WIDTH] = rd;

        case (GRID.macro)
          0: begin : g_2048x39
            `AR_RAM_SP_MACRO(fakeram7_2048x39)
          end
          1: begin : g_256x256
            `AR_RAM_SP_MACRO(fakeram7_256x256)
          end
          2: begin : g_256x128
            `AR_RAM_SP_MACRO(fakeram_256x128)
          end
          3: begin : g_256x64
            `AR_RAM_SP_MACRO(fakeram_256x64)
          end
          4: begin : g_512x8
            `AR_RAM_SP_MACRO(fakeram_512x8)
          end
          5: begin : g_32x46
            `AR_RAM_SP_MACRO(fakeram_32x46)
          end
          default:
          begin : g_64x21
            `AR_RAM_SP_MACRO(fakeram7_64x21)
          end
        endcase
      end
    end

    `undef AR_RAM_SP_MACRO

    ar_ram_tile_read #(
        .WIDTH   (WIDTH),
        .ROWS    (GRID.rows),
        .ROW_W   (ROW_W),
        .ROW_BITS(ROW_BITS)
    ) u_read (
        .clk       (clk),
        .take      (en && !we),
        .row       (row),
        .tile_rdata(tile_rdata),
        .rdata     (read_data)
    );

    always_ff @(posedge clk) begin
      rdata <= read_data;
    end

    assign rdata_next = read_data;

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

  assign rdata_next = macro_q;

  // Fault injection for tests, which XORs a stored word as it sits in the array
  task automatic flip(input int unsigned word, input logic [WIDTH-1:0] mask);
    if (word < DEPTH) mem[word] = mem[word] ^ mask;
    else $error("flip: word %0d is past the depth %0d", word, DEPTH);
  endtask

`endif

endmodule
