`verilator_config
// the testbench loads tables and flips banks by writing the design's arrays between edges
lint_off -rule MULTIDRIVEN -file "*" -match "*mem_r*"
lint_off -rule MULTIDRIVEN -file "*" -match "*bank_select_r*"
// testbench classes pass narrow fields to int arguments and counters; zero extension is meant
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
