-f dv/unit/engine/tb_engine.f
dv/unit/engine/tb_node_handoff.sv
