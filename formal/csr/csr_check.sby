[tasks]
alpha bmc
alpha_cover reach

[options]
bmc: mode bmc
bmc: depth 12
reach: mode cover
reach: depth 12

[engines]
bmc: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
read_slang rsl_csr_check.v rsl_csr_check_formal.sv --top rsl_csr_check_formal
prep -flatten -top rsl_csr_check_formal
memory_map
opt_clean
splitcells
opt_clean
setundef -undriven -anyseq

[files]
rtl/rsl_csr_check.v
formal/csr/rsl_csr_check_formal.sv
