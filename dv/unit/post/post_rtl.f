rtl/dgv_pkg.sv
rtl/dgv_rd_if.sv
rtl/dgv_wr_if.sv
rtl/dgv_post_if.sv
rtl/dgv_pixel_if.sv
rtl/dgv_ram_1r1w.sv
rtl/dgv_post_fifo.sv
rtl/dgv_post_rob.sv
rtl/dgv_post_writer.sv
rtl/dgv_median9.sv
rtl/dgv_div_pipe.sv
rtl/dgv_postfilter_read.sv
rtl/dgv_postfilter.sv
rtl/dgv_upsample_requests.sv
rtl/dgv_upsample_fetch.sv
rtl/dgv_upsample_mean.sv
rtl/dgv_upsample_window.sv
rtl/dgv_upsample_weight.sv
rtl/dgv_upsample.sv
