// Read side of a tiled RAM wrapper: the row of the last read picks its tile row
module ar_ram_tile_read #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned ROWS = 1,
    parameter int unsigned ROW_W = 1,
    parameter int unsigned ROW_BITS = 64
) (
    input  logic                           clk,
    input  logic                           take,
    input  logic [ROW_W-1:0]               row,
    input  logic [ ROWS-1:0][ROW_BITS-1:0] tile_rdata,
    output logic [WIDTH-1:0]               rdata
);

  logic [ROW_W-1:0] read_row_q;

  // Rows past the last tile read as zero, so the row index never leaves the array
  logic [(1<<ROW_W)-1:0][ROW_BITS-1:0] padded_rdata;

  assign padded_rdata = ((1 << ROW_W) * ROW_BITS)'(tile_rdata);

  // The macro output holds the last read, so the row is held with it
  always_ff @(posedge clk) begin
    if (take) read_row_q <= row;
  end

  assign rdata = padded_rdata[read_row_q][WIDTH-1:0];

endmodule
