[tasks]
regions25 proof regions25_build
regions25_cover reach regions25_build
regions26 proof regions26_build
regions26_cover reach regions26_build
regions19 proof regions19_build
regions19_cover reach regions19_build
regions27 proof regions27_build
regions27_cover reach regions27_build

[options]
proof: mode prove
reach: mode cover
reach: depth 24

[engines]
proof: abc pdr
reach: smtbmc boolector

[script]
regions25_build: read_slang rsl_pwr.v rsl_pwr_formal.sv --top rsl_pwr_formal -G NUM_REGIONS=25
regions26_build: read_slang rsl_pwr.v rsl_pwr_formal.sv --top rsl_pwr_formal -G NUM_REGIONS=26
regions19_build: read_slang rsl_pwr.v rsl_pwr_formal.sv --top rsl_pwr_formal -G NUM_REGIONS=19
regions27_build: read_slang rsl_pwr.v rsl_pwr_formal.sv --top rsl_pwr_formal -G NUM_REGIONS=27
prep -flatten -top rsl_pwr_formal
memory_map
opt_clean
splitcells
opt_clean
setundef -undriven -anyseq

[files]
rtl/rsl_pwr.v
formal/pwr/rsl_pwr_formal.sv
