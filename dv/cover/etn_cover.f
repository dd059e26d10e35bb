dv/cover/etn_top_cover.sv
dv/cover/etn_bin_lane_cover.sv
dv/cover/etn_spy_capture_cover.sv
dv/cover/etn_playback_cover.sv
dv/cover/etn_bank_cover.sv
dv/cover/etn_parity_cover.sv
