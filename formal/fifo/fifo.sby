[tasks]
depth2 size2 proof
depth3 size3 proof
depth2_cover size2 reach
depth3_cover size3 reach

[options]
proof: mode prove
reach: mode cover
reach: depth 12

[engines]
proof: abc pdr
reach: smtbmc yices

[script]
size2: read_slang -G DEPTH=2 rsl_fifo.v rsl_fifo_formal.sv --top rsl_fifo_formal
size3: read_slang -G DEPTH=3 rsl_fifo.v rsl_fifo_formal.sv --top rsl_fifo_formal
prep -flatten -top rsl_fifo_formal
memory_map
opt_clean
splitcells
opt_clean
setundef -undriven -anyseq

[files]
rtl/rsl_fifo.v
formal/fifo/rsl_fifo_formal.sv
