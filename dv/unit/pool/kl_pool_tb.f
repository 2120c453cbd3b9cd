rtl/kl_pkg.sv
rtl/kl_secded_enc.sv
rtl/kl_secded_dec.sv
rtl/kl_ram.sv
rtl/kl_pool_pkg.sv
rtl/kl_pool_search.sv
rtl/kl_pool.sv
dv/unit/pool/kl_pool_tb_pkg.sv
dv/unit/pool/kl_pool_if.sv
dv/unit/pool/kl_pool_tb.sv
