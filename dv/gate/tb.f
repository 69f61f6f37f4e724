+define+AR_GATE_NETLIST
rtl/pkg/ar_pkg.sv
-f rtl/mem/ar_ram_models.f
dv/gate/ar_gate_reset_check.sv
dv/gate/ar_gate_bind.sv
dv/top/ar_tb_pkg.sv
dv/top/tb_top.sv
