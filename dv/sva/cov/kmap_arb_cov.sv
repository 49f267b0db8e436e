module kmap_arb_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       slot_phase,
    input logic       slot_hold,
    input logic       s_axis_tvalid,
    input logic       s_axis_tready,
    input logic       s_axis_tlast,
    input logic       s_axis_egr_tvalid,
    input logic       s_axis_egr_tready,
    input logic       s_axis_egr_tlast,
    input logic [7:0] csr_arb_weights
);

  // The grant is read from the two tready lines of an even cycle, and the
  // waiting inputs from the odd cycle before it. An input in the middle of a
  // header waits only with the last beat of that header.
  logic       even;
  logic       odd;
  logic       ingress_beat;
  logic       egress_beat;
  logic       ingress_in_header;
  logic       egress_in_header;
  logic       ingress_waiting;
  logic       egress_waiting;
  logic       last_egress;
  logic       granted;
  logic       grant_egress;
  logic       previous_egress;
  logic       any_grant;
  logic [4:0] run;
  logic [3:0] ingress_weight;
  logic [3:0] egress_weight;
  logic [7:0] decision_weights;

  assign even = !slot_phase && !slot_hold;
  assign odd = slot_phase && !slot_hold;
  assign ingress_beat = s_axis_tvalid && s_axis_tready;
  assign egress_beat = s_axis_egr_tvalid && s_axis_egr_tready;
  assign granted = even && (s_axis_tready || s_axis_egr_tready);
  assign grant_egress = s_axis_egr_tready;
  // The grant of an even cycle was decided under the weights of the odd cycle
  // before it, and ARB can change in between.
  assign ingress_weight = decision_weights[3:0];
  assign egress_weight = decision_weights[7:4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_in_header <= 1'b0;
      egress_in_header <= 1'b0;
      ingress_waiting <= 1'b0;
      egress_waiting <= 1'b0;
      last_egress <= 1'b0;
      previous_egress <= 1'b0;
      any_grant <= 1'b0;
      run <= '0;
      decision_weights <= '0;
    end else begin
      if (ingress_beat) ingress_in_header <= !s_axis_tlast;
      if (egress_beat) egress_in_header <= !s_axis_egr_tlast;
      if (odd) begin
        decision_weights <= csr_arb_weights;
        ingress_waiting  <= s_axis_tvalid && (!ingress_in_header || s_axis_tlast);
        egress_waiting   <= s_axis_egr_tvalid && (!egress_in_header || s_axis_egr_tlast);
      end
      if (ingress_beat && !ingress_in_header) last_egress <= 1'b0;
      if (egress_beat && !egress_in_header) last_egress <= 1'b1;
      if (granted) begin
        previous_egress <= grant_egress;
        any_grant <= 1'b1;
        run <= (any_grant && grant_egress == previous_egress) ? ((run == 5'd31) ? run : run + 5'd1) : 5'd1;
      end
    end
  end

  // each case of the grant
  c_grant_only_ingress :
  cover property (@(posedge clk) disable iff (!rst_n) granted && ingress_waiting && !egress_waiting && !grant_egress);
  c_grant_only_egress :
  cover property (@(posedge clk) disable iff (!rst_n) granted && !ingress_waiting && egress_waiting && grant_egress);
  c_grant_idle_ingress :
  cover property (@(posedge clk) disable iff (!rst_n) granted && !ingress_waiting && !egress_waiting && !last_egress &&
                  !grant_egress);
  c_grant_idle_egress :
  cover property (@(posedge clk) disable iff (!rst_n) granted && !ingress_waiting && !egress_waiting && last_egress &&
                  grant_egress);
  c_grant_both_stay :
  cover property (@(posedge clk) disable iff (!rst_n) granted && ingress_waiting && egress_waiting && any_grant &&
                  grant_egress == previous_egress);
  c_grant_both_switch :
  cover property (@(posedge clk) disable iff (!rst_n) granted && ingress_waiting && egress_waiting && any_grant &&
                  grant_egress != previous_egress);
  c_grant_untaken :
  cover property (@(posedge clk) disable iff (!rst_n) granted &&
                  (grant_egress ? !s_axis_egr_tvalid && s_axis_tvalid : !s_axis_tvalid && s_axis_egr_tvalid));

  // weights at their edges while both inputs wait
  c_weight_ingress_zero :
  cover property (@(posedge clk) disable iff (!rst_n) granted && ingress_waiting && egress_waiting &&
                  ingress_weight == 4'd0 && !previous_egress && run == 5'd1 && grant_egress);
  c_weight_egress_zero :
  cover property (@(posedge clk) disable iff (!rst_n) granted && ingress_waiting && egress_waiting &&
                  egress_weight == 4'd0 && previous_egress && run == 5'd1 && !grant_egress);
  c_weight_ingress_max :
  cover property (@(posedge clk) disable iff (!rst_n) granted && ingress_waiting && egress_waiting &&
                  ingress_weight == 4'd15 && !previous_egress && grant_egress && run == 5'd15);
  c_weight_egress_max :
  cover property (@(posedge clk) disable iff (!rst_n) granted && ingress_waiting && egress_waiting &&
                  egress_weight == 4'd15 && previous_egress && !grant_egress && run == 5'd15);

endmodule
