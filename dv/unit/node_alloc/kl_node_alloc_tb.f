rtl/kl_pkg.sv
rtl/kl_secded_enc.sv
rtl/kl_secded_dec.sv
rtl/kl_ram.sv
rtl/kl_epoch_tracker.sv
rtl/kl_free_list.sv
rtl/kl_pool_pkg.sv
rtl/kl_pool_search.sv
rtl/kl_pool.sv
rtl/kl_node_alloc.sv
dv/unit/node_alloc/kl_node_alloc_tb_pkg.sv
dv/unit/node_alloc/kl_node_alloc_if.sv
dv/unit/node_alloc/kl_node_alloc_tb.sv
