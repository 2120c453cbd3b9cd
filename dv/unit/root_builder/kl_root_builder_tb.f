rtl/kl_pkg.sv
rtl/kl_root_pkg.sv
rtl/kl_secded_enc.sv
rtl/kl_secded_dec.sv
rtl/kl_ram.sv
rtl/kl_root_edit.sv
rtl/kl_root_builder.sv
dv/unit/root_builder/kl_root_builder_if.sv
dv/unit/root_builder/kl_root_builder_tb_pkg.sv
dv/unit/root_builder/kl_root_builder_tb.sv
