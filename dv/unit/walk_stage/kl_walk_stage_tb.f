rtl/kl_pkg.sv
rtl/kl_secded_enc.sv
rtl/kl_secded_dec.sv
rtl/kl_ram.sv
rtl/kl_walk_select.sv
rtl/kl_walk_stage.sv
dv/unit/walk_stage/kl_walk_stage_if.sv
dv/unit/walk_stage/kl_walk_stage_tb_pkg.sv
dv/unit/walk_stage/kl_walk_stage_tb.sv
