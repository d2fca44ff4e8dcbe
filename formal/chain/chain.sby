[tasks]
lanes16 proof
lanes16_cover reach

[options]
proof: mode prove
proof: depth 2
reach: mode cover
reach: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit=20000 -I. rsl_chain.v rsl_chain_formal.sv --top rsl_chain_formal
prep -flatten -top rsl_chain_formal
memory_map
opt_clean
splitcells
opt_clean
setundef -undriven -anyseq

[files]
rtl/rsl_chain.v
rtl/rsl_defs.vh
rtl/rsl_token.vh
formal/chain/rsl_chain_formal.sv
