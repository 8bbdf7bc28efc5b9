-f rtl/dgv_top.f
-f rtl/mem_models.f
dv/tb/dgv_tb_axil_if.sv
dv/tb/dgv_tb_axi_if.sv
dv/tb/dgv_tb_top_wrap.sv
dv/tb/tb_gate_reset.sv
