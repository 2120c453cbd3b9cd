rtl/kl_pkg.sv
rtl/kl_secded_enc.sv
rtl/kl_secded_dec.sv
rtl/kl_ram.sv
rtl/kl_line_queue.sv
rtl/kl_cluster_copy.sv
rtl/kl_cluster_expand.sv
rtl/kl_cluster_layout.sv
rtl/kl_cluster_builder.sv
dv/unit/cluster_builder/kl_cluster_builder_if.sv
dv/unit/cluster_builder/kl_cluster_builder_tb_pkg.sv
dv/unit/cluster_builder/kl_cluster_builder_tb.sv
