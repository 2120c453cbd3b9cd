rtl/kl_pkg.sv
rtl/kl_secded_enc.sv
rtl/kl_secded_dec.sv
rtl/kl_ram.sv
rtl/kl_root_combine.sv
rtl/kl_root_stage.sv
dv/unit/root/kl_root_stage_tb.sv
