// Read port stand-in for one FIB table: data and flags two cycles after en
// DPI values are 32-bit ints, of which the fields use only the low bits.
// verilator lint_off UNUSEDSIGNAL
module ar_fib_tb_port #(
    parameter int unsigned TABLE = 0,
    parameter int unsigned DATA_BITS = 64,
    parameter longint unsigned NOISE_SEED = 64'h9E37_79B9_7F4A_7C15
) (
    input logic        clk,
          ar_rd_if.mem port
);

  localparam int unsigned PARTS = (DATA_BITS + 63) / 64;

  import "DPI-C" function void fib_table_read(
    input int unsigned table_index,
    input int unsigned address,
    input int unsigned part,
    output longint unsigned word,
    output int unsigned dbe
  );

  logic                            en_q;
  logic            [         31:0] addr_q;
  logic            [DATA_BITS-1:0] data_q;
  logic                            dbe_q;
  logic                            sbe_q;
  longint unsigned                 noise;

  // Data of a cycle without a read is noise, so a stage that uses it is caught
  function automatic longint unsigned next_noise(longint unsigned state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  initial noise = NOISE_SEED;

  always @(posedge clk) begin
    longint unsigned word;
    int unsigned dbe;
    logic [64*PARTS-1:0] wide;
    en_q   <= port.en;
    addr_q <= 32'(port.addr);
    noise  <= next_noise(noise);
    if (en_q) begin
      for (int part = 0; part < PARTS; part++) begin
        fib_table_read(TABLE, addr_q, part, word, dbe);
        wide[64*part+:64] = word;
      end
      data_q <= DATA_BITS'(wide);
      dbe_q  <= dbe[0];
    end else begin
      for (int part = 0; part < PARTS; part++) wide[64*part+:64] = noise ^ 64'(part);
      data_q <= DATA_BITS'(wide);
      dbe_q  <= noise[40];
    end
    sbe_q <= noise[41];
  end

  assign port.data = data_q;
  assign port.dbe  = dbe_q;
  assign port.sbe  = sbe_q;

endmodule

// verilator lint_on UNUSEDSIGNAL
