rtl/rsl_pkg.sv
rtl/rsl_polar_pkg.sv
rtl/rsl_code_scatter.sv
rtl/rsl_code_frozen.sv
rtl/rsl_code_construct.sv
