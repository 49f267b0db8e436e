module kmap_top_cov (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axis_tvalid,
    input logic         s_axis_tready,
    input logic         s_axis_tlast,
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic         m_axis_tlast,
    input logic [127:0] m_axis_tuser,
    input logic         s_axil_awvalid,
    input logic         s_axil_awready,
    input logic         s_axil_wvalid,
    input logic         s_axil_wready,
    input logic         s_axil_arvalid,
    input logic         s_axil_arready,
    input logic         s_axil_bvalid,
    input logic         s_axil_bready,
    input logic         s_axil_rvalid,
    input logic         s_axil_rready,
    input logic         irq
);

  `include "kmap_defs.vh"

  logic              first_out;
  logic        [8:0] delta;
  logic signed [3:0] write_skew;
  logic              write_ready;
  logic              read_ready;
  logic              last_read;
  logic        [2:0] write_pending;
  logic        [2:0] read_pending;

  assign delta = m_axis_tuser[DSC_DELTA_LO+:DSC_DELTA_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_out <= 1'b1;
    else if (m_axis_tvalid && m_axis_tready) first_out <= m_axis_tlast;
  end

  // a write is ready with the later of its address and data handshakes
  assign write_ready = s_axil_awvalid && s_axil_awready && (s_axil_wvalid && s_axil_wready || write_skew < 0) ||
                       s_axil_wvalid && s_axil_wready && write_skew > 0;
  assign read_ready = s_axil_arvalid && s_axil_arready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_skew    <= '0;
      last_read     <= 1'b0;
      write_pending <= '0;
      read_pending  <= '0;
    end else begin
      write_pending <= write_pending + write_ready - (s_axil_bvalid && s_axil_bready);
      read_pending <= read_pending + read_ready - (s_axil_rvalid && s_axil_rready);
      write_skew <= write_skew + (s_axil_awvalid && s_axil_awready) - (s_axil_wvalid && s_axil_wready);
      if (read_ready && !write_ready) last_read <= 1'b1;
      else if (write_ready && !read_ready) last_read <= 1'b0;
    end
  end

  // descriptor
  c_out_drop :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && first_out && m_axis_tuser[DSC_DROP]);
  c_out_oversize :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && first_out && m_axis_tuser[DSC_DROP] &&
                  m_axis_tuser[DSC_REASON_LO+:DSC_REASON_W] == RSN_OVERSIZE);
  c_out_program_drop :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && first_out && m_axis_tuser[DSC_DROP] &&
                  m_axis_tuser[DSC_REASON_LO+:DSC_REASON_W] == RSN_PROGRAM);
  c_out_mirror :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && first_out && m_axis_tuser[DSC_MIRROR]);
  c_out_error :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && first_out && m_axis_tuser[DSC_ERR]);
  c_out_mcast :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && first_out &&
                  m_axis_tuser[DSC_MCAST_LO+:DSC_MCAST_W] != '0);
  c_out_grow :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && first_out && !delta[8] && delta != '0);
  c_out_shrink :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && first_out && delta[8]);

  // output and input flow control
  c_out_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);

  // control port
  c_axil_both :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_awvalid && s_axil_arvalid);
  c_axil_write_first :
  cover property (@(posedge clk) disable iff (!rst_n) write_ready && read_ready && last_read);
  c_axil_read_first :
  cover property (@(posedge clk) disable iff (!rst_n) write_ready && read_ready && !last_read);
  // A fifth access of a kind has arrived while four responses of its kind are owed, and one of
  // those responses is taken while it waits. The counts include accesses that wait to be served.
  c_axil_write_owed :
  cover property (@(posedge clk) disable iff (!rst_n) write_pending == 3'd5);
  c_axil_read_owed :
  cover property (@(posedge clk) disable iff (!rst_n) read_pending == 3'd5);
  c_axil_write_freed :
  cover property (@(posedge clk) disable iff (!rst_n) write_pending == 3'd5 && s_axil_bvalid && s_axil_bready);
  c_axil_read_freed :
  cover property (@(posedge clk) disable iff (!rst_n) read_pending == 3'd5 && s_axil_rvalid && s_axil_rready);
  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));

  // reset under traffic and the first cycles after it
  c_reset_traffic :
  cover property (@(posedge clk) $fell(rst_n) && $past(s_axis_tvalid || m_axis_tvalid));
  c_reset_access :
  cover property (@(posedge clk) $rose(
      rst_n
  ) ##2 ((s_axil_arvalid && s_axil_arready) || (s_axil_awvalid && s_axil_awready)));

endmodule
