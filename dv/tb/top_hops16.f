+define+DGV_TB_CHAIN_HOPS=16
-f dv/tb/tb_top.f
