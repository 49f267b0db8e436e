module kmap_mtr_meter_cov (
    input logic        clk,
    input logic        meter_load_c9,
    input logic        meter_old_c10,
    input logic        meter_long_c10,
    input logic        meter_red_c10,
    input logic [ 1:0] meter_pre_c10,
    input logic [31:0] meter_plevel_c10,
    input logic [31:0] meter_clevel_c10,
    input logic [23:0] meter_pbs_c10,
    input logic [23:0] meter_cbs_c10
);

  // The meter unit has no reset, so the covers start from the first operation.
  logic used_c10 = 1'b0;

  always @(posedge clk) used_c10 <= meter_load_c9;

  // timestamps and refill
  c_stamp_behind :
  cover property (@(posedge clk) used_c10 && meter_old_c10);
  c_long_idle :
  cover property (@(posedge clk) used_c10 && meter_long_c10);
  c_peak_full :
  cover property (@(posedge clk) used_c10 && meter_plevel_c10 == {meter_pbs_c10, 8'd0});
  c_full_after_wrap :
  cover property (@(posedge clk) used_c10 && (meter_old_c10 || meter_long_c10) &&
                  meter_plevel_c10 == {meter_pbs_c10, 8'd0});

  // color aware
  c_pre_red :
  cover property (@(posedge clk) used_c10 && meter_pre_c10[1] && meter_red_c10);

endmodule
