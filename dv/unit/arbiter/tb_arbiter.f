rtl/rsl_pkg.sv
rtl/rsl_sc_engine_arbiter.sv
dv/unit/arbiter/tb_arbiter.sv
