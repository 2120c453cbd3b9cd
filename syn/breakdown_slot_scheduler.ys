# generic gates per lane, codec and RAM wrapper of the write-slot scheduler at the full size,
# hierarchy kept
read_slang -DSYNTHESIS --keep-hierarchy --ignore-assertions --top kl_slot_scheduler -G STAGE_FENCE_LINES='{24576,8192,4096,4096,1024,1024,1024,1024} -G STAGE_RUN_LINES='{98304,32768,32768,32768,12288,12288,8192,8192} -G STAGE_LEAF_LINES='{12288,4096,8192,4096,1536,1536,1024,1024} -f rtl/kl_lpm.f syn/macros/fakeram7_2048x39.sv syn/macros/fakeram7_256x256.sv syn/macros/fakeram_256x128.sv syn/macros/fakeram_256x64.sv syn/macros/fakeram7_256x32.sv syn/macros/fakeram7_128x64.sv syn/macros/fakeram_512x8.sv syn/macros/fakeram7_64x28.sv
hierarchy -check -top kl_slot_scheduler
synth -run :fine -top kl_slot_scheduler
techmap
opt -fast
