`verilator_config
// the classes drive and sample the interface through a virtual interface, which lint cannot follow
lint_off -rule UNDRIVEN -file "*dv/unit/record_agent/kl_record_agent_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/record_agent/kl_record_agent_if.sv"
// class members are set and read through handles, which lint does not follow either
lint_off -rule UNDRIVEN -file "*dv/unit/record_agent/kl_record_agent_tb_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/record_agent/kl_record_agent_tb_pkg.sv"
// the testbench classes share one package
lint_off -rule DECLFILENAME -file "*dv/unit/record_agent/kl_record_agent_tb_pkg.sv"
// client numbers are plain integers in the test tasks
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/record_agent/kl_record_agent_tb.sv" -match "*'k'*"
// the unit uses few of the block constants
lint_off -rule UNUSEDPARAM -file "*rtl/kl_pkg.sv"
