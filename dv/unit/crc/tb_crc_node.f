rtl/rsl_pkg.sv
rtl/rsl_polar_pkg.sv
rtl/rsl_crc_et_queue.sv
rtl/rsl_crc_et.sv
dv/unit/crc/tb_crc_ref_pkg.sv
dv/unit/crc/tb_crc_node.sv
