rtl/rsl_pkg.sv
rtl/rsl_sc_node.sv
dv/unit/node/tb_node.sv
