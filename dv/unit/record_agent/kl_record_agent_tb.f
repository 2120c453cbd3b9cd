rtl/kl_pkg.sv
rtl/kl_record_pkg.sv
rtl/kl_secded_enc.sv
rtl/kl_secded_dec.sv
rtl/kl_ram.sv
rtl/kl_record_reader.sv
rtl/kl_record_writer.sv
rtl/kl_record_clients.sv
rtl/kl_record_slots.sv
rtl/kl_record_execute.sv
rtl/kl_record_agent.sv
dv/unit/record_agent/kl_record_agent_if.sv
dv/unit/record_agent/kl_record_agent_tb_pkg.sv
dv/unit/record_agent/kl_record_agent_tb.sv
