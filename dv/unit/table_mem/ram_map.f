rtl/mem/ar_ram_pkg.sv
rtl/mem/ar_ram_tile_read.sv
rtl/mem/ar_ram_sp.sv
rtl/mem/ar_ram_1r1w.sv
dv/unit/table_mem/tb_ram_sp_shape.sv
dv/unit/table_mem/tb_ram_1r1w_shape.sv
dv/unit/table_mem/tb_ram_map.sv
