// Pending table operation of one RAM or register group
module ar_tmem_pend
  import ar_pkg::*;
#(
    parameter int unsigned ADDR_BITS = 10,
    parameter int unsigned DATA_W = 72
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 load,
    input  logic                 load_read,
    input  logic [ADDR_BITS-1:0] load_addr,
    input  logic [  COUNT_W-1:0] load_count_m1,
    input  logic [   DATA_W-1:0] load_data,
    input  logic                 free,
    output logic                 valid,
    output logic                 go,
    output logic                 read,
    output logic [ADDR_BITS-1:0] addr,
    output logic [   DATA_W-1:0] data
);

  logic [COUNT_W-1:0] left_q;

  assign go = valid && free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= 1'b0;
    end else if (load) begin
      valid <= 1'b1;
    end else if (go && left_q == '0) begin
      valid <= 1'b0;
    end
  end

  // An empty register takes the offered operation in every cycle, so that the load decision
  // only reaches the valid bit. A fill walks its run one word per free cycle.
  always_ff @(posedge clk) begin
    if (!valid) begin
      read   <= load_read;
      addr   <= load_addr;
      left_q <= load_count_m1;
      data   <= load_data;
    end else if (go) begin
      addr   <= addr + 1'b1;
      left_q <= left_q - 1'b1;
    end
  end

endmodule
