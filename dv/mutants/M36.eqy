[options]
splitnets on

[gold]
read_slang rtl/kl_pkg.sv rtl/kl_root_pkg.sv rtl/kl_root_edit.sv --top kl_root_edit
prep -top kl_root_edit
memory_map

[gate]
read_slang rtl/kl_pkg.sv rtl/kl_root_pkg.sv build/mutants/M36/rtl/kl_root_edit.sv --top kl_root_edit
prep -top kl_root_edit
memory_map

[strategy sat]
use sat
depth 5
