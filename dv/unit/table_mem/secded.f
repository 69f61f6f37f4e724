rtl/pkg/ar_pkg.sv
rtl/mem/ar_tmem_pkg.sv
rtl/mem/ar_secded_enc.sv
rtl/mem/ar_secded_dec.sv
dv/unit/table_mem/tb_secded_width.sv
dv/unit/table_mem/tb_secded.sv
