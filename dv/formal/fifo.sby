# Unbounded proof of the FIFO checker at 4 words of 4 bits, and a cover run
# that reaches a tracked word behind a full FIFO
[tasks]
proof
cover

[options]
vcd_sim on
proof: mode prove
proof: depth 12
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL dgv_fifo.sv dgv_fifo_checker.sv dgv_fifo_formal.sv --top dgv_fifo_formal
prep -top dgv_fifo_formal

[files]
../../rtl/dgv_fifo.sv
../../rtl/dgv_fifo_checker.sv
dgv_fifo_formal.sv
