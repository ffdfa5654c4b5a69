-f dv/unit/engine/tb_engine.f
dv/unit/engine/tb_engine_reduced.sv
