rtl/kl_pkg.sv
rtl/kl_slot_pkg.sv
rtl/kl_scrubber.sv
dv/unit/scrubber/kl_scrubber_tb_pkg.sv
dv/unit/scrubber/kl_scrubber_tb.sv
