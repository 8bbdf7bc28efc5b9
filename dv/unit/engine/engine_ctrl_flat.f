rtl/dgv_pkg.sv
rtl/dgv_tile_if.sv
rtl/dgv_rd_if.sv
rtl/dgv_wr_if.sv
rtl/dgv_fifo.sv
rtl/dgv_request_mux.sv
rtl/dgv_engine_ctrl.sv
syn/dgv_engine_ctrl_flat.sv
