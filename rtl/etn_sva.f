rtl/sva/etn_axi_port_sva.sv
rtl/sva/etn_bank_owner_sva.sv
rtl/sva/etn_bin_bank_sva.sv
rtl/sva/etn_bin_lane_sva.sv
rtl/sva/etn_binning_sva.sv
rtl/sva/etn_cut_queue_sva.sv
rtl/sva/etn_decision_sva.sv
rtl/sva/etn_engine_sva.sv
rtl/sva/etn_event_in_sva.sv
rtl/sva/etn_fifo_sva.sv
rtl/sva/etn_latency_seq_sva.sv
rtl/sva/etn_model_bank_sva.sv
rtl/sva/etn_model_loader_sva.sv
rtl/sva/etn_playback_sva.sv
rtl/sva/etn_regs_sva.sv
rtl/sva/etn_score_reduce_sva.sv
rtl/sva/etn_spy_sva.sv
rtl/sva/etn_tree_level_sva.sv
rtl/sva/etn_write_pairing.sv
