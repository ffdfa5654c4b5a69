rtl/macros/fakeram7_64x256.sv
-f rtl/rsl_dec_core.f
dv/core/tb_core.sv
