# ACL pipeline and hit counters
TESTS += acl
acl_FILES := dv/unit/acl/files.f
acl_TOP := ar_acl_tb
acl_DUT := ar_acl_tb_dut
acl_SEEDS := $(shell cat dv/tests/cases/acl/unit.seeds)
acl_TIMEOUT := 900
