[options]
mode prove

[engines]
abc pdr

[script]
read -formal kmap_secded_enc.v kmap_secded_dec.v kmap_rmw.v
read -formal -sv kmap_rmw_fwd.sv
prep -top kmap_rmw_fwd

[files]
../../../rtl/include/kmap_defs.vh
../../../rtl/include/kmap_regs.vh
../../../rtl/lib/kmap_secded_enc.v
../../../rtl/lib/kmap_secded_dec.v
../../../rtl/stage/kmap_rmw.v
kmap_rmw_fwd.sv
