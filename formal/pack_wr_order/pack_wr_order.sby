[tasks]
axi256 width256 proof
axi128 width128 proof
axi256_cover width256 reach
axi128_cover width128 reach

[options]
proof: mode bmc
proof: depth 10
reach: mode cover
reach: depth 40

[engines]
proof: smtbmc boolector
reach: smtbmc boolector

[script]
width256: read_slang -G AXI_DATA_W=256 rsl_fifo.v rsl_pack_wr.v rsl_fifo_lemma.sv rsl_pack_wr_order_formal.sv --top rsl_pack_wr_order_formal
width128: read_slang -G AXI_DATA_W=128 rsl_fifo.v rsl_pack_wr.v rsl_fifo_lemma.sv rsl_pack_wr_order_formal.sv --top rsl_pack_wr_order_formal
prep -flatten -top rsl_pack_wr_order_formal
memory_map
opt_clean
splitcells
opt_clean
setundef -undriven -anyseq

[files]
rtl/rsl_fifo.v
rtl/rsl_pack_wr.v
formal/common/rsl_fifo_lemma.sv
formal/pack_wr_order/rsl_pack_wr_order_formal.sv
