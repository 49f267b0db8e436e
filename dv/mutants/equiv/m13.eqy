[gold]
read_verilog -Irtl/include rtl/dep/kmap_dep_dsc.v
prep -top kmap_dep_dsc

[gate]
read_verilog -Irtl/include build/equiv/m13/rtl/dep/kmap_dep_dsc.v
prep -top kmap_dep_dsc

# the mutated length and delta differ only where the descriptor does not take them
[match kmap_dep_dsc]
gold-nomatch outlen_c4
gold-nomatch delta_c4

[partition *]
merge *

[strategy sat]
use sat
