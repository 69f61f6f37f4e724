# Quad answer merge unit test
TESTS += emq_merge
emq_merge_FILES := dv/unit/emq_merge/files.f
emq_merge_TOP := ar_emq_merge_tb
emq_merge_DUT := ar_emq_merge
emq_merge_SEEDS := 1 2 3
emq_merge_PLUSARGS = +seed=$(2)
emq_merge_TIMEOUT := 300
