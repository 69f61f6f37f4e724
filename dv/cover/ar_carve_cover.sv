// Test plan cover point of the carve map, in each lane
module ar_carve_cover
  import ar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_COLS-1:0][CARVE_W-1:0] carve,
    input logic                             write,
    input logic [$clog2(NUM_COLS)-1:0]      write_addr,
    input logic [CARVE_W-1:0]               write_data
);

  // A carve word holds nothing but the owners of its banks, so any changed bit moves a bank
  // to another owner
  c_carve_owner_change :
  cover property (@(posedge clk) disable iff (!rst_n) write && write_data != carve[write_addr]);

endmodule

bind ar_tmem_cfg_small ar_carve_cover u_carve_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .carve     (carve),
    .write     (carve_write),
    .write_addr(carve_write_addr),
    .write_data(carve_write_data)
);
