rtl/rsl_pkg.sv
rtl/rsl_ram_sp.sv
rtl/rsl_gather_stream.sv
rtl/rsl_gather_read.sv
rtl/rsl_llr_gather.sv
