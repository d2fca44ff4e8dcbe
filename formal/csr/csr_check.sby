[tasks]
alpha bmc alpha_rules
alpha_cover reach alpha_rules
alpha64 bmc alpha_rules64
alpha64_cover reach alpha_rules64
fields bmc field_rules
fields_cover reach field_rules

[options]
bmc: mode bmc
bmc: depth 12
reach: mode cover
reach: depth 12

[engines]
bmc: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
alpha_rules: read_slang rsl_csr_check.v rsl_csr_check_formal.sv --top rsl_csr_check_formal
alpha_rules: prep -flatten -top rsl_csr_check_formal
alpha_rules64: read_slang -G PLANE_ALIGN=64 rsl_csr_check.v rsl_csr_check_formal.sv --top rsl_csr_check_formal
alpha_rules64: prep -flatten -top rsl_csr_check_formal
field_rules: read_slang rsl_csr_check.v rsl_csr_check_fields_formal.sv --top rsl_csr_check_fields_formal
field_rules: prep -flatten -top rsl_csr_check_fields_formal
memory_map
opt_clean
splitcells
opt_clean
setundef -undriven -anyseq

[files]
rtl/rsl_csr_check.v
formal/csr/rsl_csr_check_formal.sv
formal/csr/rsl_csr_check_fields_formal.sv
