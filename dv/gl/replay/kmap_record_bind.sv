bind kmap_csr kmap_csr_record #(
    .STAGES(STAGES)
) u_record (
    `define KMAP_IN(name, width) .name(name),
    `define KMAP_OUT(name, width) .name(name),
    `include "kmap_csr_ports.vh"
    .clk(clk)
);

// The stage, parser and deparser are blocks of their own in the hierarchical
// build, whose own verilation takes these.
`ifndef KMAP_HIER_TOP
bind kmap_prs kmap_prs_record u_record (
    `include "kmap_prs_ports.vh"
    .clk(clk)
);

bind kmap_dep kmap_dep_record u_record (
    `include "kmap_dep_ports.vh"
    .clk(clk)
);

bind kmap_stage kmap_stage_record u_record (
    `include "kmap_stage_ports.vh"
    .clk(clk)
);
`endif

`undef KMAP_IN
`undef KMAP_OUT
