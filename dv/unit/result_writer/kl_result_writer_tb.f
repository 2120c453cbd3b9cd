rtl/kl_pkg.sv
rtl/kl_slot_pkg.sv
rtl/kl_update_pkg.sv
rtl/kl_result_writer.sv
dv/unit/result_writer/kl_result_writer_tb_pkg.sv
dv/unit/result_writer/kl_result_writer_if.sv
dv/unit/result_writer/kl_result_writer_tb.sv
