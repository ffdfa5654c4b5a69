rtl/rsl_pkg.sv
rtl/rsl_polar_pkg.sv
rtl/rsl_pbch_pkg.sv
rtl/rsl_pbch_code.sv
