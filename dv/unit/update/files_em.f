-f dv/unit/update/files.f
dv/unit/cuckoo/ar_cuckoo_tb_pkg.sv
dv/unit/update/ar_upd_em_tb.sv
