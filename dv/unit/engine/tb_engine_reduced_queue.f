-f dv/unit/engine/tb_engine_reduced.f
dv/unit/engine/tb_node_handoff.sv
