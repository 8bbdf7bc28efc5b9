+define+DGV_TB_CHAIN_HOPS=1
-f dv/unit/engine/tb_engine.f
