--timescale 1ns/1ps
+incdir+dv/tb
dv/tb/kl_tb.vlt
-f rtl/kl_lpm.f
dv/tb/kl_tb_pkg.sv
dv/tb/kl_tb_sys_if.sv
dv/tb/kl_tb_lookup_if.sv
dv/tb/kl_tb_axil_if.sv
dv/tb/kl_tb_axi_if.sv
dv/tb/kl_tb_backdoor_if.sv
dv/tb/kl_tb_top.sv
