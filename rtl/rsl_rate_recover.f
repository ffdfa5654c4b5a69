rtl/rsl_pkg.sv
rtl/rsl_polar_pkg.sv
rtl/rsl_code_scatter.sv
rtl/rsl_ram_sp.sv
rtl/rsl_pbch_pkg.sv
rtl/rsl_pbch_code.sv
rtl/rsl_rate_history.sv
rtl/rsl_rate_recover.sv
