bl_pkg.sv
bl_ram_1r1w.sv
bl_ram_1rw.sv
bl_clock_gate.sv
bl_crc32.sv
bl_ingress.sv
bl_segbuf.sv
bl_sched.sv
bl_flit_tx.sv
bl_flit_rx.sv
bl_rxbuf.sv
bl_link.sv
bl_tunnel.sv
bl_d2d.sv
