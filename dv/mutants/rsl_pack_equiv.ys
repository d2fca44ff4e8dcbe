# Equivalence of rsl_pack and a mutant of it
#
# Both copies are flattened with the write master and the open clock gate of the proofs,
# every net of the same name in both is paired, and equiv_induct proves the pairs equal
# by induction from equal states. The blacklist leaves out the nets that the mutated line
# of row m42 drives, chunk_valid and chunk_take, so the proof shows every port and every
# register equal while those two differ.

read_verilog -I{rtl} {original}
read_verilog -I{rtl} {rtl}/rsl_pack_wr.v {rtl}/rsl_fifo.v {rtl}/rsl_spram.v {rtl}/rsl_spram_tile.v
read_verilog -sv {root}/formal/common/rsl_clkgate.sv
hierarchy -top rsl_pack
proc
flatten
memory -nomap
memory_map
opt_clean
rename rsl_pack gold
design -stash gold

read_verilog -I{rtl} {mutant}
read_verilog -I{rtl} {rtl}/rsl_pack_wr.v {rtl}/rsl_fifo.v {rtl}/rsl_spram.v {rtl}/rsl_spram_tile.v
read_verilog -sv {root}/formal/common/rsl_clkgate.sv
hierarchy -top rsl_pack
proc
flatten
memory -nomap
memory_map
opt_clean
rename rsl_pack gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist {root}/dv/mutants/rsl_pack_equiv.blacklist gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
