[tasks]
width4 proof
width4_cover reach

[options]
proof: mode prove
reach: mode cover
reach: depth 12

[engines]
proof: abc pdr
reach: smtbmc yices

[script]
read_slang rsl_skid.v rsl_skid_formal.sv --top rsl_skid_formal
prep -flatten -top rsl_skid_formal
memory_map
opt_clean
splitcells
opt_clean
setundef -undriven -anyseq

[files]
rtl/rsl_skid.v
formal/skid/rsl_skid_formal.sv
