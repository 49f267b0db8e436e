module kmap_csr_rspq_sva #(
    parameter integer DEPTH = 4,
    parameter integer PTR_W = 2
) (
    input logic           clk,
    input logic           rst_n,
    input logic           rspq_push,
    input logic           rspq_pop,
    input logic           rspq_valid,
    input logic [PTR_W:0] rspq_count
);

  localparam logic [PTR_W:0] FULL = DEPTH[PTR_W:0];

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) rspq_push |-> rspq_count != FULL);
  a_pop_data :
  assert property (@(posedge clk) disable iff (!rst_n) rspq_pop |-> rspq_count != '0);
  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) rspq_count <= FULL);
  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) rspq_valid == (rspq_count != '0));

endmodule
