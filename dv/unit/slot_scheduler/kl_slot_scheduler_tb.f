rtl/kl_pkg.sv
rtl/kl_slot_pkg.sv
rtl/kl_secded_enc.sv
rtl/kl_secded_dec.sv
rtl/kl_ram.sv
rtl/kl_slot_lane.sv
rtl/kl_slot_flip_order.sv
rtl/kl_slot_scheduler.sv
dv/unit/slot_scheduler/kl_slot_scheduler_if.sv
dv/unit/slot_scheduler/kl_slot_scheduler_tb_pkg.sv
dv/unit/slot_scheduler/kl_slot_scheduler_tb.sv
