rtl/kl_pkg.sv
rtl/kl_secded_enc.sv
rtl/kl_secded_dec.sv
rtl/kl_ram.sv
rtl/kl_recirculation.sv
rtl/kl_front_end.sv
rtl/kl_completion_buffer.sv
rtl/kl_epoch_tracker.sv
rtl/kl_root_combine.sv
rtl/kl_root_stage.sv
rtl/kl_walk_select.sv
rtl/kl_walk_stage.sv
rtl/kl_result_stage.sv
rtl/kl_axil_slave.sv
rtl/kl_command_fifo.sv
rtl/kl_completion_fifo.sv
rtl/kl_csr.sv
rtl/kl_lpm.sv
