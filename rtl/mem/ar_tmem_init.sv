// Clear of every RAM of a lane after reset, one address of all RAMs per cycle. An all-zero
// word has all-zero check bits, so the clear writes plain zeros.
module ar_tmem_init
  import ar_pkg::*;
  import ar_tmem_pkg::*;
#(
    parameter int unsigned TABLE_SHIFT = 0,
    localparam int unsigned INIT_W = deepest_ram_log2(TABLE_SHIFT)
) (
    input  logic                clk,
    input  logic                rst_n,
    output logic [  INIT_W-1:0] addr,
    output logic [NUM_RAMS-1:0] ram_init,
    output logic                done
);

  function automatic logic in_range(int unsigned depth_log2, logic [INIT_W-1:0] word);
    return (depth_log2 >= INIT_W) || ((word >> depth_log2) == '0);
  endfunction

  logic [INIT_W-1:0] addr_next;
  logic              active_q;

  assign addr_next = addr + 1'b1;

  // Each RAM's clear enable is a register, set for the next address a cycle ahead. The enable
  // reaches every pending register of its RAM, and the address compare in front of it made the
  // path into the read register late.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      addr     <= '0;
      active_q <= 1'b1;
      done     <= 1'b0;
      ram_init <= '1;
    end else if (active_q) begin
      addr <= addr_next;
      for (int target = 0; target < NUM_RAMS; target++) begin
        ram_init[target] <= !(&addr) && in_range(ram_depth_log2(target, TABLE_SHIFT), addr_next);
      end
      if (&addr) begin
        active_q <= 1'b0;
        done     <= 1'b1;
      end
    end
  end

endmodule
