// Search read port of one lookup RAM
interface ar_rd_if #(
    parameter int unsigned ADDR_BITS = 16,
    parameter int unsigned DATA_BITS = 512
);
  logic                 en;
  logic [ADDR_BITS-1:0] addr;
  logic [DATA_BITS-1:0] data;
  logic                 sbe;
  logic                 dbe;

  modport req(output en, output addr, input data, input sbe, input dbe);
  modport mem(input en, input addr, output data, output sbe, output dbe);
endinterface
