// Known control outputs after reset, for a netlist started from unknown values,
// bound into the netlist's ar_top
module ar_gate_reset_check
  import ar_pkg::*;
#(
    parameter int unsigned TABLE_SHIFT  = 0,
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

  localparam int unsigned ControlWidth = 2 * NUM_LANES + 8;

  logic                           unit_rst_n;
  logic                           reset_seen;
  int unsigned                    cycles_checked;
  logic        [ControlWidth-1:0] control;

  // Checker state starts at zero, only the netlist starts from x
  initial begin
    reset_seen = 1'b0;
    cycles_checked = 0;
  end

  // The netlist is built for one table size only
  initial begin
    if (TABLE_SHIFT != `AR_NETLIST_TABLE_SHIFT) begin
      $fatal(1, "ar_gate_reset_check: the testbench asks for TABLE_SHIFT %0d, the netlist has %0d",
             TABLE_SHIFT, `AR_NETLIST_TABLE_SHIFT);
    end
  end

  // The units take rst_n through a register, so the window follows a copy of it
  always @(posedge clk) begin
    unit_rst_n <= rst_n;
  end

  // Window after the first reset
  always @(posedge clk) begin
    if (unit_rst_n === 1'b0) begin
      reset_seen <= 1'b1;
    end else if (reset_seen && cycles_checked < CHECK_CYCLES) begin
      cycles_checked <= cycles_checked + 1;
      if (cycles_checked + 1 == CHECK_CYCLES) begin
        $display("ar_gate_reset_check: control outputs known for %0d cycles after reset",
                 CHECK_CYCLES);
      end
    end
  end

  assign control = {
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
  };

  assert property (@(posedge clk) unit_rst_n === 1'b1 && reset_seen && cycles_checked < CHECK_CYCLES
                   |-> !$isunknown(
      control
  ))
  else
    $error(
        {
          "ar_gate_reset_check: unknown control output %0d cycles after reset: ",
          "{key_ready, res_valid, upd_tready, live_ready, awready, wready, bvalid, arready, ",
          "rvalid, irq} = %b"
        },
        cycles_checked,
        control
    );

endmodule
