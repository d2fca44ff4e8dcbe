# Equivalence of rsl_fetch_alpha and a mutant of it
#
# Both copies are elaborated at each read width of the fetch (512, 256 and 128 bits),
# flattened with the output FIFO, and every net of the same name is paired. equiv_induct
# then proves the pairs equal by induction from equal states. Row m62 changes a generate
# condition of the proxy line place, so the elaborated logic is what is compared.

# Compare at 512 bits
design -reset
read_verilog -I{rtl} {original} {rtl}/rsl_fifo.v
chparam -set RD_DATA_W 512 rsl_fetch_alpha
hierarchy -top rsl_fetch_alpha
proc
flatten
memory -nomap
memory_map
opt_clean
rename rsl_fetch_alpha gold
design -stash gold

read_verilog -I{rtl} {mutant} {rtl}/rsl_fifo.v
chparam -set RD_DATA_W 512 rsl_fetch_alpha
hierarchy -top rsl_fetch_alpha
proc
flatten
memory -nomap
memory_map
opt_clean
rename rsl_fetch_alpha gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert

# Compare at 256 bits
design -reset
read_verilog -I{rtl} {original} {rtl}/rsl_fifo.v
chparam -set RD_DATA_W 256 rsl_fetch_alpha
hierarchy -top rsl_fetch_alpha
proc
flatten
memory -nomap
memory_map
opt_clean
rename rsl_fetch_alpha gold
design -stash gold

read_verilog -I{rtl} {mutant} {rtl}/rsl_fifo.v
chparam -set RD_DATA_W 256 rsl_fetch_alpha
hierarchy -top rsl_fetch_alpha
proc
flatten
memory -nomap
memory_map
opt_clean
rename rsl_fetch_alpha gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert

# Compare at 128 bits
design -reset
read_verilog -I{rtl} {original} {rtl}/rsl_fifo.v
chparam -set RD_DATA_W 128 rsl_fetch_alpha
hierarchy -top rsl_fetch_alpha
proc
flatten
memory -nomap
memory_map
opt_clean
rename rsl_fetch_alpha gold
design -stash gold

read_verilog -I{rtl} {mutant} {rtl}/rsl_fifo.v
chparam -set RD_DATA_W 128 rsl_fetch_alpha
hierarchy -top rsl_fetch_alpha
proc
flatten
memory -nomap
memory_map
opt_clean
rename rsl_fetch_alpha gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
