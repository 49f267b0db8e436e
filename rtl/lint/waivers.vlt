`verilator_config
// the shared include files declare every figure, each module uses a few
lint_off -rule UNUSEDPARAM -file "rtl/include/*.vh"
// the reset synchronizer is the one place where reset is sampled as data
lint_off -rule SYNCASYNCNET -file "rtl/lib/kmap_rst_sync.v"
// the decoder instantiates the encoder, and both define the same position helper
lint_off -rule VARHIDDEN -file "rtl/lib/kmap_secded_enc.v"
