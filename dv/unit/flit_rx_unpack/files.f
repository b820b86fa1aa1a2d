tb_flit_rx_unpack.sv
