module kmap_csr_rspq #(
    parameter integer WIDTH = 2,
    parameter integer DEPTH = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             rspq_push,
    input  wire [WIDTH-1:0] rspq_wdata,
    input  wire             rspq_pop,
    output wire             rspq_valid,
    output wire [WIDTH-1:0] rspq_rdata
);

  localparam integer PTR_W = $clog2(DEPTH);

  reg [WIDTH-1:0] rspq_mem[0:DEPTH-1];
  reg [PTR_W-1:0] rspq_wptr;
  reg [PTR_W-1:0] rspq_rptr;
  reg [PTR_W:0] rspq_count;

  integer entry;

  // pointers and fill level
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rspq_wptr  <= {PTR_W{1'b0}};
      rspq_rptr  <= {PTR_W{1'b0}};
      rspq_count <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (rspq_push) begin
        rspq_wptr <= rspq_wptr + 1'b1;
      end
      if (rspq_pop) begin
        rspq_rptr <= rspq_rptr + 1'b1;
      end
      if (rspq_push && !rspq_pop) begin
        rspq_count <= rspq_count + 1'b1;
      end else if (!rspq_push && rspq_pop) begin
        rspq_count <= rspq_count - 1'b1;
      end
    end
  end

  // storage, reset so that the response pins are never unknown
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        rspq_mem[entry] <= {WIDTH{1'b0}};
      end
    end else if (rspq_push) begin
      rspq_mem[rspq_wptr] <= rspq_wdata;
    end
  end

  assign rspq_valid = (rspq_count != {(PTR_W + 1) {1'b0}});
  assign rspq_rdata = rspq_mem[rspq_rptr];

endmodule
