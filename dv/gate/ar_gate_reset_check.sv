// Known control outputs after reset, for a netlist started from unknown values
module ar_gate_reset_check
  import ar_pkg::*;
#(
    parameter int unsigned CHECK_CYCLES = 256
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_LANES-1:0] key_ready,
    input logic [NUM_LANES-1:0] res_valid,
    input logic                 upd_tready,
    input logic                 live_ready,
    input logic                 s_axil_awready,
    input logic                 s_axil_wready,
    input logic                 s_axil_bvalid,
    input logic                 s_axil_arready,
    input logic                 s_axil_rvalid,
    input logic                 irq
);

  // Checker state starts at zero, only the netlist starts from x
  logic        reset_seen;
  int unsigned cycles_checked;

  initial begin
    reset_seen = 1'b0;
    cycles_checked = 0;
  end

  // Window after the first reset
  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      reset_seen <= 1'b1;
    end else if (reset_seen && cycles_checked < CHECK_CYCLES) begin
      cycles_checked <= cycles_checked + 1;
      if (cycles_checked + 1 == CHECK_CYCLES) begin
        $display("ar_gate_reset_check: control outputs known for %0d cycles after reset",
                 CHECK_CYCLES);
      end
    end
  end

  assert property (@(posedge clk) rst_n === 1'b1 && reset_seen && cycles_checked < CHECK_CYCLES
                   |-> !$isunknown(
      {
        key_ready,
        res_valid,
        upd_tready,
        live_ready,
        s_axil_awready,
        s_axil_wready,
        s_axil_bvalid,
        s_axil_arready,
        s_axil_rvalid,
        irq
      }
  ))
  else
    $error(
        "ar_gate_reset_check: unknown control output %0d cycles after reset: key_ready %b res_valid %b upd_tready %b live_ready %b awready %b wready %b bvalid %b arready %b rvalid %b irq %b",
        cycles_checked,
        key_ready,
        res_valid,
        upd_tready,
        live_ready,
        s_axil_awready,
        s_axil_wready,
        s_axil_bvalid,
        s_axil_arready,
        s_axil_rvalid,
        irq
    );

endmodule
