rtl/rsl_pkg.sv
rtl/rsl_polar_pkg.sv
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
