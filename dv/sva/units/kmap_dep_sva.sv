module kmap_dep_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         slot_phase,
    input logic         slot_hold,
    input logic         dep_vld_i,
    input logic [ 11:1] dep_vld_q,
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic [511:0] m_axis_tdata,
    input logic [ 63:0] m_axis_tkeep,
    input logic         m_axis_tlast,
    input logic [127:0] m_axis_tuser,
    input logic         dep_pkt_out,
    input logic         dep_pkt_drop,
    input logic [127:0] dep_dsc_c11,
    input logic [133:0] dep_md_i,
    input logic [ 15:0] dep_bank_en
);

  `include "kmap_defs.vh"

  // packet valid pipeline moves only when not held
  a_vld_held :
  assert property (@(posedge clk) disable iff (!rst_n) slot_hold |=> $stable(dep_vld_q));

  // the descriptor register takes a header only in its own load cycle
  a_dsc_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !(dep_vld_q[10] && !slot_hold && !slot_phase) |=>
                   $stable(
      dep_dsc_c11
  ));

  // every clock gate opens
  for (genvar bank = 0; bank < N_DEP_BANK; bank++) begin : g_bank
    c_open :
    cover property (@(posedge clk) disable iff (!rst_n) dep_bank_en[bank]);
  end

  // output stream
  a_m_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=>
                   m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ));
  a_m_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !m_axis_tvalid |->
                   m_axis_tkeep == '0 && !m_axis_tlast && m_axis_tuser == '0);
  a_m_drop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && m_axis_tuser[DSC_DROP] |->
                   m_axis_tkeep == '0 && m_axis_tlast);

  // one count per emitted header
  a_pkt_out :
  assert property (@(posedge clk) disable iff (!rst_n) dep_pkt_out == (m_axis_tvalid && m_axis_tready && m_axis_tlast));
  a_pkt_drop :
  assert property (@(posedge clk) disable iff (!rst_n) dep_pkt_drop |-> dep_pkt_out);

  // a dropped header reports no egress flag and no bridge field
  a_drop_no_egr :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && m_axis_tuser[DSC_DROP] |->
                   !m_axis_tuser[DSC_EGR] && m_axis_tuser[DSC_BRIDGE_LO+:DSC_BRIDGE_W] == '0);

  // The descriptor carries the pass of its header. Headers leave in the order
  // they came in, one per last beat, so the passes wait in a queue between.
  bit passes[$];
  logic pass_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passes.delete();
    end else begin
      if (dep_pkt_out) void'(passes.pop_front());
      if (dep_vld_i && !slot_phase && !slot_hold) passes.push_back(dep_md_i[MD_PASS]);
    end
  end

  assign pass_head = passes.size() > 0 ? passes[0] : 1'b0;

  a_dsc_pass :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |->
                   passes.size() > 0 && m_axis_tuser[DSC_PASS] == pass_head);

endmodule
