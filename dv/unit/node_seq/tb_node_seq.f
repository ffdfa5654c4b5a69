rtl/rsl_pkg.sv
rtl/rsl_sc_node_seq.sv
dv/unit/node_seq/tb_node_seq.sv
