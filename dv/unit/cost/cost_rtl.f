rtl/dgv_pkg.sv
rtl/dgv_cost_pkg.sv
rtl/dgv_tile_if.sv
rtl/dgv_rd_if.sv
rtl/dgv_cost_if.sv
rtl/dgv_ram_1r1w.sv
rtl/dgv_cost_tile.sv
rtl/dgv_cost_slots.sv
rtl/dgv_cost_fill.sv
rtl/dgv_cost_reads.sv
rtl/dgv_cost_walk.sv
rtl/dgv_cost_pixbuf.sv
rtl/dgv_cost_window.sv
rtl/dgv_cost_census.sv
rtl/dgv_cost_blend.sv
rtl/dgv_cost.sv
rtl/dgv_pyramid.sv
syn/dgv_cost_flat.sv
syn/dgv_pyramid_flat.sv
