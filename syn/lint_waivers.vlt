`verilator_config

// package constants serve the testbench and units that use only some of them
lint_off -rule UNUSEDPARAM -file "*/kl_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/kl_update_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/kl_slot_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/kl_record_pkg.sv"

// the node port carries writes only, so its read response has no reader
lint_off -rule UNUSEDSIGNAL -file "*/kl_lpm.sv" -match "*'slot_rsp*"

// unused outputs of the epoch tracker
lint_off -rule PINCONNECTEMPTY -file "*/kl_lpm.sv"

// the result writer keeps or poisons whole words, so the corrected flags of its reads have no reader
lint_off -rule UNUSEDSIGNAL -file "*/kl_result_writer.sv" -match "*'i_slot_rsp'*"
