# whole-design elaboration check at the full size, macros as black boxes
read_slang -DSYNTHESIS --top kl_lpm -f rtl/kl_lpm.f syn/macros/fakeram7_2048x39.sv syn/macros/fakeram7_256x256.sv syn/macros/fakeram_256x128.sv syn/macros/fakeram_256x64.sv syn/macros/fakeram7_256x32.sv syn/macros/fakeram7_128x64.sv syn/macros/fakeram_512x8.sv syn/macros/fakeram7_64x28.sv
hierarchy -check -top kl_lpm
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
