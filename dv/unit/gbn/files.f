tb_gbn.sv
