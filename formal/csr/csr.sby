[tasks]
queue8 proof
progress
queue8_cover reach
progress_cover reach_progress

[options]
proof: mode prove
proof: depth 2
progress: mode bmc
progress: depth 40
reach: mode cover
reach: depth 45
reach_progress: mode cover
reach_progress: depth 45

[engines]
proof: smtbmc bitwuzla
progress: smtbmc bitwuzla
reach: smtbmc yices
reach_progress: smtbmc yices

[script]
proof: read_slang -I. rsl_spram_tag.sv rsl_csr_check_free.sv rsl_csr_proxy.v rsl_csr_regs.v rsl_csr_queue.v rsl_csr_frame.v rsl_csr_result.v rsl_csr.v rsl_fifo.v rsl_fifo_lemma.sv rsl_csr_formal.sv --top rsl_csr_formal
reach: read_slang -I. rsl_spram_tag.sv rsl_csr_check_free.sv rsl_csr_proxy.v rsl_csr_regs.v rsl_csr_queue.v rsl_csr_frame.v rsl_csr_result.v rsl_csr.v rsl_fifo.v rsl_fifo_lemma.sv rsl_csr_formal.sv --top rsl_csr_formal
progress: read_slang -I. -D WRITE_PROGRESS rsl_spram_tag.sv rsl_csr_check_free.sv rsl_csr_proxy.v rsl_csr_regs.v rsl_csr_queue.v rsl_csr_frame.v rsl_csr_result.v rsl_csr.v rsl_fifo.v rsl_fifo_lemma.sv rsl_csr_formal.sv --top rsl_csr_formal
reach_progress: read_slang -I. -D WRITE_PROGRESS rsl_spram_tag.sv rsl_csr_check_free.sv rsl_csr_proxy.v rsl_csr_regs.v rsl_csr_queue.v rsl_csr_frame.v rsl_csr_result.v rsl_csr.v rsl_fifo.v rsl_fifo_lemma.sv rsl_csr_formal.sv --top rsl_csr_formal
prep -flatten -top rsl_csr_formal
memory_map
opt_clean
splitcells
opt_clean
setundef -undriven -anyseq

[files]
rtl/rsl_defs.vh
formal/csr/rsl_csr_check_free.sv
rtl/rsl_csr_proxy.v
rtl/rsl_csr_regs.v
rtl/rsl_csr_queue.v
rtl/rsl_csr_frame.v
rtl/rsl_csr_result.v
rtl/rsl_csr.v
rtl/rsl_fifo.v
formal/common/rsl_fifo_lemma.sv
formal/csr/rsl_spram_tag.sv
formal/csr/rsl_csr_formal.sv
