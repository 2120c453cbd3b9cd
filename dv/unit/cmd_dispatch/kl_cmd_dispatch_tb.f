rtl/kl_pkg.sv
rtl/kl_update_pkg.sv
rtl/kl_host_pkg.sv
rtl/kl_epoch_tracker.sv
rtl/kl_cmd_check.sv
rtl/kl_node_locks.sv
rtl/kl_cmd_waiting.sv
rtl/kl_cmd_aside.sv
rtl/kl_cmd_dispatch.sv
dv/unit/cmd_dispatch/kl_cmd_dispatch_tb_pkg.sv
dv/unit/cmd_dispatch/kl_cmd_dispatch_if.sv
dv/unit/cmd_dispatch/kl_cmd_dispatch_tb.sv
