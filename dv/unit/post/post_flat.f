-f dv/unit/post/post_rtl.f
rtl/dgv_postfilter_flat.sv
rtl/dgv_upsample_flat.sv
