`verilator_config

// Verilate each repeated netlist module once rather than at every instance
hier_block -module "rsl_rcount_counter"
hier_block -module "rsl_code"
hier_block -module "rsl_qpre"
hier_block -module "rsl_dct_lane"

// The cell models carry timing checks that the netlist test does not use
lint_off -rule SPECIFYIGN
