[tasks]
mb1 proof single smt
mb1_cover reach single
pair_mb1 proof pair smt
pair_mb1_cover reach pair
lanes3_mb1 bounded three smt
lanes3_mb1_cover reach three

[options]
proof: mode prove
reach: mode cover
bounded: mode bmc
mb1: depth 3
mb1_cover: depth 16
pair_mb1: depth 4
pair_mb1_cover: depth 16
lanes3_mb1: depth 26
lanes3_mb1_cover: depth 20

[engines]
smt: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
single: read_slang --unroll-limit=20000 -I. -G MAX_SLICE_MB=1 rsl_fifo.v rsl_clkgate.sv rsl_spram_tile.v rsl_spram.v fakeram7_256x32.v fakeram7_64x256.v rsl_scan_pos.v rsl_scan_raster.v rsl_scan_rot.v rsl_scan_odd_bank.v rsl_scan_odd_row.v rsl_scan.v rsl_scan_word.v rsl_sbuf_bank.v rsl_sbuf_bank3.v rsl_sbuf_ahead.v rsl_sbuf_rd.v rsl_sbuf_rd3.v rsl_sbuf_wr.v rsl_sbuf_lane.v rsl_sbuf_wr3.v rsl_sbuf.v rsl_sbuf_formal.sv --top rsl_sbuf_formal
single: prep -flatten -top rsl_sbuf_formal
pair: read_slang --unroll-limit=20000 -I. -G MAX_SLICE_MB=1 rsl_fifo.v rsl_fifo_lemma.sv rsl_alpha_fifo_lemma.sv rsl_clkgate.sv rsl_spram_free.sv rsl_scan_pos.v rsl_scan_raster.v rsl_scan_rot.v rsl_scan_odd_bank.v rsl_scan_odd_row.v rsl_scan.v rsl_scan_word.v rsl_sbuf_bank.v rsl_sbuf_bank3.v rsl_sbuf_ahead.v rsl_sbuf_rd.v rsl_sbuf_rd3.v rsl_sbuf_wr.v rsl_sbuf_lane.v rsl_sbuf_wr3.v rsl_sbuf.v rsl_sbuf_formal.sv rsl_alpha_buf.v rsl_alpha_buf_formal.sv rsl_sbuf_pair_formal.sv --top rsl_sbuf_pair_formal
pair: prep -flatten -top rsl_sbuf_pair_formal
three: read_slang --unroll-limit=20000 -I. -G MAX_SLICE_MB=1 rsl_fifo.v rsl_fifo_lemma.sv rsl_clkgate.sv rsl_spram_free.sv rsl_scan_pos.v rsl_scan_raster.v rsl_scan_rot.v rsl_scan_odd_bank.v rsl_scan_odd_row.v rsl_scan.v rsl_scan_word.v rsl_sbuf_bank.v rsl_sbuf_bank3.v rsl_sbuf_ahead.v rsl_sbuf_rd.v rsl_sbuf_rd3.v rsl_sbuf_wr.v rsl_sbuf_lane.v rsl_sbuf_wr3.v rsl_sbuf.v rsl_sbuf3_formal.sv --top rsl_sbuf3_formal
three: prep -flatten -top rsl_sbuf3_formal
memory_map
opt_clean
splitcells
opt_clean
setundef -undriven -anyseq

[files]
rtl/rsl_defs.vh
rtl/rsl_lanes.vh
rtl/rsl_fifo.v
formal/common/rsl_clkgate.sv
rtl/rsl_spram_tile.v
rtl/rsl_spram.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_64x256.v
rtl/rsl_scan_pos.v
rtl/rsl_scan_raster.v
rtl/rsl_scan_rot.v
rtl/rsl_scan_odd_bank.v
rtl/rsl_scan_odd_row.v
rtl/rsl_scan.v
rtl/rsl_scan_word.v
rtl/rsl_sbuf_bank.v
rtl/rsl_sbuf_bank3.v
rtl/rsl_sbuf_ahead.v
rtl/rsl_sbuf_rd.v
rtl/rsl_sbuf_rd3.v
rtl/rsl_sbuf_wr.v
rtl/rsl_sbuf_lane.v
rtl/rsl_sbuf_wr3.v
rtl/rsl_sbuf.v
rtl/rsl_alpha_buf.v
formal/common/rsl_fifo_lemma.sv
formal/alpha/rsl_alpha_fifo_lemma.sv
formal/alpha/rsl_spram_free.sv
formal/alpha/rsl_alpha_buf_formal.sv
formal/sbuf/rsl_sbuf_formal.sv
formal/sbuf/rsl_sbuf_pair_formal.sv
formal/sbuf/rsl_sbuf3_formal.sv
