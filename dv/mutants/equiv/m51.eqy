[gold]
read_verilog -Irtl/include rtl/stage/kmap_seq_res.v
prep -top kmap_seq_res

[gate]
read_verilog -Irtl/include build/equiv/m51/rtl/stage/kmap_seq_res.v
prep -top kmap_seq_res

# the control word starts at bit 0 of the sequencer word (SQC_CTRL_LO), so the
# mutated index subtracts zero where the design adds it
[partition *]
merge *

[strategy sat]
use sat
