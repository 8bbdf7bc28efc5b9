-f dv/unit/post/post_rtl.f
syn/dgv_postfilter_flat.sv
syn/dgv_upsample_flat.sv
