`verilator_config

// package constants serve the testbench and units that use only some of them
lint_off -rule UNUSEDPARAM -file "*/kl_pkg.sv"

// the update side of the top is not present yet: its command, completion, host-memory and
// slot-port signals are tied off or left open until the write-slot scheduler and dispatcher land
lint_off -rule UNUSEDSIGNAL -file "*/kl_lpm.sv" -match "*i_m_axi_*"
lint_off -rule UNUSEDSIGNAL -file "*/kl_lpm.sv" -match "*'cmd*"
lint_off -rule UNUSEDSIGNAL -file "*/kl_lpm.sv" -match "*'cpl_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*/kl_lpm.sv" -match "*'free_select'*"
lint_off -rule UNUSEDSIGNAL -file "*/kl_lpm.sv" -match "*'record_base'*"
lint_off -rule UNUSEDSIGNAL -file "*/kl_lpm.sv" -match "*'scrub_enable'*"
lint_off -rule PINCONNECTEMPTY -file "*/kl_lpm.sv"
