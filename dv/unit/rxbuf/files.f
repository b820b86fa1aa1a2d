tb_rxbuf.sv
