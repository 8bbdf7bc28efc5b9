+define+DGV_TB_CHAIN_HOPS=16
-f dv/unit/engine/tb_engine.f
