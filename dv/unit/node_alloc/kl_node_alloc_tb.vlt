`verilator_config
// the package carries constants for every unit
lint_off -rule UNUSEDPARAM -file "*rtl/kl_pkg.sv"
// the classes drive and sample the interface through a virtual interface, which lint cannot follow
lint_off -rule UNDRIVEN -file "*dv/unit/node_alloc/kl_node_alloc_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/node_alloc/kl_node_alloc_if.sv"
// the testbench classes share one package
lint_off -rule DECLFILENAME -file "*dv/unit/node_alloc/kl_node_alloc_tb_pkg.sv"
// class members are read through handles, which lint does not follow
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/node_alloc/kl_node_alloc_tb_pkg.sv"
// the tracker's window outputs serve the formal proof only
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/node_alloc/kl_node_alloc_tb.sv" -match "*'live'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/node_alloc/kl_node_alloc_tb.sv" -match "*'oldest'*"
