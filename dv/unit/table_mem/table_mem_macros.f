+define+SYNTHESIS
-f rtl/mem/ar_ram_models.f
-f dv/unit/table_mem/table_mem.f
