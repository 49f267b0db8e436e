interface kmap_axis_if (
    input logic clk
);
  logic                rst_n;
  logic                tvalid;
  logic                tready;
  logic        [511:0] tdata;
  logic        [ 63:0] tkeep;
  logic                tlast;
  logic        [191:0] tuser;

  // samples of the last rising edge, read by the classes at the falling edge
  int unsigned         cycle = 0;
  logic                fire_q = 1'b0;
  logic                valid_q = 1'b0;
  logic                ready_q = 1'b0;
  logic        [511:0] data_q;
  logic        [ 63:0] keep_q;
  logic                last_q;
  logic        [191:0] user_q;

  always @(posedge clk) begin
    cycle   <= cycle + 1;
    fire_q  <= tvalid && tready;
    valid_q <= tvalid;
    ready_q <= tready;
    data_q  <= tdata;
    keep_q  <= tkeep;
    last_q  <= tlast;
    user_q  <= tuser;
  end
endinterface
