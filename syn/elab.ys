# whole-design elaboration check at the full size, macros as black boxes; the makefile reads the
# design first, once per build
hierarchy -check -top kl_lpm
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
