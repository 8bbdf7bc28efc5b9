rtl/dgv_ram_1r1w.sv
rtl/dgv_ram_1rw.sv
