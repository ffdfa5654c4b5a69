rtl/rsl_pkg.sv
rtl/rsl_polar_pkg.sv
rtl/rsl_code_scatter.sv
rtl/rsl_rate_recover.sv
