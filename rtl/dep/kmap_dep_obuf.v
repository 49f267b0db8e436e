module kmap_dep_obuf (
    clk,
    gclk_buf0,
    gclk_buf1,
    rst_n,
    slot_phase,
    slot_hold,
    dep_vld_c10,
    dep_vld_c11,
    dep_data_c11,
    dep_dsc_c11,
    dep_last_c11,
    dep_buf_en,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tuser,
    dep_hold_next,
    dep_pkt_out,
    dep_pkt_drop
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer DATA_W = OUT_MAX_BYTES * 8;
  localparam integer N_ENTRY = 2;
  localparam integer BUF_COUNT_W = 2;
  localparam integer REM_W = 10;
  localparam integer TAIL_W = DATA_W - 2 * AXIS_W;
  localparam [REM_W-1:0] BEAT_BYTES = AXIS_BYTES[REM_W-1:0];
  localparam [BUF_COUNT_W-1:0] FULL = N_ENTRY[BUF_COUNT_W-1:0];

  input wire clk;
  input wire gclk_buf0;
  input wire gclk_buf1;
  input wire rst_n;
  input wire slot_phase;
  input wire slot_hold;
  input wire dep_vld_c10;
  input wire dep_vld_c11;
  input wire [DATA_W-1:0] dep_data_c11;
  input wire [DSC_W-1:0] dep_dsc_c11;
  input wire [BEAT_W-1:0] dep_last_c11;
  output wire [1:0] dep_buf_en;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output reg [AXIS_W-1:0] m_axis_tdata;
  output reg [AXIS_KEEP_W-1:0] m_axis_tkeep;
  output wire m_axis_tlast;
  output wire [DSC_W-1:0] m_axis_tuser;
  output wire dep_hold_next;
  output wire dep_pkt_out;
  output wire dep_pkt_drop;

  reg [DATA_W-1:0] buf_data0_q;
  reg [DATA_W-1:0] buf_data1_q;
  reg [DSC_W-1:0] buf_dsc0_q;
  reg [DSC_W-1:0] buf_dsc1_q;
  reg [BEAT_W-1:0] buf_last0_q;
  reg [BEAT_W-1:0] buf_last1_q;
  reg buf_wr_ptr;
  reg buf_rd_ptr;
  reg [BUF_COUNT_W-1:0] buf_count;
  reg [BEAT_W-1:0] buf_beat;

  // buffer write
  wire buf_wr = ~slot_hold & slot_phase & dep_vld_c11;

  assign dep_buf_en = {buf_wr & buf_wr_ptr, buf_wr & ~buf_wr_ptr};

  // head entry
  wire [DATA_W-1:0] buf_head_data = buf_rd_ptr ? buf_data1_q : buf_data0_q;
  wire [DSC_W-1:0] buf_head_dsc = buf_rd_ptr ? buf_dsc1_q : buf_dsc0_q;
  wire buf_head_last = (buf_beat == (buf_rd_ptr ? buf_last1_q : buf_last0_q));
  wire [REM_W-1:0] buf_head_rem = {2'b00, buf_head_dsc[DSC_OUTLEN_LO+:DSC_OUTLEN_W]} -
      {{(REM_W - BEAT_W) {1'b0}}, buf_beat} * BEAT_BYTES;
  wire buf_xfer = m_axis_tvalid & m_axis_tready;
  wire buf_pop = buf_xfer & buf_head_last;

  integer i;

  always @(*) begin
    for (i = 0; i < AXIS_KEEP_W; i = i + 1) begin
      m_axis_tkeep[i] = m_axis_tvalid & ~buf_head_rem[REM_W-1] &
          (buf_head_rem[REM_W-2:0] > i[REM_W-2:0]);
    end
    case (buf_beat)
      2'd0: m_axis_tdata = buf_head_data[AXIS_W-1:0];
      2'd1: m_axis_tdata = buf_head_data[2*AXIS_W-1:AXIS_W];
      default: m_axis_tdata = {{AXIS_W - TAIL_W{1'b0}}, buf_head_data[DATA_W-1:2*AXIS_W]};
    endcase
    for (i = 0; i < AXIS_KEEP_W; i = i + 1) begin
      m_axis_tdata[i*8+:8] = m_axis_tdata[i*8+:8] & {8{m_axis_tkeep[i]}};
    end
  end

  assign m_axis_tvalid = |buf_count;
  assign m_axis_tlast  = m_axis_tvalid & buf_head_last;
  assign m_axis_tuser  = m_axis_tvalid ? buf_head_dsc : {DSC_W{1'b0}};
  assign dep_pkt_out   = buf_pop;
  assign dep_pkt_drop  = buf_pop & buf_head_dsc[DSC_DROP];

  // entry 0
  always @(posedge gclk_buf0) begin
    if (buf_wr && !buf_wr_ptr) begin
      buf_data0_q <= dep_data_c11;
    end
  end

  always @(posedge gclk_buf0 or negedge rst_n) begin
    if (!rst_n) begin
      buf_dsc0_q  <= {DSC_W{1'b0}};
      buf_last0_q <= {BEAT_W{1'b0}};
    end else if (buf_wr && !buf_wr_ptr) begin
      buf_dsc0_q  <= dep_dsc_c11;
      buf_last0_q <= dep_last_c11;
    end
  end

  // entry 1
  always @(posedge gclk_buf1) begin
    if (buf_wr && buf_wr_ptr) begin
      buf_data1_q <= dep_data_c11;
    end
  end

  always @(posedge gclk_buf1 or negedge rst_n) begin
    if (!rst_n) begin
      buf_dsc1_q  <= {DSC_W{1'b0}};
      buf_last1_q <= {BEAT_W{1'b0}};
    end else if (buf_wr && buf_wr_ptr) begin
      buf_dsc1_q  <= dep_dsc_c11;
      buf_last1_q <= dep_last_c11;
    end
  end

  // pointers and hold
  wire [BUF_COUNT_W-1:0] buf_count_next = buf_count + {1'b0, buf_wr} - {1'b0, buf_pop};
  wire buf_vld_c11_next = (~slot_hold & ~slot_phase) ? dep_vld_c10 : dep_vld_c11;
  wire buf_phase_next = slot_hold ? slot_phase : ~slot_phase;

  assign dep_hold_next = buf_vld_c11_next & buf_phase_next & (buf_count_next == FULL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_ptr <= 1'b0;
      buf_rd_ptr <= 1'b0;
      buf_count  <= {BUF_COUNT_W{1'b0}};
      buf_beat   <= {BEAT_W{1'b0}};
    end else begin
      if (buf_wr) begin
        buf_wr_ptr <= ~buf_wr_ptr;
      end
      if (buf_pop) begin
        buf_rd_ptr <= ~buf_rd_ptr;
      end
      if (buf_xfer) begin
        buf_beat <= buf_head_last ? {BEAT_W{1'b0}} : buf_beat + 1'b1;
      end
      buf_count <= buf_count_next;
    end
  end

endmodule
