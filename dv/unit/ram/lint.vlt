`verilator_config
// the package carries parameters for every unit, and this lint covers only the ram wrapper
lint_off -rule UNUSEDPARAM -file "*/kl_pkg.sv"
