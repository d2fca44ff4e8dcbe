`verilator_config

// The cell models carry timing checks and delays that the netlist tests do not use
lint_off -rule SPECIFYIGN
lint_off -rule TIMESCALEMOD
