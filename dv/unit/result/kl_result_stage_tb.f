dv/unit/result/kl_result_stage_tb.vlt
rtl/kl_pkg.sv
rtl/kl_secded_enc.sv
rtl/kl_secded_dec.sv
rtl/kl_ram.sv
rtl/kl_result_stage.sv
dv/unit/result/kl_result_tb_pkg.sv
dv/unit/result/kl_result_stage_tb.sv
