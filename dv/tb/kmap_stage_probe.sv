// Memory enables, ordered command placement and activity counter gates of a
// stage, taken inside the stage so that a hierarchical build, which hides the
// stage's own nets from the testbench, sees them too. Each clock edge stores
// the values of the cycle that it ends, as the observer interface's registers
// do.
module kmap_stage_probe (
    input logic        clk,
    input logic [ 2:0] stage,
    input logic [10:0] mem_en,
    input logic        ord_go,
    input logic        tc_wr,
    input logic [13:0] count_gate
);
  import "DPI-C" function void kmap_obs_put(
    input int stage,
    input int mem_en,
    input int ord_go,
    input int tc_wr,
    input int count_gate
  );

  always @(posedge clk)
    kmap_obs_put(
        int'(stage), int'(mem_en), int'(ord_go), int'(tc_wr), int'(count_gate));
endmodule

`ifndef KMAP_HIER_TOP
bind kmap_stage kmap_stage_probe u_probe (
    .clk   (clk),
    .stage (stg_id),
    .mem_en(stg_mem_en),
    .ord_go(stg_ord_go),
    .tc_wr (stg_tc_wr),
    .count_gate({u_pwr.pwr_event_en, u_pwr.pwr_counter_en})
);
`endif
