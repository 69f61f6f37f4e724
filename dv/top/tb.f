-f rtl/ar_top.f
-f rtl/ar_top_chk.f
dv/top/ar_tb_pkg.sv
dv/top/tb_top.sv
