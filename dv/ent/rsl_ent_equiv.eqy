# Coder equivalence with the two-lane RTL

# Earlier sources, written from git by make equiv-ent
[gold]
read_verilog -I@GOLD@ @GOLD@/rsl_ent.v @GOLD@/rsl_ent_pack.v @GOLD@/rsl_ent_word.v
read_verilog -I@GOLD@ @GOLD@/rsl_tokenize.v @GOLD@/rsl_chain.v @GOLD@/rsl_code.v
read_verilog -I@GOLD@ @GOLD@/rsl_fifo.v @GOLD@/rsl_skid.v
read_verilog -sv formal/common/rsl_clkgate.sv
hierarchy -top rsl_ent
proc
flatten
memory -nomap
memory_map
opt_clean -purge

[gate]
read_verilog -Irtl rtl/rsl_ent.v rtl/rsl_ent_pack.v rtl/rsl_ent_word.v
read_verilog -Irtl rtl/rsl_tokenize.v rtl/rsl_chain.v rtl/rsl_code.v
read_verilog -Irtl rtl/rsl_fifo.v rtl/rsl_skid.v
read_verilog -sv formal/common/rsl_clkgate.sv
hierarchy -top rsl_ent
proc
flatten
memory -nomap
memory_map
opt_clean -purge

# Leave the tokenizer's nonzero flags inside the partitions, because the padding
# mask sits between them and the restart flags on the gate side
[match rsl_ent]
gold-nomatch u_tokenize.nonzero_next*
gate-nomatch u_tokenize.nonzero_next*

[strategy sat]
use sat
depth 5
