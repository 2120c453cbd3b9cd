# The bmc task is the proof that make formal runs: conservation, single allocation and reuse only
# after the grace period hold in every trace of 16 cycles that starts with a reset cycle. The
# prove task adds the lemmas for k-induction, which do not yet close, and make formal does not run
# it. kl_ram is replaced by kl_ram_model, a plain flop array behind the same ports that stores the
# check bits but returns the data undecoded, because no word is flipped or poisoned here.

[tasks]
bmc
cover
prove

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 18
prove: mode prove
prove: depth 3
bmc: timeout 720
cover: timeout 720

[engines]
bmc: abc bmc3
cover: smtbmc yices
prove: smtbmc yices

[script]
bmc: read_slang -DSYNTHESIS -DFORMAL --top kl_node_alloc_formal kl_pkg.sv kl_pool_pkg.sv kl_secded_enc.sv kl_secded_dec.sv kl_ram_model.sv kl_epoch_tracker.sv kl_free_list.sv kl_pool_search.sv kl_pool.sv kl_node_alloc.sv kl_node_alloc_props.sv kl_node_alloc_formal.sv
cover: read_slang -DSYNTHESIS -DFORMAL --top kl_node_alloc_formal kl_pkg.sv kl_pool_pkg.sv kl_secded_enc.sv kl_secded_dec.sv kl_ram_model.sv kl_epoch_tracker.sv kl_free_list.sv kl_pool_search.sv kl_pool.sv kl_node_alloc.sv kl_node_alloc_props.sv kl_node_alloc_formal.sv
prove: read_slang -DSYNTHESIS -DFORMAL -DKL_LEMMAS --top kl_node_alloc_formal kl_pkg.sv kl_pool_pkg.sv kl_secded_enc.sv kl_secded_dec.sv kl_ram_model.sv kl_epoch_tracker.sv kl_free_list.sv kl_pool_search.sv kl_pool.sv kl_node_alloc.sv kl_node_alloc_props.sv kl_free_list_lemma.sv kl_pool_lemma.sv kl_node_alloc_formal.sv
prep -top kl_node_alloc_formal
flatten
memory_map
opt -fast
bmc: techmap
bmc: opt -fast
setundef -anyseq

[files]
rtl/kl_pkg.sv
rtl/kl_pool_pkg.sv
rtl/kl_secded_enc.sv
rtl/kl_secded_dec.sv
dv/formal/node_alloc/kl_ram_model.sv
rtl/kl_epoch_tracker.sv
rtl/kl_free_list.sv
rtl/kl_pool_search.sv
rtl/kl_pool.sv
rtl/kl_node_alloc.sv
dv/formal/node_alloc/kl_node_alloc_props.sv
dv/formal/node_alloc/kl_free_list_lemma.sv
dv/formal/node_alloc/kl_pool_lemma.sv
dv/formal/node_alloc/kl_node_alloc_formal.sv
