# the ports of one change context at the full size, for the engine run that keeps its contexts
# as black boxes
read_slang -DSYNTHESIS --ignore-assertions --top kl_change_context -G STAGE_RUN_LINES='{98304,32768,32768,32768,12288,12288,8192,8192} -G STAGE_LEAF_LINES='{12288,4096,8192,4096,1536,1536,1024,1024} --blackboxed-module kl_change_walk --blackboxed-module kl_change_level --blackboxed-module kl_change_unit_list -f rtl/kl_lpm.f syn/macros/fakeram7_2048x39.sv syn/macros/fakeram7_256x256.sv syn/macros/fakeram_256x128.sv syn/macros/fakeram_256x64.sv syn/macros/fakeram7_256x32.sv syn/macros/fakeram7_128x64.sv syn/macros/fakeram_512x8.sv syn/macros/fakeram7_64x28.sv
