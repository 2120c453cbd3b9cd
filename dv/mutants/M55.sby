[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS kl_pkg.sv kl_secded_enc.sv kl_secded_dec.sv kl_ram.sv kl_free_list.sv kl_pool_pkg.sv kl_pool_search.sv kl_pool.sv kl_node_alloc.sv kl_node_alloc_gate.sv M55_miter.sv --top kl_node_alloc_m55_miter
prep -top kl_node_alloc_m55_miter
flatten
opt_clean
memory_map
opt_clean

[files]
rtl/kl_pkg.sv
rtl/kl_secded_enc.sv
rtl/kl_secded_dec.sv
rtl/kl_ram.sv
rtl/kl_free_list.sv
rtl/kl_pool_pkg.sv
rtl/kl_pool_search.sv
rtl/kl_pool.sv
rtl/kl_node_alloc.sv
build/mutants/M55/kl_node_alloc_gate.sv
dv/mutants/M55_miter.sv
