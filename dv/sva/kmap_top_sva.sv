module kmap_top_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axis_tvalid,
    input logic         s_axis_tready,
    input logic [511:0] s_axis_tdata,
    input logic [ 63:0] s_axis_tkeep,
    input logic         s_axis_tlast,
    input logic [ 87:0] s_axis_tuser,
    input logic         s_axis_egr_tvalid,
    input logic         s_axis_egr_tready,
    input logic [511:0] s_axis_egr_tdata,
    input logic [ 63:0] s_axis_egr_tkeep,
    input logic         s_axis_egr_tlast,
    input logic [191:0] s_axis_egr_tuser,
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic [511:0] m_axis_tdata,
    input logic [ 63:0] m_axis_tkeep,
    input logic         m_axis_tlast,
    input logic [127:0] m_axis_tuser,
    input logic         s_axil_awvalid,
    input logic         s_axil_awready,
    input logic [ 15:0] s_axil_awaddr,
    input logic         s_axil_wvalid,
    input logic         s_axil_wready,
    input logic [ 31:0] s_axil_wdata,
    input logic         s_axil_bvalid,
    input logic         s_axil_bready,
    input logic [  1:0] s_axil_bresp,
    input logic         s_axil_arvalid,
    input logic         s_axil_arready,
    input logic [ 15:0] s_axil_araddr,
    input logic         s_axil_rvalid,
    input logic         s_axil_rready,
    input logic [ 31:0] s_axil_rdata,
    input logic [  1:0] s_axil_rresp,
    input logic         irq
);

  logic s_fire;
  logic m_fire;
  logic s_in_hdr;
  logic s_first;
  logic e_fire;
  logic e_in_hdr;
  logic e_first;
  logic m_in_hdr;
  // outstanding transfers, deeper than any slave's queue
  logic [4:0] w_open;
  logic [4:0] r_open;
  logic aw_seen;
  logic w_seen;
  logic [1:0] warm = 2'd0;
  logic [3:0] m_stall;
  logic [511:0] m_keep_bits;

  // flops reset at the first edge, since rst_n is low from time zero without a falling edge
  always @(posedge clk) if (warm != 2'd3) warm <= warm + 2'd1;

  assign s_fire  = s_axis_tvalid && s_axis_tready;
  assign m_fire  = m_axis_tvalid && m_axis_tready;
  assign s_first = s_fire && !s_in_hdr;
  assign e_fire  = s_axis_egr_tvalid && s_axis_egr_tready;
  assign e_first = e_fire && !e_in_hdr;

  always_comb for (int i = 0; i < 64; i++) m_keep_bits[8*i+:8] = {8{m_axis_tkeep[i]}};

  // header and response tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_in_hdr <= 1'b0;
      e_in_hdr <= 1'b0;
      m_in_hdr <= 1'b0;
      m_stall  <= '0;
      aw_seen  <= 1'b0;
      w_seen   <= 1'b0;
      w_open   <= '0;
      r_open   <= '0;
    end else begin
      m_stall <= {m_stall[2:0], !m_axis_tready};
      if (s_fire) s_in_hdr <= !s_axis_tlast;
      if (e_fire) e_in_hdr <= !s_axis_egr_tlast;
      if (m_fire) m_in_hdr <= !m_axis_tlast;
      if (s_axil_awvalid && s_axil_awready && !(w_seen || (s_axil_wvalid && s_axil_wready)))
        aw_seen <= 1'b1;
      if (s_axil_wvalid && s_axil_wready && !(aw_seen || (s_axil_awvalid && s_axil_awready)))
        w_seen <= 1'b1;
      if ((aw_seen || (s_axil_awvalid && s_axil_awready)) && (w_seen || (s_axil_wvalid && s_axil_wready))) begin
        aw_seen <= 1'b0;
        w_seen  <= 1'b0;
      end
      w_open <= w_open
          + (((aw_seen || (s_axil_awvalid && s_axil_awready)) && (w_seen || (s_axil_wvalid && s_axil_wready))) ? 5'd1 : 5'd0)
          - ((s_axil_bvalid && s_axil_bready) ? 5'd1 : 5'd0);
      r_open <= r_open + ((s_axil_arvalid && s_axil_arready) ? 5'd1 : 5'd0)
          - ((s_axil_rvalid && s_axil_rready) ? 5'd1 : 5'd0);
    end
  end

  // nothing is accepted or offered in reset
  a_rst_quiet :
  assert property (@(posedge clk) warm == 2'd3 && !rst_n |-> !s_axis_tready && !s_axis_egr_tready && !m_axis_tvalid && !s_axil_awready &&
                   !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !irq);

  // The synchronizer holds the block in reset for the first two edges with rst_n high.
  a_rst_release :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> (!s_axil_awready && !s_axil_wready && !s_axil_arready) [* 2]);

  // input stream, driven by the testbench
  a_s_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid);
  a_s_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && !s_axis_tready |=> $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tkeep
  ) && $stable(
      s_axis_tlast
  ) && $stable(
      s_axis_tuser
  ));

  a_e_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_egr_tvalid && !s_axis_egr_tready |=>
                   s_axis_egr_tvalid);
  a_e_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_egr_tvalid && !s_axis_egr_tready |=>
                   $stable(
      s_axis_egr_tdata
  ) && $stable(
      s_axis_egr_tkeep
  ) && $stable(
      s_axis_egr_tlast
  ) && $stable(
      s_axis_egr_tuser
  ));

  // first beats of both inputs one slot apart, second beat taken in the next
  // cycle unless the output hold froze it
  a_s_first_apart :
  assert property (@(posedge clk) disable iff (!rst_n) s_first || e_first |=> !s_first && !e_first);
  a_s_first_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_first && e_first));
  a_s_second_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_first && !s_axis_tlast && m_stall == '0 &&
                   m_axis_tready |=> s_axis_tready);
  a_e_second_ready :
  assert property (@(posedge clk) disable iff (!rst_n) e_first && !s_axis_egr_tlast && m_stall == '0 &&
                   m_axis_tready |=> s_axis_egr_tready);

  // output stream
  a_m_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);
  a_m_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ));
  a_m_keep :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |->
                   ((m_axis_tkeep & (m_axis_tkeep + 64'd1)) == 64'd0));
  a_m_keep_zero :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> (m_axis_tdata & ~m_keep_bits) == '0);
  a_m_drop_beat :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && m_axis_tkeep == '0 |->
                   m_axis_tlast && !m_in_hdr);
  a_m_desc_steady :
  assert property (@(posedge clk) disable iff (!rst_n) m_fire && !m_axis_tlast |=>
                   !m_axis_tvalid || m_axis_tuser == $past(
      m_axis_tuser
  ));
  a_m_desc_zero :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_tuser[95:90] == '0);

  // control port
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awvalid && !s_axil_awready |=>
                   s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_wvalid && !s_axil_wready |=>
                   s_axil_wvalid && $stable(
      s_axil_wdata
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arvalid && !s_axil_arready |=>
                   s_axil_arvalid && $stable(
      s_axil_araddr
  ));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=>
                   s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=>
                   s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_b_resp :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> !s_axil_bresp[0]);
  a_r_resp :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_rresp[0]);
  a_b_after_w :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> w_open != 5'd0);
  a_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> r_open != 5'd0);

endmodule
