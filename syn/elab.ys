# whole-design elaboration check at the full size, macros as black boxes
read_slang -DSYNTHESIS --top kl_lpm -f rtl/kl_lpm.f syn/macros/blackbox.sv
hierarchy -check -top kl_lpm
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
