// A lane's operation queue keeps its operations in a two-port RAM and fetches
// ahead into a two-entry output buffer, so the head is always a register and
// the lane can take one operation per cycle. Room counts only the RAM, whose
// fill bounds the queue.
module ar_op_queue
  import ar_pkg::*;
#(
    parameter  int unsigned DEPTH = 128,
    localparam int unsigned PTR_W = $clog2(DEPTH)
) (
    input  logic clk,
    input  logic rst_n,
    input  logic push,
    input  op_t  push_op,
    output logic room,
    output logic out_valid,
    output op_t  out_op,
    input  logic out_ready
);

  localparam int unsigned OP_W = $bits(op_t);
  localparam int unsigned OUT_DEPTH = 2;

  logic [    PTR_W-1:0] write_ptr;
  logic [    PTR_W-1:0] read_ptr;
  logic [      PTR_W:0] ram_count;
  logic                 fetch;
  logic                 fetch_q;
  logic [     OP_W-1:0] ram_data;

  op_t  [OUT_DEPTH-1:0] out_buffer;
  logic                 out_head;
  logic                 out_tail;
  logic [          1:0] out_count;
  logic                 pop;

  assign room  = ram_count < (PTR_W + 1)'(DEPTH);
  assign pop   = out_valid && out_ready;

  // Fetch while the output buffer has a free entry after this cycle
  assign fetch = ram_count != '0 && (2'(out_count) + 2'(fetch_q) - 2'(pop)) < 2'(OUT_DEPTH);

  ar_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(OP_W)
  ) u_ram (
      .clk  (clk),
      .we   (push),
      .waddr(write_ptr),
      .wdata(push_op),
      .re   (fetch),
      .raddr(read_ptr),
      .rdata(ram_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      ram_count <= '0;
      fetch_q   <= 1'b0;
      out_head  <= 1'b0;
      out_tail  <= 1'b0;
      out_count <= '0;
    end else begin
      if (push) write_ptr <= write_ptr + 1'b1;
      if (fetch) read_ptr <= read_ptr + 1'b1;
      ram_count <= ram_count + (PTR_W + 1)'(push) - (PTR_W + 1)'(fetch);
      fetch_q   <= fetch;
      if (fetch_q) out_tail <= !out_tail;
      if (pop) out_head <= !out_head;
      out_count <= out_count + 2'(fetch_q) - 2'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_q) out_buffer[out_tail] <= op_t'(ram_data);
  end

  assign out_valid = out_count != '0;
  assign out_op = out_buffer[out_head];

endmodule
