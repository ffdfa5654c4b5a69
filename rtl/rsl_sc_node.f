rtl/rsl_pkg.sv
rtl/rsl_sc_node.sv
