# Table memory unit tests
TESTS += secded ram_map ram_map_macros table_mem table_mem_macros

secded_FILES := dv/unit/table_mem/secded.f
secded_TOP := tb_secded
secded_DUT := ar_secded_dec
secded_SEEDS := $(shell cat dv/tests/cases/table_mem/secded.seeds)
# The run rules expand PLUSARGS where $(2) is the seed
secded_PLUSARGS = +seed=$(2)

ram_map_FILES := dv/unit/table_mem/ram_map.f
ram_map_TOP := tb_ram_map
ram_map_DUT := ar_ram_sp
ram_map_SEEDS := $(shell cat dv/tests/cases/table_mem/ram_map.seeds)
ram_map_PLUSARGS = +seed=$(2)

ram_map_macros_FILES := dv/unit/table_mem/ram_map_macros.f
ram_map_macros_TOP := tb_ram_map
ram_map_macros_DUT := ar_ram_sp
ram_map_macros_SEEDS := $(shell cat dv/tests/cases/table_mem/ram_map.seeds)
ram_map_macros_PLUSARGS = +seed=$(2)

table_mem_FILES := dv/unit/table_mem/table_mem.f
table_mem_TOP := tb_table_mem
table_mem_DUT := ar_table_mem
table_mem_SEEDS := $(shell cat dv/tests/cases/table_mem/unit.seeds)
table_mem_PLUSARGS = +seed=$(2)

table_mem_macros_FILES := dv/unit/table_mem/table_mem_macros.f
table_mem_macros_TOP := tb_table_mem
table_mem_macros_DUT := ar_table_mem
table_mem_macros_SEEDS := $(shell cat dv/tests/cases/table_mem/macros.seeds)
table_mem_macros_PLUSARGS = +seed=$(2)

# Directed case: a commit write waiting for its slot holds the moves to all four
# exact-match tables
TESTS += table_mem_em_hold
table_mem_em_hold_FILES := dv/unit/table_mem/table_mem.f
table_mem_em_hold_TOP := tb_table_mem
table_mem_em_hold_DUT := ar_table_mem
table_mem_em_hold_SEEDS := $(shell cat dv/tests/cases/table_mem/unit.seeds)
table_mem_em_hold_PLUSARGS = +seed=$(2) +case=em_hold

# Verilator builds at -O1 where others take -O0. The first seed of table_mem ran
# 65 s at -O1 and 428 s at -O0, and build and run together took 428 s of CPU time
# against 566 s. For table_mem_macros these were 70 s and 454 s, and 306 s against
# 430 s.
table_mem_VERILATOR_OPT := -O1
table_mem_em_hold_VERILATOR_OPT := -O1
table_mem_scrub_pass_VERILATOR_OPT := -O1
table_mem_macros_VERILATOR_OPT := -O1

# Directed case: one whole scrub pass with a stop halfway, then the start of the next
TESTS += table_mem_scrub_pass
table_mem_scrub_pass_FILES := dv/unit/table_mem/table_mem.f
table_mem_scrub_pass_TOP := tb_table_mem
table_mem_scrub_pass_DUT := ar_table_mem
table_mem_scrub_pass_SEEDS := $(shell cat dv/tests/cases/table_mem/unit.seeds)
table_mem_scrub_pass_PLUSARGS = +seed=$(2) +case=scrub_pass

# Directed case: wave writes to exact-match words between their scrub read and write-back
TESTS += table_mem_scrub_wave
table_mem_scrub_wave_FILES := dv/unit/table_mem/table_mem.f
table_mem_scrub_wave_TOP := tb_table_mem
table_mem_scrub_wave_DUT := ar_table_mem
table_mem_scrub_wave_SEEDS := $(shell cat dv/tests/cases/table_mem/unit.seeds)
table_mem_scrub_wave_PLUSARGS = +seed=$(2) +case=scrub_wave
table_mem_scrub_wave_VERILATOR_OPT := -O1
