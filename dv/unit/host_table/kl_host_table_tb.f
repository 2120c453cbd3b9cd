rtl/kl_pkg.sv
rtl/kl_host_pkg.sv
rtl/kl_secded_enc.sv
rtl/kl_secded_dec.sv
rtl/kl_ram.sv
rtl/kl_epoch_tracker.sv
rtl/kl_host_update.sv
rtl/kl_host_rewrite.sv
rtl/kl_host_table.sv
dv/unit/host_table/kl_host_table_if.sv
dv/unit/host_table/kl_host_table_tb_pkg.sv
dv/unit/host_table/kl_host_table_tb.sv
