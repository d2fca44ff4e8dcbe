# Quantizer equivalence with the two-lane RTL

# Earlier sources, written from git by make equiv-ent
[gold]
read_verilog -I@GOLD@ @GOLD@/rsl_quant.v @GOLD@/rsl_qpre.v @GOLD@/rsl_qmul.v
read_verilog -I@GOLD@ @GOLD@/rsl_rs_rom.v @GOLD@/rsl_rw_rom.v @GOLD@/rsl_fifo.v
read_verilog -sv formal/common/rsl_clkgate.sv
hierarchy -top rsl_quant
proc
flatten
memory -nomap
memory_map
opt_clean -purge

[gate]
read_verilog -Irtl rtl/rsl_quant.v rtl/rsl_qpre.v rtl/rsl_qmul.v
read_verilog -Irtl rtl/rsl_rs_rom.v rtl/rsl_rw_rom.v rtl/rsl_fifo.v
read_verilog -sv formal/common/rsl_clkgate.sv
hierarchy -top rsl_quant
proc
flatten
memory -nomap
memory_map
opt_clean -purge

[strategy sat]
use sat
depth 5
