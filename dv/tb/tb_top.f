-f rtl/dgv_top.f
-f rtl/mem_models.f
-f rtl/dgv_checkers.f
+incdir+dv/tb
dv/tb/dgv_tb_ctrl_if.sv
dv/tb/dgv_tb_axil_if.sv
dv/tb/dgv_tb_axi_if.sv
dv/tb/dgv_tb_loss_pkg.sv
dv/tb/dgv_tb_pkg.sv
dv/tb/dgv_tb_loss.sv
dv/tb/dgv_tb_mux_monitor.sv
dv/tb/dgv_tb_top_wrap.sv
dv/tb/tb_top.sv
