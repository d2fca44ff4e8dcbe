# DCT equivalence with the two-lane RTL

# Earlier rsl_dct.v, written from git by make equiv-dct
[gold]
read_verilog -Irtl @GOLD@
read_verilog -Irtl rtl/rsl_dct_lane.v rtl/rsl_dct_row.v rtl/rsl_dct_col.v rtl/rsl_fifo.v
read_verilog -sv formal/common/rsl_clkgate.sv
hierarchy -top rsl_dct
proc
flatten
memory -nomap
memory_map
opt_clean -purge

[gate]
read_verilog -Irtl rtl/rsl_dct.v rtl/rsl_dct_feed.v rtl/rsl_dct_luma.v
read_verilog -Irtl rtl/rsl_dct_lane.v rtl/rsl_dct_row.v rtl/rsl_dct_col.v rtl/rsl_fifo.v
read_verilog -sv formal/common/rsl_clkgate.sv
hierarchy -top rsl_dct
proc
flatten
memory -nomap
memory_map
# Drop the ports that the earlier unit lacks, once the luma stream is shown idle
sat -seq 1 -verify -prove m_luma_valid 0 rsl_dct
delete -port rsl_dct/cfg_chroma444 rsl_dct/m_luma_ready rsl_dct/m_luma_valid rsl_dct/m_luma_data rsl_dct/m_luma_col rsl_dct/m_luma_tag
opt_clean -purge

[strategy sat]
use sat
depth 5
