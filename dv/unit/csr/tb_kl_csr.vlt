`verilator_config
// the classes drive and sample the interface through a virtual interface, which lint cannot follow
lint_off -rule UNDRIVEN -file "*dv/unit/csr/kl_csr_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/csr/kl_csr_if.sv"
// the testbench classes share one package
lint_off -rule DECLFILENAME -file "*dv/unit/csr/kl_csr_tb_pkg.sv"
// the unit uses few of the block constants
lint_off -rule UNUSEDPARAM -file "*rtl/kl_pkg.sv"
