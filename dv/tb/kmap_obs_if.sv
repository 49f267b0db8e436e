interface kmap_obs_if (
    input logic clk
);
  logic [10:0] mem_en         [8];
  logic [10:0] mem_en_q       [8];
  logic        ord_go         [8];
  logic        ord_go_q       [8];
  logic        tc_wr          [8];
  logic        tc_wr_q        [8];
  logic [13:0] count_gate     [8];
  logic [13:0] count_gate_q   [8];
  logic        hold;
  logic        hold_q;
  logic        phase;
  logic        phase_q;
  logic        rst_n;
  logic        rst_n_q = 1'b0;

  always @(posedge clk) begin
    mem_en_q <= mem_en;
    ord_go_q <= ord_go;
    tc_wr_q <= tc_wr;
    count_gate_q <= count_gate;
    hold_q <= hold;
    phase_q <= phase;
    rst_n_q <= rst_n;
  end
endinterface
