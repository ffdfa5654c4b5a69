rtl/rsl_pkg.sv
rtl/rsl_polar_pkg.sv
rtl/rsl_sc_node_seq.sv
rtl/rsl_sc_frame_walk.sv
rtl/rsl_sc_frame_sort.sv
rtl/rsl_sc_frame_metric.sv
rtl/rsl_sc_frame.sv
