[options]
mode prove
# the answer and match registers run on gated clocks of the unit's own clock gates
multiclock on

[engines]
abc pdr

[script]
read_slang -U SYNTHESIS -I . kmap_icg.v kmap_prog_bank.v kmap_tcam.v kmap_tcam_formal.sv --top kmap_tcam_formal
prep -top kmap_tcam_formal
# out-of-range part-selects give x, taken as any value, which only widens the proof
setundef -anyseq

[files]
rtl/lib/kmap_icg.v
rtl/lib/kmap_prog_bank.v
rtl/stage/kmap_tcam.v
rtl/include/kmap_defs.vh
rtl/include/kmap_regs.vh
dv/formal/tcam/kmap_tcam_formal.sv
