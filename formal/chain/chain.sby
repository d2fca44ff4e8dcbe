[tasks]
lanes16 proof lanes2
lanes16_cover reach lanes2
lanes24 proof lanes3
lanes24_cover reach lanes3

[options]
proof: mode prove
proof: depth 2
reach: mode cover
reach: depth 8

[engines]
smtbmc bitwuzla

[script]
lanes2: read_slang --unroll-limit=20000 -I. rsl_chain.v rsl_chain_formal.sv --top rsl_chain_formal
lanes3: read_slang --unroll-limit=20000 -I. rsl_chain.v rsl_chain_formal.sv --top rsl_chain_formal -G NUM_LANES=3
prep -flatten -top rsl_chain_formal
memory_map
opt_clean
splitcells
opt_clean
setundef -undriven -anyseq

[files]
rtl/rsl_chain.v
rtl/rsl_defs.vh
rtl/rsl_lanes.vh
rtl/rsl_token.vh
formal/chain/rsl_chain_formal.sv
