rtl/pkg/ar_pkg.sv
rtl/mem/ar_tmem_pkg.sv
rtl/if/ar_rd_if.sv
rtl/if/ar_slot_if.sv
rtl/if/ar_op_if.sv
rtl/if/ar_rdret_if.sv
rtl/if/ar_wave_if.sv
rtl/if/ar_cfg_if.sv
rtl/if/ar_emq_if.sv
rtl/if/ar_stash_op_if.sv
rtl/if/ar_count_if.sv
rtl/mem/ar_ram_pkg.sv
rtl/mem/ar_ram_tile_read.sv
rtl/mem/ar_ram_sp.sv
rtl/mem/ar_secded_enc.sv
rtl/mem/ar_secded_dec.sv
rtl/mem/ar_tmem_pend.sv
rtl/mem/ar_tmem_ram.sv
rtl/mem/ar_tmem_table.sv
rtl/mem/ar_tmem_copies.sv
rtl/mem/ar_tmem_column.sv
rtl/mem/ar_tmem_fib.sv
rtl/mem/ar_tmem_rpf.sv
rtl/mem/ar_tmem_port.sv
rtl/mem/ar_tmem_cfg_regs.sv
rtl/mem/ar_tmem_cfg_small.sv
rtl/mem/ar_tmem_cfg.sv
rtl/mem/ar_tmem_wave.sv
rtl/mem/ar_tmem_encode.sv
rtl/mem/ar_tmem_decode.sv
rtl/mem/ar_tmem_dispatch.sv
rtl/mem/ar_tmem_quad.sv
rtl/mem/ar_tmem_read.sv
rtl/mem/ar_tmem_scrub.sv
rtl/mem/ar_tmem_report.sv
rtl/mem/ar_tmem_init.sv
rtl/mem/ar_table_mem.sv
rtl/check/ar_table_mem_chk.sv
rtl/check/ar_tmem_column_chk.sv
dv/unit/table_mem/tb_table_mem.sv
