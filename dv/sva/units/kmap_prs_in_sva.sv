module kmap_prs_in_sva (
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
    input logic       csr_sweep_done,
    input logic [7:0] csr_arb_weights,
    input logic       in_grant_q,
    input logic       in_turn_q,
    input logic [3:0] in_run_q,
    input logic       in_slot_free,
    input logic       prs_pkt_in,
    input logic       prs_pkt_egr
);

  logic [1:0] valid;
  logic [1:0] ready;
  logic [1:0] last;
  logic [1:0] beat;
  logic [1:0] first;
  logic [1:0] second_due;
  logic [1:0] discard;
  logic [1:0] discard_next;
  logic [1:0] waiting;
  logic [3:0] weight[2];
  logic [3:0] counted_weight[2];
  logic [3:0] streak;
  logic streak_input;
  logic taken_by;
  logic any_taken;
  logic both_q;
  logic [7:0] weights_q;

  assign valid = {s_axis_egr_tvalid, s_axis_tvalid};
  assign ready = {s_axis_egr_tready, s_axis_tready};
  assign last = {s_axis_egr_tlast, s_axis_tlast};
  assign beat = valid & ready;

  // a weight of zero counts as one
  assign weight[0] = csr_arb_weights[3:0] == 4'd0 ? 4'd1 : csr_arb_weights[3:0];
  assign weight[1] = csr_arb_weights[7:4] == 4'd0 ? 4'd1 : csr_arb_weights[7:4];

  // The streak of a cycle was counted under the weights of the cycle before,
  // which differ from csr_arb_weights in the cycle of a change to ARB.
  assign counted_weight[0] = weights_q[3:0] == 4'd0 ? 4'd1 : weights_q[3:0];
  assign counted_weight[1] = weights_q[7:4] == 4'd0 ? 4'd1 : weights_q[7:4];

  // framing of each input, from its own beats
  for (genvar i = 0; i < 2; i++) begin : g_input
    assign first[i] = beat[i] && !second_due[i] && !discard[i];
    assign discard_next[i] = (second_due[i] && !(valid[i] && last[i])) ||
        (discard[i] && !(valid[i] && last[i]));
    assign waiting[i] = valid[i] && !discard_next[i];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        second_due[i] <= 1'b0;
        discard[i] <= 1'b0;
      end else if (!slot_hold) begin
        second_due[i] <= first[i] && !last[i];
        discard[i] <= discard_next[i];
      end
    end
  end

  // input of the last accepted first beat, and the run of grants under both waiting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_by <= 1'b0;
      both_q <= 1'b0;
      weights_q <= '0;
      streak <= '0;
      streak_input <= 1'b0;
    end else begin
      weights_q <= csr_arb_weights;
      if (|first) taken_by <= first[1];
      if (slot_phase && !slot_hold) both_q <= &waiting;
      if (weights_q != csr_arb_weights) streak <= '0;
      else if (!slot_hold && !slot_phase && in_slot_free) begin
        if (both_q && in_grant_q == streak_input && streak != 4'd15) streak <= streak + 4'd1;
        else if (both_q) begin
          streak <= 4'd1;
          streak_input <= in_grant_q;
        end else streak <= '0;
      end
    end
  end

  assign any_taken = |first;

  // first beats
  a_first_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(&first));
  a_first_even :
  assert property (@(posedge clk) disable iff (!rst_n) any_taken |-> !slot_phase);
  a_first_granted :
  assert property (@(posedge clk) disable iff (!rst_n) any_taken |-> first[in_grant_q]);

  // grant from the waiting inputs of the odd cycle before
  a_grant_one :
  assert property (@(posedge clk) disable iff (!rst_n) slot_phase && !slot_hold && (waiting == 2'b01)
                   |=> in_grant_q == 1'b0);
  a_grant_other :
  assert property (@(posedge clk) disable iff (!rst_n) slot_phase && !slot_hold && (waiting == 2'b10)
                   |=> in_grant_q == 1'b1);
  a_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n) slot_phase && !slot_hold && (waiting == 2'b00)
                   |=> in_grant_q == taken_by);
  a_grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !(slot_phase && !slot_hold) |=> $stable(
      in_grant_q
  ));

  // under both waiting the run of one input never passes its weight
  a_run_weight :
  assert property (@(posedge clk) disable iff (!rst_n) slot_phase && !slot_hold && (&waiting) &&
                   in_run_q >= weight[in_turn_q] |=> in_grant_q != $past(
      in_turn_q
  ));
  a_streak_weight :
  assert property (@(posedge clk) disable iff (!rst_n) streak <= counted_weight[streak_input]);

  // second beats and discards
  a_ready_odd :
  assert property (@(posedge clk) disable iff (!rst_n) slot_phase && ready[0] |-> second_due[0] ||
                   discard[0]);
  a_ready_odd_egr :
  assert property (@(posedge clk) disable iff (!rst_n) slot_phase && ready[1] |-> second_due[1] ||
                   discard[1]);
  a_second_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(&second_due));
  a_ready_even :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_phase && (&ready) |-> |discard);

  // closed while in reset and before the sweep ends
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> ready == 2'b00);
  a_ready_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !csr_sweep_done |-> ready == 2'b00);

  // counts
  a_pkt_in :
  assert property (@(posedge clk) disable iff (!rst_n) any_taken |=> prs_pkt_in);
  a_pkt_in_only :
  assert property (@(posedge clk) disable iff (!rst_n) !any_taken |=> !prs_pkt_in);
  a_pkt_egr :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> prs_pkt_egr == $past(first[1]));

  // grant cases and weight edges
  c_only_ingress :
  cover property (@(posedge clk) disable iff (!rst_n) slot_phase && !slot_hold && waiting == 2'b01);
  c_only_egress :
  cover property (@(posedge clk) disable iff (!rst_n) slot_phase && !slot_hold && waiting == 2'b10);
  c_neither :
  cover property (@(posedge clk) disable iff (!rst_n) slot_phase && !slot_hold && waiting == 2'b00 &&
                  taken_by);
  c_both_kept :
  cover property (@(posedge clk) disable iff (!rst_n) slot_phase && !slot_hold && (&waiting) ##1
                  in_grant_q == $past(
      in_turn_q
  ));
  c_both_switched :
  cover property (@(posedge clk) disable iff (!rst_n) slot_phase && !slot_hold && (&waiting) ##1
                  in_grant_q != $past(
      in_turn_q
  ));
  c_weight_one :
  cover property (@(posedge clk) disable iff (!rst_n) slot_phase && !slot_hold && (&waiting) &&
                  weight[in_turn_q] == 4'd1 && in_run_q == 4'd1);
  c_weight_fifteen :
  cover property (@(posedge clk) disable iff (!rst_n) slot_phase && !slot_hold && (&waiting) &&
                  weight[in_turn_q] == 4'd15 && in_run_q == 4'd15);

endmodule
