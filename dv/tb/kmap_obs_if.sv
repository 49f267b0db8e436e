interface kmap_obs_if (
    input logic clk
);
  logic [8:0] mem_en  [8];
  logic [8:0] mem_en_q[8];
  logic       rst_n;
  logic       rst_n_q = 1'b0;

  always @(posedge clk) begin
    mem_en_q <= mem_en;
    rst_n_q  <= rst_n;
  end
endinterface
