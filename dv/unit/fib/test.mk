# Result builder and FIB resolver, once with each unit starting from random state
TESTS += fib fib_merge

fib_FILES := dv/unit/fib/files.f
fib_CXX := dv/unit/fib/fib_model.cpp dv/unit/fib/fib_tables.cpp
fib_CXX_INCLUDES := dv/unit/fib
fib_TOP := ar_fib_tb
fib_DUT := ar_fib_resolver
fib_SEEDS := 1 2 3

fib_merge_FILES := $(fib_FILES)
fib_merge_CXX := $(fib_CXX)
fib_merge_CXX_INCLUDES := $(fib_CXX_INCLUDES)
fib_merge_TOP := $(fib_TOP)
fib_merge_DUT := ar_result_builder
fib_merge_SEEDS := 4 5
