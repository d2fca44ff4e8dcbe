[tasks]
outstanding4 proof bus8
outstanding4_cover reach bus8
lanes3_outstanding4 proof bus512
lanes3_outstanding4_cover reach bus512

[options]
proof: mode prove
proof: depth 2
reach: mode cover
reach: depth 40

[engines]
smtbmc bitwuzla

[script]
bus8: read_slang -G RD_DATA_W=8 -G OUTSTANDING=4 rsl_fifo.v rsl_fetch_rd.v rsl_fifo_lemma.sv rsl_fetch_rd_formal.sv --top rsl_fetch_rd_formal
bus512: read_slang -G RD_DATA_W=512 -G OUTSTANDING=4 rsl_fifo.v rsl_fetch_rd.v rsl_fifo_lemma.sv rsl_fetch_rd_formal.sv --top rsl_fetch_rd_formal
prep -flatten -top rsl_fetch_rd_formal
memory_map
opt_clean
splitcells
opt_clean
setundef -undriven -anyseq

[files]
rtl/rsl_fifo.v
rtl/rsl_fetch_rd.v
formal/common/rsl_fifo_lemma.sv
formal/fetch_rd/rsl_fetch_rd_formal.sv
