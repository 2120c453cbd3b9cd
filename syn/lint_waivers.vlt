`verilator_config

// package constants serve the testbench and units that use only some of them
lint_off -rule UNUSEDPARAM -file "*/kl_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/kl_update_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/kl_slot_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/kl_record_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/kl_host_pkg.sv"

// the host-route functions take whole slot words and read the fields that their test needs
lint_off -rule UNUSEDSIGNAL -file "*/kl_host_pkg.sv"

// the lookup's generation is read only by the host-route table of build B
lint_off -rule UNUSEDSIGNAL -file "*/kl_result_stage.sv" -match "*'i_token'[17:0]*"
lint_off -rule UNUSEDSIGNAL -file "*/kl_recirculation.sv" -match "*'i_token'[17:0]*"

// the node port carries writes only, so its read response has no reader
lint_off -rule UNUSEDSIGNAL -file "*/kl_lpm.sv" -match "*'slot_rsp*"

// unused outputs of the epoch tracker
lint_off -rule PINCONNECTEMPTY -file "*/kl_lpm.sv"

// the result writer keeps or poisons whole words, so the corrected flags of its reads have no reader
lint_off -rule UNUSEDSIGNAL -file "*/kl_result_writer.sv" -match "*'i_slot_rsp'*"

// the change engine rebuilds a node from its record when an ancestor read is uncorrectable, so it
// has no use for the per-word corrected flags of its slot reads, nor for the builder's whole-node
// leaf flag, which the per-line mask replaces
lint_off -rule UNUSEDSIGNAL -file "*/kl_change_engine.sv" -match "*'i_ancestor_rsp'*"
lint_off -rule PINCONNECTEMPTY -file "*/kl_change_engine.sv"

// the field checks of the dispatcher read only the checked fields of a command
lint_off -rule UNUSEDSIGNAL -file "*/kl_cmd_check.sv" -match "*'i_cmd'*"
