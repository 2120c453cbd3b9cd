[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 60
bmc: mode bmc
bmc: depth 14

[engines]
prove: smtbmc yices
cover: smtbmc yices
bmc: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top kl_node_alloc_formal kl_pkg.sv kl_pool_pkg.sv kl_secded_enc.sv kl_secded_dec.sv kl_ram.sv kl_epoch_tracker.sv kl_free_list.sv kl_pool_search.sv kl_pool.sv kl_node_alloc.sv kl_node_alloc_props.sv kl_free_list_lemma.sv kl_pool_lemma.sv kl_node_alloc_formal.sv
prep -top kl_node_alloc_formal
flatten
memory_map
opt -fast

[files]
rtl/kl_pkg.sv
rtl/kl_pool_pkg.sv
rtl/kl_secded_enc.sv
rtl/kl_secded_dec.sv
rtl/kl_ram.sv
rtl/kl_epoch_tracker.sv
rtl/kl_free_list.sv
rtl/kl_pool_search.sv
rtl/kl_pool.sv
rtl/kl_node_alloc.sv
dv/formal/node_alloc/kl_node_alloc_props.sv
dv/formal/node_alloc/kl_free_list_lemma.sv
dv/formal/node_alloc/kl_pool_lemma.sv
dv/formal/node_alloc/kl_node_alloc_formal.sv
