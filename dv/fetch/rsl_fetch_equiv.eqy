# Equivalence of rsl_fetch at its default parameters and the two-lane RTL it replaces
#
# Both copies are flattened with the open clock gate of the proofs. Every ring macro is cut
# out, its read data made an input and its address and enables outputs of both copies, so
# the proof holds for any macro contents.

[options]
splitnets on

[gold]
read_verilog -I{gold} {gold}/rsl_fifo.v {gold}/rsl_spram.v {gold}/rsl_spram_tile.v
read_verilog -I{gold} {gold}/rsl_fetch_walk.v {gold}/rsl_fetch_ring.v {gold}/rsl_fetch_seq.v
read_verilog -I{gold} {gold}/rsl_fetch_fmt.v {gold}/rsl_fetch_alpha.v {gold}/rsl_fetch_rd.v
read_verilog -I{gold} {gold}/rsl_fetch.v
read_verilog -lib {macros}/fakeram7_256x256.v
read_verilog -sv {root}/formal/common/rsl_clkgate.sv
prep -flatten -top rsl_fetch
memory_map
expose -evert -sep __ t:fakeram7_256x256
delete =fakeram7_256x256
delete -port w:*u_macro__wd_in w:*u_macro__clk
expose w:u_rd.beat_data_reg
opt_clean

[gate]
read_verilog -I{rtl} {rtl}/rsl_fifo.v {rtl}/rsl_spram.v {rtl}/rsl_spram_tile.v
read_verilog -I{rtl} {rtl}/rsl_fetch_walk.v {rtl}/rsl_fetch_ring.v {rtl}/rsl_fetch_seq.v
read_verilog -I{rtl} {rtl}/rsl_fetch_fmt.v {rtl}/rsl_fetch_alpha.v {rtl}/rsl_fetch_rd.v
read_verilog -I{rtl} {rtl}/rsl_fetch.v
read_verilog -lib {macros}/fakeram7_256x256.v
read_verilog -sv {root}/formal/common/rsl_clkgate.sv
prep -flatten -top rsl_fetch
memory_map
expose -evert -sep __ t:fakeram7_256x256
delete =fakeram7_256x256
delete -port w:*u_macro__wd_in w:*u_macro__clk
expose w:u_rd.beat_data_reg
opt_clean

# Pair the ports, the macro ports and every register. The wires between them carry many
# names of one net, and pairing those names would cut the net into unrelated inputs. For the
# same reason the macros' write data and clocks do not become ports. They are the beat
# register and the clock in both copies, and the beat register is made a port instead.
[match rsl_fetch]
nodefault
gold-nomatch *u_macro__wd_in*
gate-nomatch *u_macro__wd_in*
gold-nomatch *u_macro__clk
gate-nomatch *u_macro__clk
final-gold-match *u_macro__*
gold-match clk
gold-match rst
gold-match flush
gold-match gate_en
gold-match active
gold-match idle
gold-match frame_start
gold-match read_error
gold-match cfg_*
gold-match m_*
gold-match *_reg
gold-match *_reg[]
gold-match *.mem*

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
