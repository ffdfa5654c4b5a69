rtl/rsl_pkg.sv
rtl/rsl_path_mem.sv
