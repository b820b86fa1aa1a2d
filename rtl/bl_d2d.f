bl_pkg.sv
bl_ram_1r1w.sv
bl_ram_1rw.sv
bl_clock_gate.sv
bl_crc32.sv
bl_ingress_port.sv
bl_ingress_pack.sv
bl_ingress.sv
bl_segbuf_wr_arb.sv
bl_segbuf_rd_alloc.sv
bl_segbuf_desc_queue.sv
bl_segbuf.sv
bl_sched_rr_pick.sv
bl_sched_rate.sv
bl_sched_pool.sv
bl_sched_stage.sv
bl_sched.sv
bl_flit_tx_plan.sv
bl_flit_tx_asm.sv
bl_flit_tx_credit.sv
bl_flit_tx_replay.sv
bl_flit_tx_crc.sv
bl_flit_tx.sv
bl_flit_rx_unpack.sv
bl_flit_rx.sv
bl_rxbuf_free.sv
bl_rxbuf_credit.sv
bl_rxbuf_alloc.sv
bl_rxbuf_lane.sv
bl_rxbuf_port.sv
bl_rxbuf.sv
bl_link.sv
bl_tunnel_field.sv
bl_tunnel_regs.sv
bl_tunnel_axil_sub.sv
bl_tunnel_axil_mgr.sv
bl_tunnel_time.sv
bl_tunnel.sv
bl_d2d.sv
