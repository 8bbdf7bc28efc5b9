rtl/dgv_pkg.sv
rtl/dgv_tile_if.sv
rtl/dgv_belief_if.sv
rtl/dgv_wr_if.sv
rtl/dgv_ram_1r1w.sv
rtl/dgv_fifo.sv
rtl/dgv_select_track.sv
rtl/dgv_select_div.sv
rtl/dgv_select_layout.sv
rtl/dgv_select_pack.sv
rtl/dgv_select.sv
