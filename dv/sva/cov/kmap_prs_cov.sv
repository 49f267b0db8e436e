module kmap_prs_cov (
    input logic         clk,
    input logic         rst_n,
    input logic         slot_phase,
    input logic         slot_hold,
    input logic         s_axis_tvalid,
    input logic         s_axis_tready,
    input logic         s_axis_tlast,
    input logic         stg_roles_diff,
    input logic         stg_bubble_req,
    input logic         prs_flip_ack,
    input logic         prs_vld_o,
    input logic [133:0] prs_md_o
);

  `include "kmap_defs.vh"

  logic       beat;
  logic       first;
  logic       in_hdr;
  logic       loaded;
  logic [7:0] reason;

  assign beat   = s_axis_tvalid && s_axis_tready;
  assign first  = beat && !in_hdr;
  assign loaded = prs_vld_o && !slot_phase;
  assign reason = prs_md_o[MD_REASON_LO+:MD_REASON_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_hdr <= 1'b0;
    else if (beat) in_hdr <= !s_axis_tlast;
  end

  // header shapes
  c_two_beats :
  cover property (@(posedge clk) disable iff (!rst_n) beat && in_hdr && s_axis_tlast);

  // every drop reason of the parser
  c_drop_runt :
  cover property (@(posedge clk) disable iff (!rst_n) loaded && prs_md_o[MD_DROP] && reason == RSN_RUNT);
  c_drop_depth :
  cover property (@(posedge clk) disable iff (!rst_n) loaded && prs_md_o[MD_DROP] && reason == RSN_DEPTH);
  c_drop_nomatch :
  cover property (@(posedge clk) disable iff (!rst_n) loaded && prs_md_o[MD_DROP] && reason == RSN_NOMATCH);
  c_drop_gap :
  cover property (@(posedge clk) disable iff (!rst_n) loaded && prs_md_o[MD_DROP] && reason == RSN_GAP);

  // commit and ordered command slots between headers
  c_flip_between :
  cover property (@(posedge clk) disable iff (!rst_n) first ##[1:8] prs_flip_ack ##[1:16] first);
  c_flip_roles :
  cover property (@(posedge clk) disable iff (!rst_n) prs_flip_ack && stg_roles_diff);
  c_bubble_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) stg_bubble_req && s_axis_tvalid);

endmodule
