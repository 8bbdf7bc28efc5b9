# Unbounded proof of the arbiter checker at five requesters, and a cover run
# that reaches the longest wait
[tasks]
proof
cover

[options]
vcd_sim on
proof: mode prove
cover: mode cover
cover: depth 12

[engines]
proof: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL dgv_arb_rr.sv dgv_arb_rr_checker.sv dgv_arb_rr_formal.sv --top dgv_arb_rr_formal
prep -top dgv_arb_rr_formal

[files]
../../rtl/dgv_arb_rr.sv
../../rtl/dgv_arb_rr_checker.sv
dgv_arb_rr_formal.sv
