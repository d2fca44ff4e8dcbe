# Proxy equivalence with the two-lane RTL

# Earlier rsl_proxy.v, written from git by make equiv-proxy
[gold]
read_verilog -Irtl @GOLD@
read_verilog -Irtl rtl/rsl_proxy_mean.v rtl/rsl_proxy_plane.v rtl/rsl_proxy_drain.v rtl/rsl_fifo.v
read_verilog -Irtl rtl/rsl_spram.v rtl/rsl_spram_tile.v rtl/macros/fakeram7_64x256.v
read_verilog -sv formal/common/rsl_clkgate.sv
hierarchy -top rsl_proxy
proc
flatten
memory -nomap
memory_map
opt_clean -purge

[gate]
read_verilog -Irtl rtl/rsl_proxy.v
read_verilog -Irtl rtl/rsl_proxy_mean.v rtl/rsl_proxy_plane.v rtl/rsl_proxy_drain.v rtl/rsl_fifo.v
read_verilog -Irtl rtl/rsl_spram.v rtl/rsl_spram_tile.v rtl/macros/fakeram7_64x256.v
read_verilog -sv formal/common/rsl_clkgate.sv
hierarchy -top rsl_proxy
proc
flatten
memory -nomap
memory_map
opt_clean -purge

[strategy sat]
use sat
depth 5
