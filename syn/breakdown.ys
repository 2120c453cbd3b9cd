# generic gates per RAM wrapper, codec and unit of the 1K-line build, hierarchy kept
read_slang -DSYNTHESIS --keep-hierarchy --ignore-assertions --top kl_lpm -G ROOT_FENCE_LINES=1024 -G ROOT_RUN_LINES=1024 -G STAGE_FENCE_LINES='{8{1024}} -G STAGE_RUN_LINES='{8{1024}} -f rtl/kl_lpm.f syn/macros/fakeram7_2048x39.sv syn/macros/fakeram7_256x256.sv syn/macros/fakeram_256x128.sv syn/macros/fakeram_256x64.sv syn/macros/fakeram7_256x32.sv syn/macros/fakeram7_128x64.sv syn/macros/fakeram_512x8.sv syn/macros/fakeram7_64x28.sv
hierarchy -check -top kl_lpm
synth -run :fine -top kl_lpm
techmap
opt -fast
