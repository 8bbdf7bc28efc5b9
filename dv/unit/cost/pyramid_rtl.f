rtl/dgv_pkg.sv
rtl/dgv_tile_if.sv
rtl/dgv_cost_if.sv
rtl/dgv_ram_1r1w.sv
rtl/dgv_pyramid.sv
syn/dgv_pyramid_flat.sv
