-f rtl/node/sw_node.f
dv/unit/node/tb_node_if.sv
dv/unit/node/tb_node_pkg.sv
dv/unit/node/tb_node.sv
