// Packed copy of a 1R1W RAM array for the proof harnesses
module ar_ram_1r1w_view_fv #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64
) (
    input logic [WIDTH-1:0] mem[DEPTH]
);

  logic [DEPTH-1:0][WIDTH-1:0] words;

  for (genvar word = 0; word < DEPTH; word++) begin : g_word
    assign words[word] = mem[word];
  end

endmodule

bind ar_ram_1r1w ar_ram_1r1w_view_fv #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_view (.mem(mem));
