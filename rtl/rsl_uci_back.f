rtl/rsl_pkg.sv
rtl/rsl_seq_pkg.sv
rtl/rsl_uci_pkg.sv
rtl/rsl_ram_1r1w.sv
rtl/rsl_uci_walk.sv
rtl/rsl_uci_stream.sv
rtl/rsl_uci_back.sv
