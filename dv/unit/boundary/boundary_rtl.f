rtl/dgv_pkg.sv
rtl/dgv_tile_if.sv
rtl/dgv_rd_if.sv
rtl/dgv_wr_if.sv
rtl/dgv_bnd_if.sv
rtl/dgv_ram_1r1w.sv
rtl/dgv_fifo.sv
rtl/dgv_arb_rr.sv
rtl/dgv_div_iter.sv
rtl/dgv_boundary_layout.sv
rtl/dgv_boundary_fetch.sv
rtl/dgv_boundary_seed.sv
rtl/dgv_boundary_export.sv
rtl/dgv_boundary.sv
