`verilator_config
// testbench helpers take int indices and wide words and use only the low bits
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/result/*"
// the reference model class sits in the testbench package
lint_off -rule DECLFILENAME -file "*dv/unit/result/kl_result_tb_pkg.sv"
// the package serves every unit, so one unit leaves most of it unused
lint_off -rule UNUSEDPARAM -file "*rtl/kl_pkg.sv"
