// First-word-fall-through FIFO on a 1R1W RAM with a three-entry head stage.
// A pushed word reaches the head the cycle after its push, and the stage
// refills from the RAM fast enough to pop one word every cycle. Words bypass
// the RAM while it is empty and the stage has room. The RAM enables depend
// on registers and on push only, never on pop or pass, so a late pop decision
// stays off the macro pins.
module ar_lane_fifo #(
    parameter  int unsigned DEPTH   = 32,
    parameter  int unsigned WIDTH   = 64,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    // The pushed word goes straight to the consumer and is not stored. This
    // is only allowed while the FIFO is empty.
    input  logic               pass,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic               head_valid,
    output logic [  WIDTH-1:0] head_data,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned STAGE = 3;

  logic [AW-1:0] write_ptr;
  logic [AW-1:0] read_ptr;
  logic [AW:0] ram_count;
  logic ram_empty;
  logic ram_write;
  logic ram_read;
  logic [WIDTH-1:0] ram_data;
  logic in_flight;

  logic [STAGE-1:0][WIDTH-1:0] stage;
  logic [1:0] stage_count;
  logic [1:0] kept;
  logic room;
  logic store;
  logic stage_push;
  logic [WIDTH-1:0] first_in;

  // Room is judged before this cycle's pop, which leaves pop and pass out of
  // the RAM enables. A pass only happens while everything is empty, where
  // room is always true, so ram_write needs no pass term.
  assign ram_empty = (ram_count == '0);
  assign room = ({1'b0, stage_count} + 3'(in_flight)) < 3'(STAGE);
  assign ram_write = push && !(ram_empty && room);
  assign ram_read = !ram_empty && room;
  assign store = push && !pass;
  assign stage_push = store && ram_empty && room;

  assign kept = stage_count - 2'(pop);
  assign head_valid = (stage_count != '0);
  assign head_data = stage[0];
  assign first_in = in_flight ? ram_data : push_data;

  ar_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .we   (ram_write),
      .waddr(write_ptr),
      .wdata(push_data),
      .re   (ram_read),
      .raddr(read_ptr),
      .rdata(ram_data)
  );

  // Pointers and counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      ram_count <= '0;
      in_flight <= 1'b0;
      stage_count <= '0;
      count <= '0;
    end else begin
      if (ram_write) write_ptr <= write_ptr + 1'b1;
      if (ram_read) read_ptr <= read_ptr + 1'b1;
      ram_count <= ram_count + (AW + 1)'(ram_write) - (AW + 1)'(ram_read);
      in_flight <= ram_read;
      stage_count <= kept + 2'(in_flight) + 2'(stage_push);
      count <= count + COUNT_W'(store) - COUNT_W'(pop);
    end
  end

  // Head stage, older words first: what is kept, the RAM word, then the push
  always_ff @(posedge clk) begin
    for (int i = 0; i < STAGE; i++) begin
      if (2'(i) < kept) begin
        if (pop && i < STAGE - 1) stage[i] <= stage[i+1];
      end else if (2'(i) == kept) begin
        if (in_flight || stage_push) stage[i] <= first_in;
      end else if (2'(i) == kept + 2'd1) begin
        if (in_flight && stage_push) stage[i] <= push_data;
      end
    end
  end

endmodule
