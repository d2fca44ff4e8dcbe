[tasks]
mb1 proof group1
mb2 proof group2
mb1_cover reach group1
mb2_cover reach group2

[options]
proof: mode prove
proof: depth 4
reach: mode cover
reach: depth 24

[engines]
proof: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
group1: read_slang -I. -G MAX_SLICE_MB=1 rsl_spram_free.sv rsl_fifo.v rsl_fifo_lemma.sv rsl_alpha_fifo_lemma.sv rsl_alpha_buf.v rsl_alpha_buf_formal.sv --top rsl_alpha_buf_formal
group2: read_slang -I. -G MAX_SLICE_MB=2 rsl_spram_free.sv rsl_fifo.v rsl_fifo_lemma.sv rsl_alpha_fifo_lemma.sv rsl_alpha_buf.v rsl_alpha_buf_formal.sv --top rsl_alpha_buf_formal
prep -flatten -top rsl_alpha_buf_formal
memory_map
opt_clean
splitcells
opt_clean
setundef -undriven -anyseq

[files]
rtl/rsl_defs.vh
rtl/rsl_fifo.v
rtl/rsl_alpha_buf.v
formal/common/rsl_fifo_lemma.sv
formal/alpha/rsl_alpha_fifo_lemma.sv
formal/alpha/rsl_spram_free.sv
formal/alpha/rsl_alpha_buf_formal.sv
