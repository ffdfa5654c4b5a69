rtl/rsl_pkg.sv
rtl/rsl_polar_pkg.sv
rtl/rsl_seq_pkg.sv
rtl/rsl_uci_pkg.sv
rtl/rsl_fifo.sv
rtl/rsl_ram_sp.sv
rtl/rsl_ram_1r1w.sv
rtl/rsl_code_scatter.sv
rtl/rsl_pbch_pkg.sv
rtl/rsl_pbch_code.sv
rtl/rsl_rate_history.sv
rtl/rsl_rate_recover.sv
rtl/rsl_code_frozen.sv
rtl/rsl_code_construct.sv
rtl/rsl_metric_sort.sv
rtl/rsl_crc_et_queue.sv
rtl/rsl_crc_et.sv
rtl/rsl_path_mem.sv
rtl/rsl_sc_pe_group.sv
rtl/rsl_sc_leaf.sv
rtl/rsl_sc_node.sv
rtl/rsl_sc_node_seq.sv
rtl/rsl_sc_frame_walk.sv
rtl/rsl_sc_frame_sort.sv
rtl/rsl_sc_frame_metric.sv
rtl/rsl_sc_frame.sv
rtl/rsl_sc_engine_groups.sv
rtl/rsl_sc_engine_start.sv
rtl/rsl_sc_engine_arbiter.sv
rtl/rsl_sc_engine.sv
rtl/rsl_dec_core.sv
rtl/rsl_seq_ready.sv
rtl/rsl_seq_merge.sv
rtl/rsl_seq_complete.sv
rtl/rsl_seq_hist.sv
rtl/rsl_seq_dispatch.sv
rtl/rsl_seq_table.sv
rtl/rsl_seq_dedup.sv
rtl/rsl_seq_oldest.sv
rtl/rsl_seq_uci_queue.sv
rtl/rsl_seq_check.sv
rtl/rsl_slot_seq.sv
rtl/rsl_result_writer.sv
rtl/rsl_gather_stream.sv
rtl/rsl_gather_read.sv
rtl/rsl_llr_gather.sv
rtl/rsl_host_regs.sv
rtl/rsl_host_job_reader.sv
rtl/rsl_host_res_writer.sv
rtl/rsl_host.sv
rtl/rsl_uci_crc.sv
rtl/rsl_uci_place.sv
rtl/rsl_uci_fetch.sv
rtl/rsl_uci_transform.sv
rtl/rsl_uci_front.sv
rtl/rsl_uci_walk.sv
rtl/rsl_uci_stream.sv
rtl/rsl_uci_back.sv
rtl/rsl_uci_enc.sv
rtl/rsl_top.sv
