[tasks]
regions25 proof
regions25_cover reach

[options]
proof: mode prove
reach: mode cover
reach: depth 24

[engines]
proof: abc pdr
reach: smtbmc boolector

[script]
read_slang rsl_pwr.v rsl_pwr_formal.sv --top rsl_pwr_formal
prep -flatten -top rsl_pwr_formal
memory_map
opt_clean
splitcells
opt_clean
setundef -undriven -anyseq

[files]
rtl/rsl_pwr.v
formal/pwr/rsl_pwr_formal.sv
