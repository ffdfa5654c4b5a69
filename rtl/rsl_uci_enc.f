rtl/rsl_pkg.sv
rtl/rsl_polar_pkg.sv
rtl/rsl_seq_pkg.sv
rtl/rsl_uci_pkg.sv
rtl/rsl_ram_1r1w.sv
rtl/rsl_code_scatter.sv
rtl/rsl_code_frozen.sv
rtl/rsl_uci_crc.sv
rtl/rsl_uci_place.sv
rtl/rsl_uci_fetch.sv
rtl/rsl_uci_transform.sv
rtl/rsl_uci_front.sv
rtl/rsl_uci_walk.sv
rtl/rsl_uci_stream.sv
rtl/rsl_uci_back.sv
rtl/rsl_uci_enc.sv
