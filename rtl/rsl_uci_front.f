rtl/rsl_pkg.sv
rtl/rsl_polar_pkg.sv
rtl/rsl_seq_pkg.sv
rtl/rsl_uci_pkg.sv
rtl/rsl_code_scatter.sv
rtl/rsl_code_frozen.sv
rtl/rsl_uci_crc.sv
rtl/rsl_uci_place.sv
rtl/rsl_uci_fetch.sv
rtl/rsl_uci_transform.sv
rtl/rsl_uci_front.sv
