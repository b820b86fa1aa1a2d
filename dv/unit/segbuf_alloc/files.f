tb_segbuf_alloc.sv
