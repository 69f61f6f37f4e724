# Lane controller unit test
TESTS += lane_ctrl
lane_ctrl_FILES := dv/unit/lane_ctrl/files.f
lane_ctrl_TOP := ar_lane_ctrl_tb
lane_ctrl_DUT := ar_lane_ctrl
lane_ctrl_SEEDS := 1 2 3 4
lane_ctrl_TIMEOUT := 600
