module kmap_dep_obuf_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       slot_phase,
    input logic       slot_hold,
    input logic       dep_vld_c11,
    input logic [1:0] dep_last_c11,
    input logic [1:0] buf_count,
    input logic       buf_wr,
    input logic       buf_pop,
    input logic       buf_xfer,
    input logic [1:0] buf_beat,
    input logic       buf_rd_ptr,
    input logic [1:0] buf_last0_q,
    input logic [1:0] buf_last1_q,
    input logic       m_axis_tvalid
);

  localparam [1:0] N_ENTRY = 2'd2;
  localparam [1:0] LAST_BEAT = 2'd2;

  logic [1:0] head_last;

  assign head_last = buf_rd_ptr ? buf_last1_q : buf_last0_q;

  // no overflow, no underflow
  a_wr_room :
  assert property (@(posedge clk) disable iff (!rst_n) buf_wr |-> buf_count < N_ENTRY);
  a_pop_data :
  assert property (@(posedge clk) disable iff (!rst_n) buf_pop |-> buf_count != '0);
  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) buf_count <= N_ENTRY);
  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid == (buf_count != '0));

  // a header that arrives while the buffer is full finds the pipeline held, and only then
  a_hold_full :
  assert property (@(posedge clk) disable iff (!rst_n) slot_phase && dep_vld_c11 && buf_count == N_ENTRY |->
                   slot_hold);
  a_hold_needed :
  assert property (@(posedge clk) disable iff (!rst_n) slot_hold |->
                   slot_phase && dep_vld_c11 && buf_count == N_ENTRY);

  // every header takes one to three beats
  a_last_range :
  assert property (@(posedge clk) disable iff (!rst_n) buf_wr |-> dep_last_c11 <= LAST_BEAT);
  a_beat_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> buf_beat <= head_last);
  a_beat_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !m_axis_tvalid |-> buf_beat == '0);
  a_xfer_step :
  assert property (@(posedge clk) disable iff (!rst_n) buf_xfer && !buf_pop |=> buf_beat == $past(
      buf_beat
  ) + 2'd1);

endmodule
