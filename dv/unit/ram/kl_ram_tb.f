rtl/kl_pkg.sv
rtl/kl_secded_enc.sv
rtl/kl_secded_dec.sv
rtl/kl_ram.sv
dv/unit/ram/kl_secded_model_pkg.sv
dv/unit/ram/kl_ram_tb.sv
