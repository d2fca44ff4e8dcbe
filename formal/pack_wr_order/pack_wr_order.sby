[tasks]
axi256 width256 proof
axi128 width128 proof
axi256_cover width256 reach
axi128_cover width128 reach
small256_core small256 split core
small256_queue small256 split queue
small256_stores small256 split stores
small256_data small256 split data
small256_spans small256 split spans
small256_single small256 split single
small256_queued0 small256 split queued0
small256_queued1 small256 split queued1
small256_slots01 small256 split slots01
small256_slots23 small256 split slots23
small256_slots45 small256 split slots45
small256_slots69 small256 split slots69
small128_core small128 split core
small128_queue small128 split queue
small128_stores small128 split stores
small128_data small128 split data
small128_spans small128 split spans
small128_single small128 split single
small128_queued0 small128 split queued0
small128_queued1 small128 split queued1
small128_slots01 small128 split slots01
small128_slots23 small128 split slots23
small128_slots45 small128 split slots45
small128_slots69 small128 split slots69
small256_cover small256 small_reach
small128_cover small128 small_reach

[options]
proof: mode bmc
proof: depth 10
reach: mode cover
reach: depth 40
split: mode prove
split: depth 2
# Keep the delay of the assumed assertions, which assume_early would bypass
split: assume_early off
small_reach: mode cover
small_reach: depth 30

[engines]
proof: smtbmc boolector
reach: smtbmc boolector
split: smtbmc bitwuzla
small_reach: smtbmc bitwuzla

[script]
width256: read_slang -G AXI_DATA_W=256 rsl_fifo.v rsl_pack_wr.v rsl_fifo_lemma.sv rsl_pack_wr_order_formal.sv --top rsl_pack_wr_order_formal
width128: read_slang -G AXI_DATA_W=128 rsl_fifo.v rsl_pack_wr.v rsl_fifo_lemma.sv rsl_pack_wr_order_formal.sv --top rsl_pack_wr_order_formal
small256: read_slang -G AXI_DATA_W=256 -G BURST_LEN=4 -G HALF_DEPTH=4 -G PROXY_BURSTS=2 -G SMALL_SIZE=1 rsl_fifo.v rsl_pack_wr.v rsl_fifo_lemma.sv rsl_pack_wr_order_formal.sv --top rsl_pack_wr_order_formal
small128: read_slang -G AXI_DATA_W=128 -G BURST_LEN=4 -G HALF_DEPTH=4 -G PROXY_BURSTS=2 -G SMALL_SIZE=1 rsl_fifo.v rsl_pack_wr.v rsl_fifo_lemma.sv rsl_pack_wr_order_formal.sv --top rsl_pack_wr_order_formal
prep -flatten -top rsl_pack_wr_order_formal
memory_map
opt_clean
splitcells
opt_clean
setundef -undriven -anyseq
core: select -set targets n:?a_* n:*rsl_fifo_lemma* n:?g_lemma.l_* n:*l_order_entry* n:*l_source_* n:*l_queued_shape* n:*l_single_tag*
queue: select -set targets n:*l_queue_next* n:*l_queue_first* n:*l_queue_last* n:*l_queue_shape*
stores: select -set targets n:*l_proxy_place* n:*l_proxy_aw* n:*l_proxy_incoming* n:*l_data_place* n:*l_data_value*
data: select -set targets n:*l_queue_data*
spans: select -set targets n:*l_queue_span*
single: select -set targets n:*l_wsingle_tag*
queued0: select -set targets n:*g_proxy_bank?0?.*l_proxy_queued*
queued1: select -set targets n:*g_proxy_bank?1?.*l_proxy_queued*
slots01: select -set targets n:*g_slot?0?.l_proxy_burst* n:*g_slot?1?.l_proxy_burst*
slots23: select -set targets n:*g_slot?2?.l_proxy_burst* n:*g_slot?3?.l_proxy_burst*
slots45: select -set targets n:*g_slot?4?.l_proxy_burst* n:*g_slot?5?.l_proxy_burst*
slots69: select -set targets n:*g_slot?6?.l_proxy_burst* n:*g_slot?7?.l_proxy_burst* n:*g_slot?8?.l_proxy_burst* n:*g_slot?9?.l_proxy_burst*
# Assume every other assertion one cycle late, so the split tasks together make one proof
split: async2sync
split: chformal -assert -delay 1 @targets %n
split: chformal -assert -assert2assume @targets %n

[files]
rtl/rsl_fifo.v
rtl/rsl_pack_wr.v
formal/common/rsl_fifo_lemma.sv
formal/pack_wr_order/rsl_pack_wr_order_formal.sv
