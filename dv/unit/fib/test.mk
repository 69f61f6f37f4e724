# Result builder and FIB resolver, once with each unit starting from random state
TESTS += fib fib_merge

fib_FILES := dv/unit/fib/files.f
fib_CXX := dv/unit/fib/fib_model.cpp dv/unit/fib/fib_tables.cpp
fib_CXX_INCLUDES := dv/unit/fib
fib_TOP := ar_fib_tb
fib_DUT := ar_fib_resolver
fib_SEEDS := $(shell cat dv/tests/cases/fib/walk.seeds)

fib_merge_FILES := $(fib_FILES)
fib_merge_CXX := $(fib_CXX)
fib_merge_CXX_INCLUDES := $(fib_CXX_INCLUDES)
fib_merge_TOP := $(fib_TOP)
fib_merge_DUT := ar_result_builder
fib_merge_SEEDS := $(shell cat dv/tests/cases/fib/merge.seeds)

# Flow moves in a 64-member group as members die and come back
TESTS += fib_frr
fib_frr_FILES := $(fib_FILES)
fib_frr_CXX := $(fib_CXX)
fib_frr_CXX_INCLUDES := $(fib_CXX_INCLUDES)
fib_frr_TOP := $(fib_TOP)
fib_frr_DUT := ar_fib_resolver
fib_frr_SEEDS := $(shell cat dv/tests/cases/fib/frr.seeds)
fib_frr_PLUSARGS := +frr

# Liveness map and failover log
TESTS += fib_live
fib_live_FILES := dv/unit/fib/live_files.f
fib_live_TOP := ar_live_tb
fib_live_DUT := ar_live_map
fib_live_SEEDS := $(shell cat dv/tests/cases/fib/live.seeds)
