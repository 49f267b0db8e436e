interface kmap_axil_if (
    input logic clk
);
  logic        rst_n;
  logic        awvalid;
  logic        awready;
  logic [15:0] awaddr;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [15:0] araddr;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        irq;

  int unsigned cycle = 0;
  logic        aw_fire_q = 1'b0;
  logic        w_fire_q = 1'b0;
  logic        b_fire_q = 1'b0;
  logic        ar_fire_q = 1'b0;
  logic        r_fire_q = 1'b0;
  logic [ 1:0] bresp_q;
  logic [ 1:0] rresp_q;
  logic [31:0] rdata_q;
  logic        irq_q;

  // cycles in which a write address and a read address are both presented
  int unsigned both_valid_cycles = 0;

  always @(posedge clk) begin
    cycle     <= cycle + 1;
    aw_fire_q <= awvalid && awready;
    w_fire_q  <= wvalid && wready;
    b_fire_q  <= bvalid && bready;
    ar_fire_q <= arvalid && arready;
    r_fire_q  <= rvalid && rready;
    bresp_q   <= bresp;
    rresp_q   <= rresp;
    rdata_q   <= rdata;
    irq_q     <= irq;
    if (rst_n && awvalid && arvalid) both_valid_cycles <= both_valid_cycles + 1;
  end
endinterface
