-f dv/unit/node/tb_node.f
dv/unit/node/tb_node_list4.sv
