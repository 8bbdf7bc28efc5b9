-f dv/unit/sched/sched_rtl.f
rtl/dgv_sched_checker.sv
rtl/dgv_sched_cover.sv
rtl/dgv_sched_props.sv
dv/unit/sched/tb_sched_engine.sv
dv/unit/sched/tb_sched_post.sv
dv/unit/sched/tb_sched.sv
