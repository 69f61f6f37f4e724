dv/cover/ar_top_cover.sv
dv/cover/ar_lpm_cover.sv
dv/cover/ar_scrub_cover.sv
