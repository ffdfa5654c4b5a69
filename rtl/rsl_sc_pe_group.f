rtl/rsl_pkg.sv
rtl/rsl_sc_pe_group.sv
