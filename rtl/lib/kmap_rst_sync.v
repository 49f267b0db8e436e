module kmap_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n
);

  reg [1:0] rst_sync_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_sync_q <= 2'b00;
    end else begin
      rst_sync_q <= {rst_sync_q[0], 1'b1};
    end
  end

  assign rst_sync_n = rst_sync_q[1];

endmodule
