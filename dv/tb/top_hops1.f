+define+DGV_TB_CHAIN_HOPS=1
-f dv/tb/tb_top.f
