rtl/etn_pkg.sv
rtl/etn_time_if.sv
rtl/etn_feat_if.sv
rtl/etn_meta_if.sv
rtl/etn_bin_if.sv
rtl/etn_bank_if.sv
rtl/etn_leaf_if.sv
rtl/etn_score_if.sv
rtl/etn_word_if.sv
rtl/etn_load_if.sv
rtl/etn_model_bank_if.sv
rtl/etn_csr_if.sv
rtl/etn_axi_rd_if.sv
rtl/etn_axi_wr_if.sv
rtl/etn_play_if.sv
rtl/etn_ram_sp.sv
rtl/etn_ram_1r1w.sv
rtl/etn_clock_gate.sv
rtl/etn_fifo.sv
rtl/etn_event_in.sv
rtl/etn_bin_lane.sv
rtl/etn_cut_queue.sv
rtl/etn_binning.sv
rtl/etn_bin_bank.sv
rtl/etn_and_or3.sv
rtl/etn_bin_select.sv
rtl/etn_tree_level.sv
rtl/etn_engine.sv
rtl/etn_score_reduce.sv
rtl/etn_decision.sv
rtl/etn_latency_seq.sv
rtl/etn_crc32.sv
rtl/etn_model_loader.sv
rtl/etn_spy_capture.sv
rtl/etn_spy_writer.sv
rtl/etn_spy.sv
rtl/etn_playback.sv
rtl/etn_axi_port.sv
rtl/etn_axil_sub.sv
rtl/etn_regs.sv
rtl/etn_top.sv
