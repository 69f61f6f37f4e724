dv/cover/ar_top_cover.sv
dv/cover/ar_lpm_cover.sv
dv/cover/ar_scrub_cover.sv
dv/cover/ar_rpf_cover.sv
dv/cover/ar_rpf_walk_cover.sv
dv/cover/ar_rpf_action_cover.sv
dv/cover/ar_carve_cover.sv
