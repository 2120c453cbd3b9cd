rtl/kl_pkg.sv
rtl/kl_recirculation.sv
rtl/kl_front_end.sv
rtl/kl_completion_buffer.sv
rtl/kl_epoch_tracker.sv
dv/unit/front/kl_front_smoke_tb.sv
