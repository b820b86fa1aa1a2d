bl_tb_pkg.sv
bl_phy_model.sv
bl_axis_source.sv
bl_axis_sink.sv
bl_apb_master.sv
bl_axil_manager.sv
bl_axil_subordinate.sv
bl_tb_cover.sv
tb_top.sv
