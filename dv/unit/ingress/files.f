bl_ingress_pair.sv
tb_ingress.sv
