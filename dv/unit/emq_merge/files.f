rtl/pkg/ar_pkg.sv
rtl/update/ar_upd_pkg.sv
rtl/if/ar_emq_if.sv
rtl/em/ar_emq_merge.sv
rtl/check/ar_emq_merge_chk.sv
dv/unit/update/ar_tb_prng_pkg.sv
dv/unit/emq_merge/ar_emq_merge_tb.sv
