rtl/kl_pkg.sv
rtl/kl_secded_enc.sv
rtl/kl_secded_dec.sv
rtl/kl_ram.sv
rtl/kl_axil_slave.sv
rtl/kl_command_fifo.sv
rtl/kl_completion_fifo.sv
rtl/kl_csr.sv
dv/unit/csr/kl_csr_if.sv
dv/unit/csr/kl_csr_tb_pkg.sv
dv/unit/csr/tb_kl_csr.sv
