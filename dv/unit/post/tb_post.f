-f rtl/mem_models.f
-f dv/unit/post/post_rtl.f
rtl/dgv_post_fifo_checker.sv
rtl/dgv_post_rob_checker.sv
rtl/dgv_post_writer_checker.sv
rtl/dgv_postfilter_checker.sv
rtl/dgv_upsample_checker.sv
rtl/dgv_postfilter_cover.sv
rtl/dgv_upsample_cover.sv
dv/unit/post/tb_post_mem.sv
dv/unit/post/tb_post.sv
